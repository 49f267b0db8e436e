rtl/stage/kmap_rmw.v
rtl/stage/kmap_sfu_alu.v
rtl/stage/kmap_sfu.v
