bind kmap_mtr kmap_mtr_sva u_mtr_sva (.*);
