# worst slack of each corner after extraction
proc kmap_worst_slack {corner delay} {
  if {[catch {
    set ends [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack \
      -group_path_count 1]
  } message]} {
    return "error [string map {"\n" " "} $message]"
  }
  if {[llength $ends] == 0} {
    return none
  }
  set worst [[lindex $ends 0] slack]
  foreach end $ends {
    if {[$end slack] < $worst} {
      set worst [$end slack]
    }
  }
  return [sta::format_time $worst 3]
}

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  puts $report "$corner setup [kmap_worst_slack $corner max]"
  puts $report "$corner hold [kmap_worst_slack $corner min]"
}

# signal nets of two or more pins without wires
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# worst slew on the macro address pins over both corners
set macros [get_cells -quiet -filter "ref_name =~ RM_IHPSG13_*"]
if {[llength $macros]} {
  set addr_pins [get_pins -filter "name =~ A_ADDR*" -of_objects $macros]
  set worst_slew -1.0
  foreach pin $addr_pins {
    set slew [get_property $pin slew_max]
    if {$slew > $worst_slew} {
      set worst_slew $slew
      set worst_pin [get_full_name $pin]
    }
  }
  puts $report "macro_addr_slew [format %.3f $worst_slew] $worst_pin"
}

# gated clock outputs carry a generated clock instead of an output delay
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    if {[get_property $source direction] eq "output"} {
      puts $report "clock_output [get_full_name $source]"
    }
  }
}
close $report

# slew and capacitance violators of each corner
foreach corner $::env(CORNERS) {
  report_check_types -max_slew -max_capacitance -violators -scenes $corner \
    > $::env(REPORTS_DIR)/6_drv_$corner.rpt
}

# ports or endpoints without constraints
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  -no_clock -loops > $::env(REPORTS_DIR)/6_check_setup.rpt
