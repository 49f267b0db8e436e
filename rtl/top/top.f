rtl/top/kmap_top.v
