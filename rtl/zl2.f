// Zarasai-L2 sources, relative to the repository root
+incdir+rtl/include

// Common blocks
rtl/common/zl2_fifo.v
rtl/common/zl2_ram_sp.v
rtl/common/zl2_ram_1r1w.v
rtl/common/zl2_sync.v
rtl/common/zl2_secded_enc.v
rtl/common/zl2_secded_dec.v
rtl/common/zl2_plru16.v
rtl/common/zl2_rr_arb.v

// Units, leaf modules before the modules that instantiate them
