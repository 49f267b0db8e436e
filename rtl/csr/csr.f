rtl/csr/kmap_csr.v
rtl/csr/kmap_csr_axil.v
rtl/csr/kmap_csr_rspq.v
rtl/csr/kmap_csr_err.v
