set n_stage 8

proc fail {msg} {
  puts "power: $msg"
  exit 1
}

# test name, counted cycles and bypassed stages of each run log
set tests {}
set cycles [dict create]
set bypass [dict create]
foreach path $::env(POWER_LOGS) {
  set test [file rootname [file tail $path]]
  lappend tests $test
  if {![file readable $path]} {
    fail "no test log $path"
  }
  set file [open $path]
  set text [read $file]
  close $file
  if {![regexp -line "^TEST $test PASS\$" $text]} {
    fail "$path: the test did not pass"
  }
  if {![regexp -line "^$test: activity file \\S+ over (\[0-9\]+) cycles\$" $text -> count]} {
    fail "$path: no activity file line"
  }
  dict set cycles $test $count
  for {set stage 0} {$stage < $n_stage} {incr stage} {
    if {![regexp -line "^$test: +$stage +(\[01\]) " $text -> flag]} {
      fail "$path: no counter row of stage $stage"
    }
    dict set bypass $test $stage $flag
  }
}
if {[llength $tests] != 2} {
  fail "POWER_LOGS names [llength $tests] logs, not the low and the full load"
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
      dict set rows $key [lrange $line 2 6]
    }
  }
  close $file
}

set format "%-14s %5s %8s %10s %10s %10s %10s %10s"
puts "dynamic power of the kmap_stage netlists (mW)"
puts [format $format test stage bypass sequential combinational clock macro total]
set totals {}
foreach test $tests {
  set sum {0 0 0 0 0}
  for {set stage 0} {$stage < $n_stage} {incr stage} {
    if {![dict exists $rows [list $test $stage]]} {
      fail "no row for $test stage $stage"
    }
    set values [dict get $rows [list $test $stage]]
    puts [format $format $test $stage [dict get $bypass $test $stage] {*}$values]
    set next {}
    foreach value $values total $sum {
      lappend next [expr {$total + $value}]
    }
    set sum $next
  }
  set line [format "%-14s %5s %8s" $test all ""]
  foreach value $sum {
    append line [format " %10.3f" $value]
  }
  puts $line
  lappend totals [lindex $sum end]
}

lassign $tests low_test full_test
lassign $totals low full
puts [format "power: %s %.1f mW over %d cycles, %s %.1f mW over %d cycles, ratio %.1f%% (typical corner, eight stages)" \
        $low_test $low [dict get $cycles $low_test] $full_test $full [dict get $cycles $full_test] \
        [expr {100.0 * $low / $full}]]
