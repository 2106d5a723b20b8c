rtl/csr/zl2_csr_cross.v
rtl/csr/zl2_csr_command.v
rtl/csr/zl2_csr_error.v
rtl/csr/zl2_csr.v
