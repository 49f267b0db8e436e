set pdk [expr {[info exists ::env(PDK_ROOT)] ? $::env(PDK_ROOT) : "/opt/pdk"}]
set netlist $::env(POWER_NETLIST)
set logs $::env(POWER_LOGS)
set data_activity $::env(POWER_DATA_ACTIVITY)
set n_stage 8
set stages [expr {[info exists ::env(POWER_STAGES)] ? $::env(POWER_STAGES) : "0 1 2 3 4 5 6 7"}]
set columns {slots xlook tlook rmw memen gated0 gated1 gated2 gated3 gated4 gated5 gated6 gated7}

proc fail {msg} {
  puts "power: $msg"
  exit 1
}

proc clamp {value} {
  return [expr {min(1.0, max(0.0, $value))}]
}

foreach stage $stages {
  if {![string is integer -strict $stage] || $stage < 0 || $stage >= $n_stage} {
    fail "POWER_STAGES names $stage, not a stage"
  }
}

# activity table of one zonal_load log
proc read_counts {path} {
  global n_stage columns
  if {![file readable $path]} {
    fail "no test log $path"
  }
  set test [file rootname [file tail $path]]
  set header "$test: stage bypass [join $columns]"
  set cycles 0
  set seen_header 0
  set rows [dict create]
  set file [open $path]
  while {[gets $file line] >= 0} {
    if {[string first "$test: " $line] != 0} {
      continue
    }
    set fields [string range $line [string length "$test: "] end]
    if {[regexp {^activity over ([0-9]+) cycles$} $fields -> count] && !$cycles} {
      set cycles $count
    } elseif {[regsub -all {\s+} $line " "] eq $header && $cycles && !$seen_header} {
      set seen_header 1
    } elseif {$seen_header && [regexp {^[ 0-9]+$} $fields] && [llength $fields] == 15 \
                && [lindex $fields 0] < $n_stage && ![dict exists $rows [lindex $fields 0]]} {
      dict set rows [lindex $fields 0] [lrange $fields 1 end]
    } else {
      close $file
      fail "$path: cannot parse \"$line\""
    }
  }
  close $file
  if {!$cycles || [dict size $rows] != $n_stage} {
    fail "$path: no activity table of $n_stage stages"
  }

  # Each counter runs from its clear to its read, some hundred cycles more than
  # the run, with every gate but the counters' own closed in the extra cycles.
  # The longest gated count (an idle bank of a bypassed stage, which the test
  # checks to be gated throughout) is taken as that window.
  set window $cycles
  dict for {stage counts} $rows {
    foreach gated [lrange $counts 6 end] {
      set window [expr {max($window, $gated)}]
    }
  }
  return [list $test $cycles $window $rows]
}

# the logs are read first, so that a missing one fails at once
set runs {}
foreach path $logs {
  lappend runs [read_counts $path]
}
if {[llength $runs] != 2} {
  fail "POWER_LOGS names [llength $runs] logs, not the low and the full load"
}
if {![file readable $netlist]} {
  fail "no netlist $netlist"
}

# typical corner
read_liberty $pdk/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
foreach macro {RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_64x64_c2_bm_bist} {
  read_liberty $pdk/ihp-sg13g2/libs.ref/sg13g2_sram/lib/${macro}_typ_1p20V_25C.lib
}
read_verilog $netlist
link_design kmap_stage
read_sdc [file join [file dirname [info script]] kmap.sdc]

# gated clocks and the register outputs behind each
set reg_names [dict create]
foreach reg [get_cells [all_registers -cells] -filter "ref_name !~ RM_IHPSG13_*"] {
  dict set reg_names [get_full_name $reg] 1
}
set banks {}
foreach icg [get_cells -hier -filter "ref_name == sg13g2_lgcp_1"] {
  set name [get_full_name $icg]
  # The carriage gates of bank 0 are counted together, as gated only when all
  # are closed, so each takes the open fraction of the whole bank (an upper bound).
  if {[regexp {g_carriage\.g_carry\[} $name]} {
    set bank 0
  } elseif {![regexp {g_bank\[([0-9]+)\]} $name -> bank]} {
    fail "clock gate $name belongs to no bank"
  }
  set gclk [get_pins -of_objects $icg -filter "direction == output"]
  set clocks [get_pins -of_objects [get_nets -of_objects $gclk] -filter "direction == input"]
  set regs [get_cells -of_objects $clocks]
  foreach reg $regs {
    if {![dict exists $reg_names [get_full_name $reg]]} {
      fail "bank $bank clock reaches [get_full_name $reg], which is not a register"
    }
  }
  lappend banks $bank $gclk $clocks [get_pins -of_objects $regs -filter "direction == output"]
}

# The gated clock nets are not buffered before layout, so their slews run to
# tens of nanoseconds, and OpenSTA limits the activity of any pin to one
# transition per slew. They get the ideal clock's zero transition instead, as
# the clock tree would give them edges of the clock's own.
foreach {bank gclk clocks outputs} $banks {
  set_assigned_transition -rise -fall 0 [concat $gclk $clocks]
}
set period [expr {[get_property [get_clocks clk] period] * 1e-9}]

# macros grouped into memories by their wrapper instance
set mem_names {}
set macros [get_cells -hier -filter "ref_name =~ RM_IHPSG13_*"]
foreach macro $macros {
  set name [get_full_name $macro]
  if {![regsub {\.g_slice\[[0-9]+\]\..*$} $name "" memory]} {
    fail "macro $name is not a slice of a memory"
  }
  dict set mem_names $memory 1
}
set n_mem [dict size $mem_names]
if {!$n_mem} {
  fail "no SRAM macro in $netlist"
}
set mem_en [get_pins -of_objects $macros -filter "lib_pin_name == A_MEN"]
set mem_wen [get_pins -of_objects $macros -filter "lib_pin_name == A_WEN"]
set mem_ren [get_pins -of_objects $macros -filter "lib_pin_name == A_REN"]

# OpenSTA carries no activity through a macro, so the read data nets are cut
# from the macro outputs and their loads take the read activity as roots
set read_loads {}
foreach pin [get_pins -of_objects $macros -filter "direction == output"] {
  set net [get_nets -quiet -of_objects $pin]
  if {$net ne ""} {
    foreach load [get_pins -of_objects $net -filter "direction == input"] {
      lappend read_loads $load
    }
    disconnect_pin $net $pin
  }
}

# tie cells would otherwise start at the default input activity
foreach {ref duty} {sg13g2_tiehi 1 sg13g2_tielo 0} {
  set ties [get_pins -quiet -of_objects [get_cells -quiet -hier -filter "ref_name == $ref"]]
  if {[llength $ties]} {
    set_power_activity -pins $ties -activity 0 -duty $duty
  }
}

# input port classes
set carriage {}
set control {}
set id_bits {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  switch -regexp -- $name {
    {^clk$} {}
    {^rst_n$} {
      set_case_analysis 1 $port
    }
    {^slot_hold_next$} {
      set_case_analysis 0 $port
    }
    {^prs_epoch$} {
      set_power_activity -input_ports $port -activity 0 -duty 0.5
    }
    {^stg_id\[[0-9]\]$} {
      regexp {\[([0-9])\]} $name -> bit
      lappend id_bits $bit $port
    }
    {^stg_vld_i$} {
      set vld $port
    }
    {^stg_} {
      lappend carriage $port
    }
    {^csr_} {
      lappend control $port
    }
    default {
      fail "input port $name has no activity class"
    }
  }
}
set_power_activity -input_ports $control -activity 0 -duty 0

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

# one stage at one load
proc stage_power {stage cycles window counts} {
  global banks id_bits carriage vld data_activity n_mem
  global mem_en mem_wen mem_ren read_loads annotated
  set annotated {}
  lassign $counts bypass slots xlook tlook rmw memen
  foreach {bit port} $id_bits {
    set_case_analysis [expr {($stage >> $bit) & 1}] $port
  }

  # A carriage gate opens in the slot in which a header enters its register and
  # in the one in which it leaves, so twice per header at low load and once at
  # full load. Bank 0 counts the cycles in which any of them is open, which is
  # also a bound for each.
  set carriage_open [expr {min(2.0 * $slots, double($window - [lindex $counts 6]))}]

  # OpenSTA would derive a gated clock from the propagated duty of the enable
  # logic and never lowers a register's output activity for a gated clock, so
  # the gate output, the register clock pins and the register outputs are all
  # set from the open cycles. A bank clock pulses in every open cycle.
  foreach {bank gclk clocks outputs} $banks {
    if {$bank == 0} {
      set open [clamp [expr {$carriage_open / $cycles}]]
    } else {
      set open [clamp [expr {double($window - [lindex $counts [expr {6 + $bank}]]) / $cycles}]]
    }
    set_power_activity -pins [concat $gclk $clocks] -activity [expr {2.0 * $open}] -duty [expr {0.5 * $open}]
    set_power_activity -pins $outputs -activity [expr {$data_activity * $open}] -duty 0.5
    lappend annotated [concat $gclk $clocks] [expr {2.0 * $open}] $outputs [expr {$data_activity * $open}]
  }

  # the header vector changes once for every slot that carries a header
  set load [clamp [expr {2.0 * $slots / $cycles}]]
  set_power_activity -input_ports $carriage -activity [expr {$data_activity * $load}] -duty 0.5
  set_power_activity -input_ports $vld -activity [expr {$data_activity * $load}] -duty $load

  # memory enables shared evenly by the memories, writes taken as one per stateful read
  set enabled [clamp [expr {double($memen) / ($n_mem * $cycles)}]]
  set writes [expr {$memen ? [clamp [expr {double($rmw) / $memen}]] : 0.0}]
  set_power_activity -pins $mem_en -activity [clamp [expr {2.0 * $enabled}]] -duty $enabled
  set_power_activity -pins $mem_wen -activity [expr {2.0 * $enabled * $writes}] -duty $writes
  set_power_activity -pins $mem_ren -activity [expr {2.0 * $enabled * $writes}] -duty [expr {1.0 - $writes}]
  set_power_activity -pins $read_loads -activity [expr {$data_activity * $enabled * (1.0 - $writes)}] -duty 0.5
  lappend annotated $read_loads [expr {$data_activity * $enabled * (1.0 - $writes)}]

  return [dynamic_power]
}

# annotated pins whose activity is not the annotation, or was cut down
proc unapplied {} {
  global annotated period
  set missed 0
  set pins 0
  foreach {group activity} $annotated {
    foreach pin $group {
      lassign [get_property $pin activity] density duty origin
      if {$origin ne "user" || $density * $period < 0.999 * $activity} {
        incr missed
      }
    }
    incr pins [llength $group]
  }
  return [list $missed $pins]
}

puts "dynamic power (mW)"
puts [format "%-14s %5s %6s %10s %10s %10s %10s %10s" test stage bypass sequential combinational clock macro total]
foreach run $runs {
  lassign $run test cycles window rows
  foreach stage $stages {
    set counts [dict get $rows $stage]
    set power [stage_power $stage $cycles $window $counts]
    lassign [unapplied] missed checked
    if {$missed} {
      fail "$test stage $stage: $missed of $checked annotated pins kept another activity"
    }
    set line [format "%-14s %5d %6d" $test $stage [lindex $counts 0]]
    foreach value $power {
      append line [format " %10.3f" [expr {$value * 1e3}]]
    }
    puts $line
  }
}
