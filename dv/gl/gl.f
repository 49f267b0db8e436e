+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/csr/csr.f
-f rtl/prs/prs.f
-f rtl/dep/dep.f
rtl/stage/kmap_pwr.v
-f rtl/top/top.f
