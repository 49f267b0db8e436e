// Bound by module name, because an instance path is not accepted as a bind
// target. An instance without counters keeps them at zero.
bind kmap_pwr kmap_pwr_sva #(
    .BANKS   (BANKS),
    .COUNT_W (COUNT_W),
    .CARRIAGE(CARRIAGE)
) u_pwr_sva (
    .*
);
