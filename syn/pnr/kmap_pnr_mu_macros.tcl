source [file join [file dirname [info script]] .. pnr_macros.tcl]

# The three macros stand in one row, mirrored so that their pins face up into
# the channel that holds all of the unit's logic. Stacked, they left the global
# router with overflow between the macros and the side pins.
set macros [kmap_sram_macros]
kmap_sram_expect $macros kmap_pnr_mu 1 3
foreach slice {0 1 2} x {40.32 864.96 1689.6} {
  kmap_place_macro [dict get $macros 0 $slice] $x 40.0 MX 10.0
}
