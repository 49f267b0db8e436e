set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set unit $::env(SYN_UNIT)
set out $::env(SYN_OUT)

read_liberty $pdk/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro {RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist} {
  read_liberty $pdk/ihp-sg13g2/libs.ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}
read_verilog $out/$unit.v
link_design $unit
read_sdc [file join [file dirname [info script]] kmap.sdc]

# path groups
set regs [all_registers]
group_path -name reg2reg -from $regs -to $regs
group_path -name in2reg -from [all_inputs] -to $regs
group_path -name reg2out -from $regs -to [all_outputs]
group_path -name in2out -from [all_inputs] -to [all_outputs]

# setup at the slow corner
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 3
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -format summary
set sram [get_cells -hier -filter "ref_name =~ RM_IHPSG13_*"]
if {[llength $sram]} {
  report_checks -path_delay max -from $sram -digits 3
  report_checks -path_delay max -to $sram -digits 3
}
report_tns -digits 3
report_wns -digits 3
report_worst_slack -max -digits 3
report_check_types -max_slew -max_capacitance -violators

if {[worst_slack -max] < 0} {
  exit 1
}
