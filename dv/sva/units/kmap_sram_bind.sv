bind kmap_sram_sp kmap_sram_sva u_sram_sva (.*);
