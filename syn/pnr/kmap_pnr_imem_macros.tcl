source [file join [file dirname [info script]] .. pnr_macros.tcl]

# Nine macros stacked against the left edge with their pins down, each above a
# channel of 128 um. The channels open into a strip of 150 um on the right,
# which carries the vertical wiring past the macros and the ports.
set slices [kmap_sram_slices]
if {[dict size $slices] != 9} {
  error "kmap_pnr_imem: [dict size $slices] macros, expected 9"
}
for {set slice 0} {$slice < 9} {incr slice} {
  kmap_place_macro [dict get $slices $slice] 40.32 [expr {151.2 + 192.78 * $slice}] R0 10.0
}
