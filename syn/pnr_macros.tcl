# group and slice of a macro from its instance name, group 0 in a memory of
# a single kmap_sram_sp
proc kmap_sram_key {name} {
  if {![regexp {g_slice\\?\[([0-9]+)\\?\]} $name -> slice]} {
    error "macro $name has no slice number"
  }
  set group 0
  regexp {g_group\\?\[([0-9]+)\\?\]} $name -> group
  return [list $group $slice]
}

# memory macros by group and slice
proc kmap_sram_macros {} {
  set macros {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {![string match RM_IHPSG13_* [[$inst getMaster] getName]]} {
      continue
    }
    set key [kmap_sram_key [$inst getName]]
    if {[dict exists $macros {*}$key]} {
      error "macros [[dict get $macros {*}$key] getName] and [$inst getName] share group and slice $key"
    }
    dict set macros {*}$key $inst
  }
  return $macros
}

# stops unless the groups 0 to groups-1 each hold the slices 0 to slices-1 and
# nothing else
proc kmap_sram_expect {macros unit groups slices} {
  set found 0
  dict for {group by_slice} $macros {
    incr found [dict size $by_slice]
  }
  for {set group 0} {$group < $groups} {incr group} {
    for {set slice 0} {$slice < $slices} {incr slice} {
      if {![dict exists $macros $group $slice]} {
        error "$unit: no macro in group $group slice $slice, $found macros found"
      }
    }
  }
  if {$found != $groups * $slices} {
    error "$unit: $found macros, expected [expr {$groups * $slices}]"
  }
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
