rtl/lib/kmap_rst_sync.v
rtl/lib/kmap_icg.v
rtl/lib/kmap_sram_sp.v
rtl/lib/kmap_secded_enc.v
rtl/lib/kmap_secded_dec.v
rtl/lib/kmap_slot.v
rtl/lib/kmap_prog_bank.v
