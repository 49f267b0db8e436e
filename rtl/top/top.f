rtl/top/kmap_slot.v
rtl/top/kmap_top.v
