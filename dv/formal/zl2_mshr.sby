[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 25
cover: mode cover
cover: depth 30

[engines]
cover: smtbmc yices
bmc: smtbmc yices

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
