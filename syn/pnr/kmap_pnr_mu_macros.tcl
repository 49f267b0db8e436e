source [file join [file dirname [info script]] .. pnr_macros.tcl]

# The three macros stand in one row, mirrored so that their pins face up into
# the channel that holds all of the unit's logic. Stacked, they left the global
# router with overflow between the macros and the side pins.
set slices [kmap_sram_slices]
if {[dict size $slices] != 3} {
  error "kmap_pnr_mu: [dict size $slices] macros, expected 3"
}
foreach slice {0 1 2} x {40.32 864.96 1689.6} {
  kmap_place_macro [dict get $slices $slice] $x 40.0 MX 10.0
}
