set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set unit $::env(SYN_UNIT)
set out $::env(SYN_OUT)
source [file join [file dirname [info script]] ports.tcl]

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

# worst slew on the port pins of the memory macros, which must not stop the
# port figures below
if {[llength $sram] && [catch {
  foreach pattern {A_ADDR* A_MEN A_WEN A_REN A_DIN*} {
    set worst_slew -1.0
    set worst_pin -
    foreach pin [get_pins -filter "name =~ $pattern" -of_objects $sram] {
      set pin_slew [get_property $pin slew_max]
      if {$pin_slew > $worst_slew} {
        set worst_slew $pin_slew
        set worst_pin [get_full_name $pin]
      }
    }
    puts "macro_slew $pattern [format %.3f $worst_slew] $worst_pin"
  }
} message]} {
  puts "macro_slew failed: $message"
}

set slack [worst_slack -max]

# Port classes and figures for the boundary check of the top, with the port
# delays and the uncertainty at zero. An output carries the arrival of its
# worst path, an input the period less the slack of its worst path, which is
# its delay up to the capture edge with the setup time.
set period [get_property [get_clocks clk] period]
set data_in {}
foreach port [all_inputs] {
  if {![regexp {^(clk|gclk_.*)$} [get_full_name $port]]} {
    lappend data_in $port
  }
}
set_input_delay -clock clk 0 $data_in
set_output_delay -clock clk 0 [all_outputs]
set_clock_uncertainty 0 [get_clocks clk]
proc port_figure {period slack} {
  if {![string is double -strict $slack] || $slack > 1e6} {
    return -
  }
  return [format %.3f [expr {$period - $slack}]]
}

set file [open $out/$unit.ports.tmp w]
foreach port [all_outputs] {
  set pin [sta::get_port_pin $port]
  set arrival [port_figure $period [get_property $pin slack_max]]
  set slew [format %.3f [get_property $port slew_max]]
  puts $file "[get_full_name $port] output [driver_class $pin] $arrival $slew"
}
foreach port $data_in {
  set pin [sta::get_port_pin $port]
  set delay [port_figure $period [get_property $pin slack_max]]
  puts $file "[get_full_name $port] input [load_class $pin] $delay"
}
close $file
file rename -force $out/$unit.ports.tmp $out/$unit.ports

# The top times the port paths against the other units, so the internal
# paths alone give this unit's share of the whole design's slack.
read_sdc [file join [file dirname [info script]] kmap.sdc]
set_false_path -from $data_in
set_false_path -to [all_outputs]
puts [format "internal worst slack max %.3f" [worst_slack -max]]

if {$slack < 0} {
  exit 1
}
