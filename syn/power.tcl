set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set netlist $::env(POWER_NETLIST)
set saif_files $::env(POWER_SAIF)
set stages $::env(POWER_STAGES)
set n_stage 8

proc fail {msg} {
  puts "power: $msg"
  exit 1
}

foreach stage $stages {
  if {![string is integer -strict $stage] || $stage < 0 || $stage >= $n_stage} {
    fail "POWER_STAGES names $stage, not a stage"
  }
}
if {[llength $saif_files] != 2} {
  fail "POWER_SAIF names [llength $saif_files] files, not the low and the full load"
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
link_design kmap_stage
read_sdc [file join [file dirname [info script]] kmap.sdc]

# The gated clock nets are not buffered before layout, so their slews run to
# tens of nanoseconds, and OpenSTA lowers the activity of a pin to one
# transition per slew. They get the ideal clock's zero transition instead, as
# the clock tree would give them edges of the clock's own.
set gated {}
foreach icg [get_cells -hier -filter "ref_name == sg13g2_lgcp_1"] {
  set gclk [get_pins -of_objects $icg -filter "direction == output"]
  lappend gated {*}$gclk {*}[get_pins -of_objects [get_nets -of_objects $gclk] -filter "direction == input"]
}
if {![llength $gated]} {
  fail "no clock gate in $netlist"
}
set_assigned_transition -rise -fall 0 $gated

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

# Every stage instance is annotated in turn onto the one linked netlist. All
# of them must annotate the same pins, or the file does not match the netlist.
set expected 0
puts "dynamic power (mW)"
puts [format "%-14s %5s %10s %10s %10s %10s %10s %8s" test stage sequential combinational clock macro total pins]
foreach path $saif_files {
  set test [file rootname [file tail $path]]
  foreach stage $stages {
    sta::redirect_string_begin
    read_saif -scope "stages/tb_top.u_dut.g_stage\[$stage\].u_stage/kmap_stage" $path
    set text [sta::redirect_string_end]
    if {![regexp {Annotated ([0-9]+) pin activities} $text -> pins] || !$pins} {
      fail "$path: no pin of stage $stage annotated ([string trim $text])"
    }
    if {$expected && $pins != $expected} {
      fail "$path: stage $stage annotates $pins pins, others $expected"
    }
    set expected $pins
    set line [format "%-14s %5d" $test $stage]
    foreach value [dynamic_power] {
      append line [format " %10.3f" [expr {$value * 1e3}]]
    }
    puts [format "%s %8d" $line $pins]
  }
}
