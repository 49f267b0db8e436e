source [file join [file dirname [info script]] .. pnr_macros.tcl]

# Nine macros stacked against the left edge with their pins down, in the order
# of their bits (group by group, slice by slice), each above a channel of
# 128 um. The channels open into a strip of 150 um on the right, which carries
# the vertical wiring past the macros and the ports.
set macros [kmap_sram_macros]
kmap_sram_expect $macros kmap_pnr_imem 3 3
foreach group {0 1 2} {
  foreach slice {0 1 2} {
    set row [expr {3 * $group + $slice}]
    kmap_place_macro [dict get $macros $group $slice] 40.32 [expr {151.2 + 192.78 * $row}] R0 10.0
  }
}
