[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 80
cover: timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal -I include zl2_ram_1r1w.v zl2_remap.v zl2_remap_formal.sv
prep -flatten -top zl2_remap_formal
memory_map -formal
setundef -anyseq
setundef -zero -init
opt -full
techmap
opt -fast

[files]
include rtl/include
rtl/common/zl2_ram_1r1w.v
rtl/bank/zl2_remap.v
dv/formal/zl2_remap_formal.sv
