set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set sram "$pdk/ihp-sg13g2/libs.ref/sg13g2_sram/verilog"
set macros [list $sram/RM_IHPSG13_1P_512x64_c2_bm_bist.v $sram/RM_IHPSG13_1P_64x64_c2_bm_bist.v \
  $sram/RM_IHPSG13_1P_core_behavioral_bm_bist.v]
set boxes [list --blackboxed-module RM_IHPSG13_1P_512x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_64x64_c2_bm_bist]

# latches are never intended: the clock gate is a library cell
proc check_structure {} {
  yosys hierarchy -check -top kmap_top
  yosys proc
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  yosys check -assert -noinit
}

# The two reads run as two processes side by side (ELAB_READ). Each costs
# about 37 s of CPU in the slang front end, which compiles every source file
# even for the boxed read.
yosys read_liberty -lib $pdk/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib

# Every unit and the paths between them, flat at two stages. The eight-stage
# top flattened takes over 5 GB and twice the time, and its stages are the
# same module as these.
if {$::env(ELAB_READ) eq "flat"} {
  yosys read_slang {*}$boxes -f rtl/kmap.f {*}$macros --top kmap_top -G STAGES=2
  check_structure
}

# the eight-stage top with its own glue and the control unit, whose width
# follows STAGES, around the stage, parser and deparser as boxes
if {$::env(ELAB_READ) eq "boxed"} {
  yosys read_slang {*}$boxes --blackboxed-module kmap_stage --blackboxed-module kmap_prs --blackboxed-module kmap_dep \
    -f rtl/kmap.f {*}$macros --top kmap_top
  check_structure
}
