rtl/stage/kmap_stage.v
rtl/stage/kmap_kx.v
rtl/stage/kmap_em.v
rtl/stage/kmap_em_prog.v
rtl/stage/kmap_em_cmd.v
rtl/stage/kmap_em_client.v
rtl/stage/kmap_em_way.v
rtl/stage/kmap_em_ad.v
rtl/stage/kmap_em_err.v
rtl/stage/kmap_em_mu.v
rtl/stage/kmap_tcam.v
rtl/stage/kmap_pwr.v
