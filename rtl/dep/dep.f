rtl/dep/kmap_dep.v
rtl/dep/kmap_dep_cfg.v
rtl/dep/kmap_dep_plan.v
rtl/dep/kmap_dep_dsc.v
rtl/dep/kmap_dep_xbar.v
rtl/dep/kmap_dep_csum.v
rtl/dep/kmap_dep_obuf.v
