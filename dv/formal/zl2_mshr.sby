[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30
timeout 900

[engines]
prove: abc scorr; dc2; pdr
cover: smtbmc yices

[script]
read_verilog -formal -I include zl2_rr_arb.v zl2_fifo.v zl2_ram_1r1w.v zl2_mshr.v zl2_mshr_formal.sv
prep -flatten -top zl2_mshr_formal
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
rtl/bank/zl2_mshr.v
dv/formal/zl2_mshr_formal.sv
