[tasks]
ids
order
cover

[options]
ids: mode prove
order: mode bmc
order: depth 15
cover: mode cover
cover: depth 30
timeout 900

[engines]
ids: abc scorr; dc2; pdr
order: smtbmc yices
cover: smtbmc yices

[script]
ids: read_verilog -formal -D ZL2_FORMAL_IDS -I include zl2_rr_arb.v zl2_fifo.v zl2_ram_1r1w.v zl2_mem_write_control.v zl2_mem_write.v zl2_mem.v zl2_mem_formal.sv
~ids: read_verilog -formal -I include zl2_rr_arb.v zl2_fifo.v zl2_ram_1r1w.v zl2_mem_write_control.v zl2_mem_write.v zl2_mem.v zl2_mem_formal.sv
prep -flatten -top zl2_mem_formal
memory_map -formal
setundef -anyseq
setundef -zero -init
opt -full
techmap
opt -fast

[files]
include rtl/include
rtl/common/zl2_rr_arb.v
rtl/common/zl2_fifo.v
rtl/common/zl2_ram_1r1w.v
rtl/mem/zl2_mem_write_control.v
rtl/mem/zl2_mem_write.v
rtl/mem/zl2_mem.v
dv/formal/zl2_mem_formal.sv
