set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set sram "$pdk/ihp-sg13g2/libs.ref/sg13g2_sram/verilog"

yosys read_liberty -lib $pdk/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
yosys read_slang --blackboxed-module RM_IHPSG13_1P_512x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_64x64_c2_bm_bist -f rtl/kmap.f \
  $sram/RM_IHPSG13_1P_512x64_c2_bm_bist.v $sram/RM_IHPSG13_1P_64x64_c2_bm_bist.v \
  $sram/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  --top kmap_top
yosys hierarchy -check -top kmap_top
yosys proc

# latches are never intended: the clock gate is a library cell
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert -noinit
