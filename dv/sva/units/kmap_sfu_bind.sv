bind kmap_rmw kmap_rmw_sva #(
    .CELL_W (CELL_W),
    .IDX_W  (IDX_W),
    .WORD_AW(WORD_AW),
    .DATA_W (DATA_W),
    .CHK_W  (CHK_W)
) u_rmw_sva (.*);
bind kmap_sfu kmap_sfu_sva u_sfu_sva (.*);
bind kmap_sfu_alu kmap_sfu_alu_sva u_alu_sva (.*);
