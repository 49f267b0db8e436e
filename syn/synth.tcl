set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set sram "$pdk/ihp-sg13g2/libs.ref/sg13g2_sram/verilog"
set lib "$pdk/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"

yosys read_liberty -lib $lib
yosys read_slang --blackboxed-module RM_IHPSG13_1P_512x64_c2_bm_bist --blackboxed-module RM_IHPSG13_1P_64x64_c2_bm_bist -f rtl/kmap.f \
  $sram/RM_IHPSG13_1P_512x64_c2_bm_bist.v $sram/RM_IHPSG13_1P_64x64_c2_bm_bist.v \
  $sram/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  --top kmap_top
yosys synth -top kmap_top -flatten
yosys dfflibmap -liberty $lib
yosys abc -liberty $lib
yosys stat -liberty $lib
