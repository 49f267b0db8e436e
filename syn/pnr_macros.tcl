# memory macros by slice
proc kmap_sram_slices {} {
  set slices {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {![string match RM_IHPSG13_* [[$inst getMaster] getName]]} {
      continue
    }
    if {![regexp {g_slice\\?\[([0-9]+)\\?\]} [$inst getName] -> slice]} {
      error "macro [$inst getName] has no slice number"
    }
    dict set slices $slice $inst
  }
  return $slices
}

# Every macro is placed FIRM, so the macro placer finds nothing to place and
# adds no blockages of its own. The halo is a hard placement blockage over the
# macro and the given margin, which global and detailed placement both honour.
proc kmap_place_macro {inst x y orient halo} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set row [lindex [$block getRows] 0]
  set row_y [lindex [$row getOrigin] 1]
  set row_height [[$row getSite] getHeight]
  set track [expr {round(0.48 * $dbu)}]

  # x on the Metal2 tracks, y on a row boundary
  set x_dbu [expr {round($x * $dbu / $track) * $track}]
  set y_dbu [expr {$row_y + round(($y * $dbu - $row_y) / double($row_height)) * $row_height}]

  $inst setOrient $orient
  $inst setLocation $x_dbu $y_dbu
  $inst setPlacementStatus FIRM

  set box [$inst getBBox]
  set margin [expr {round($halo * $dbu)}]
  odb::dbBlockage_create $block [expr {[$box xMin] - $margin}] [expr {[$box yMin] - $margin}] \
    [expr {[$box xMax] + $margin}] [expr {[$box yMax] + $margin}]
  puts [format "macro %s at %.2f %.2f %s, halo %.1f um" [$inst getName] \
    [expr {double($x_dbu) / $dbu}] [expr {double($y_dbu) / $dbu}] $orient $halo]
}
