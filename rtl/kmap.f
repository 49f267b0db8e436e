+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/csr/csr.f
-f rtl/prs/prs.f
-f rtl/stage/match.f
-f rtl/stage/action.f
-f rtl/stage/rmw.f
-f rtl/dep/dep.f
-f rtl/top/top.f
