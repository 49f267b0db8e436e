rtl/prs/kmap_prs.v
rtl/prs/kmap_prs_map.v
rtl/prs/kmap_prs_cfg.v
rtl/prs/kmap_prs_in.v
rtl/prs/kmap_prs_step.v
rtl/prs/kmap_prs_ext.v
rtl/prs/kmap_prs_csum.v
