set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set out $::env(SYN_OUT)
set unit_out $::env(SYN_UNIT_OUT)
source [file join [file dirname [info script]] ports.tcl]

# The whole netlist does not fit in one sta process, so every unit is a cell
# built from the port classes and figures that sta.tcl wrote for it. Its pins
# have no capacitance, and its output arcs keep the load of kmap.sdc.
read_liberty $pdk/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach unit {kmap_csr kmap_prs kmap_dep kmap_stage} {
  set dir [expr {$unit eq "kmap_csr" ? $out : $unit_out}]
  exec python3 [file join [file dirname [info script]] port_model.py] $unit $dir/$unit.ports $out/$unit.ports.lib
  read_liberty $out/$unit.ports.lib
  set file [open $dir/$unit.ports]
  foreach line [split [string trim [read $file]] "\n"] {
    lassign $line port direction class
    dict set unit_classes $unit $port $class
  }
  close $file
}
read_verilog $out/kmap_top.v
link_design kmap_top
read_sdc [file join [file dirname [info script]] kmap.sdc]

# setup at the slow corner, paths between units and at the top ports
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 3
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -format summary
report_tns -digits 3
report_wns -digits 3
report_worst_slack -max -digits 3

# Every path between two units must be registered at one end. A unit output
# is followed through the top's own cells to the unit inputs it reaches.
set failures 0
set period [get_property [get_clocks clk] period]
set units [get_cells -filter "ref_name =~ kmap_*"]
puts "\nunit outputs that are not flop outputs, their loads, and the delay of the path through both"
puts "against the period, uncertainty and setup included"
foreach inst $units {
  foreach driver [get_pins -of_objects $inst -filter "direction == output"] {
    set class [unit_pin_class $driver]
    if {$class in {reg const open}} {
      continue
    }
    set stack [list $driver]
    while {[llength $stack]} {
      set pin [lindex $stack end]
      set stack [lrange $stack 0 end-1]
      foreach load [pin_neighbours $pin 1] {
        if {[get_property $load is_port]} {
          continue
        }
        set cell [get_cells -of_objects $load]
        switch [cell_kind $cell] {
          unit {
            set load_class [unit_pin_class $load]
            set paths [find_timing_paths -through $driver -to $load -path_delay max]
            set delay untimed
            set slack untimed
            if {[llength $paths]} {
              set slack [format %.3f [expr {[[lindex $paths 0] slack] * 1e9}]]
              set delay [format %.3f [expr {$period - $slack}]]
            }
            puts [format "  %-44s %-5s %-44s %-5s delay %8s slack %8s" \
              [get_full_name $driver] $class [get_full_name $load] $load_class $delay $slack]
            if {$load_class ne "reg"} {
              incr failures
            }
          }
          seq {}
          default {
            lappend stack {*}[get_pins -of_objects $cell -filter "direction == output"]
          }
        }
      }
    }
  }
}
puts "paths between units registered at neither end: $failures"

if {$failures || [worst_slack -max] < 0} {
  exit 1
}
