rtl/stage/kmap_rmw.v
