rtl/mem/zl2_mem_write_control.v
rtl/mem/zl2_mem_write.v
rtl/mem/zl2_mem.v
