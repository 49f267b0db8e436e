// Bound by module name, because an instance path is not accepted as a bind
// target. An instance without counters keeps them at zero.
bind kmap_pwr kmap_pwr_sva #(
    .BANKS   (BANKS),
    .COUNTERS(COUNTERS),
    .COUNT_W (COUNT_W),
    .CARRIAGE(CARRIAGE),
    .RMW_W   (PWR_RMW_W),
    .MEMEN_W (PWR_MEMEN_W)
) u_pwr_sva (.*);
