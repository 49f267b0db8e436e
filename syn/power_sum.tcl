set n_stage 8
set tests {}
foreach path $::env(POWER_LOGS) {
  lappend tests [file rootname [file tail $path]]
}
if {[llength $tests] != 2} {
  puts "power: POWER_LOGS names [llength $tests] logs, not the low and the full load"
  exit 1
}

proc fail {msg} {
  puts "power: $msg"
  exit 1
}

# stage rows of every part
set rows [dict create]
foreach path $::env(POWER_PARTS) {
  if {![file readable $path]} {
    fail "no part log $path"
  }
  set file [open $path]
  while {[gets $file line] >= 0} {
    if {[regexp {^power: } $line]} {
      fail "$path: $line"
    }
    if {[llength $line] == 8 && [lindex $line 0] in $tests && [string is integer -strict [lindex $line 1]]} {
      set key [lrange $line 0 1]
      if {[dict exists $rows $key]} {
        fail "$path: second row for [join $key { stage }]"
      }
      dict set rows $key [lrange $line 2 end]
    }
  }
  close $file
}

set format "%-14s %5s %6s %10s %10s %10s %10s %10s"
puts "dynamic power (mW)"
puts [format $format test stage bypass sequential combinational clock macro total]
set totals {}
foreach test $tests {
  set sum {0 0 0 0 0}
  for {set stage 0} {$stage < $n_stage} {incr stage} {
    if {![dict exists $rows [list $test $stage]]} {
      fail "no row for $test stage $stage"
    }
    set values [dict get $rows [list $test $stage]]
    puts [format $format $test $stage {*}$values]
    set next {}
    foreach value [lrange $values 1 end] total $sum {
      lappend next [expr {$total + $value}]
    }
    set sum $next
  }
  set line [format "%-14s %5s %6s" $test all ""]
  foreach value $sum {
    append line [format " %10.3f" $value]
  }
  puts $line
  lappend totals [lindex $sum end]
}

lassign $tests low_test full_test
lassign $totals low full
puts [format "power: %s %.1f mW, %s %.1f mW, ratio %.1f%% (typical corner, data activity %s)" \
        $low_test $low $full_test $full [expr {100.0 * $low / $full}] $::env(POWER_DATA_ACTIVITY)]
