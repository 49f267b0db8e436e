read_db $::env(KMAP_ODB)
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set grid [$block findTrackGrid [[ord::get_db_tech] findLayer Metal2]]
set track_x [$grid getGridX]
set first [lindex $track_x 0]
set pitch [expr {[lindex $track_x 1] - $first}]

# A pin counts as reachable when a Metal2 track passes where a whole Via1 cut
# (0.19 um) lands on one of its Metal1 shapes.
set margin [expr {round(0.095 * $dbu)}]
set total 0
set missed 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] || [$master isFiller]} {
    continue
  }
  set left [[$inst getBBox] xMin]
  set width [$master getWidth]
  set mirrored [expr {[$inst getOrient] in {MY R180}}]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL" || [$iterm getNet] eq "NULL"} {
      continue
    }
    set reached 0
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach box [$mpin getGeometry] {
        if {[[$box getTechLayer] getName] ne "Metal1"} {
          continue
        }
        if {$mirrored} {
          set low [expr {$left + $width - [$box xMax] + $margin}]
          set high [expr {$left + $width - [$box xMin] - $margin}]
        } else {
          set low [expr {$left + [$box xMin] + $margin}]
          set high [expr {$left + [$box xMax] - $margin}]
        }
        set step [expr {int(ceil(double($low - $first) / $pitch))}]
        if {$high >= $low && $first + $step * $pitch <= $high} {
          set reached 1
          break
        }
      }
      if {$reached} {
        break
      }
    }
    incr total
    if {!$reached} {
      incr missed
    }
  }
}
puts [format "metal2_pitch %.2f" [expr {double($pitch) / $dbu}]]
puts "signal_pins $total"
puts [format "pins_off_track %d %.1f%%" $missed [expr {100.0 * $missed / $total}]]
