set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set unit $::env(POWER_UNIT)
set netlist $::env(POWER_NETLIST)
set saif_files $::env(POWER_SAIF)

proc fail {msg} {
  puts "power: $msg"
  exit 1
}

foreach path [concat $saif_files [list $netlist]] {
  if {![file readable $path]} {
    fail "cannot read $path"
  }
}

# typical corner
read_liberty $pdk/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
foreach macro {RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist} {
  read_liberty $pdk/ihp-sg13g2/libs.ref/sg13g2_sram/lib/${macro}_typ_1p20V_25C.lib
}
read_verilog $netlist
link_design $unit
read_sdc [file join [file dirname [info script]] kmap.sdc]

# The gated clock nets are not buffered before layout, and OpenSTA lowers the
# activity of a pin to one transition per slew, so they get the ideal clock's
# zero transition, as in power.tcl.
set gated {}
foreach icg [get_cells -quiet -hier -filter "ref_name == sg13g2_lgcp_1"] {
  set gclk [get_pins -of_objects $icg -filter "direction == output"]
  lappend gated {*}$gclk {*}[get_pins -of_objects [get_nets -of_objects $gclk] -filter "direction == input"]
}
if {[llength $gated]} {
  set_assigned_transition -rise -fall 0 $gated
}

proc dynamic_power {} {
  sta::redirect_string_begin
  report_power -format json -digits 6
  set json [sta::redirect_string_end]
  set power {}
  foreach group {Sequential Combinational Clock Macro Total} {
    if {![regexp "\"$group\": \{\[^\}\]*\"internal\": (\[-0-9.e+\]+),\[^\}\]*\"switching\": (\[-0-9.e+\]+)" \
            $json -> internal switching]} {
      fail "report_power gave no $group power"
    }
    lappend power [expr {$internal + $switching}]
  }
  return $power
}

# Each file is one instance of the unit in one test, annotated in turn onto
# the one linked netlist. Every file of the unit must annotate the same pins.
set expected 0
foreach path $saif_files {
  set test [file tail [file dirname $path]]
  set instance [file rootname [file tail $path]]
  sta::redirect_string_begin
  read_saif -scope kmap_replay_tb/u_unit $path
  set text [sta::redirect_string_end]
  if {![regexp {Annotated ([0-9]+) pin activities} $text -> pins] || !$pins} {
    fail "$path: no pin annotated ([string trim $text])"
  }
  if {$expected && $pins != $expected} {
    fail "$path: $pins pins annotated, other files of $unit $expected"
  }
  set expected $pins
  set line [format "%-14s %-12s" $test $instance]
  foreach value [dynamic_power] {
    append line [format " %10.3f" [expr {$value * 1e3}]]
  }
  puts [format "%s %8d" $line $pins]
}
