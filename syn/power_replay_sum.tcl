set instances {kmap_csr kmap_prs kmap_dep kmap_stage0 kmap_stage1 kmap_stage2 kmap_stage3 kmap_stage4 kmap_stage5
  kmap_stage6 kmap_stage7}

proc fail {msg} {
  puts "power: $msg"
  exit 1
}

# counted cycles of each test
set tests {}
set cycles [dict create]
foreach path $::env(POWER_WINDOWS) {
  set test [file tail [file dirname $path]]
  if {![file readable $path]} {
    fail "no window file $path"
  }
  set file [open $path]
  lassign [gets $file] first last
  close $file
  lappend tests $test
  dict set cycles $test [expr {$last - $first}]
}
if {[llength $tests] != 2} {
  fail "POWER_WINDOWS names [llength $tests] windows, not the low and the full load"
}

# instance rows of every unit's sta run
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
    if {[llength $line] == 8 && [lindex $line 0] in $tests && [lindex $line 1] in $instances} {
      dict set rows [lrange $line 0 1] [lrange $line 2 6]
    }
  }
  close $file
}

set format "%-14s %-12s %10s %10s %10s %10s %10s"
puts "dynamic power of the unit netlists from their replays, $::env(GL_HEADERS) headers (mW)"
puts [format $format test unit sequential combinational clock macro total]
set totals {}
set missing {}
foreach test $tests {
  set sum {0 0 0 0 0}
  foreach instance $instances {
    if {![dict exists $rows [list $test $instance]]} {
      puts [format "%-14s %-12s %s" $test $instance "not replayed"]
      if {$instance ni $missing} {
        lappend missing $instance
      }
      continue
    }
    set values [dict get $rows [list $test $instance]]
    puts [format $format $test $instance {*}$values]
    set next {}
    foreach value $values total $sum {
      lappend next [expr {$total + $value}]
    }
    set sum $next
  }
  set line [format "%-14s %-12s" $test top]
  foreach value $sum {
    append line [format " %10.3f" $value]
  }
  puts $line
  lappend totals [lindex $sum end]
}

lassign $tests low_test full_test
lassign $totals low full
if {$full <= 0} {
  fail "no power at full load"
}
set what [expr {[llength $missing] ? "without [join $missing {, }]" : "every unit"}]
puts [format "power: %s %.1f mW over %d cycles, %s %.1f mW over %d cycles, ratio %.1f%% (typical corner, %s)" \
        $low_test $low [dict get $cycles $low_test] $full_test $full [dict get $cycles $full_test] \
        [expr {100.0 * $low / $full}] $what]
if {[llength $missing]} {
  exit 1
}
