rtl/csr/zl2_csr.v
