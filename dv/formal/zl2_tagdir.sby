[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 1

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal -I include zl2_plru16.v zl2_tagdir_victim.v zl2_tagdir_maint_decide.v zl2_tagdir_decide.v zl2_tagdir_engine_decide.v zl2_tagdir_formal.sv
prep -flatten -top zl2_tagdir_formal
setundef -anyseq
opt -full
techmap
opt -fast

[files]
include rtl/include
rtl/common/zl2_plru16.v
rtl/bank/zl2_tagdir_victim.v
rtl/bank/zl2_tagdir_maint_decide.v
rtl/bank/zl2_tagdir_decide.v
rtl/bank/zl2_tagdir_engine_decide.v
dv/formal/zl2_tagdir_formal.sv
