rtl/stage/kmap_rmw.v
rtl/stage/kmap_sfu_alu.v
rtl/stage/kmap_sfu.v
rtl/stage/kmap_mtr.v
rtl/stage/kmap_mtr_meter.v
rtl/stage/kmap_mtr_count.v
