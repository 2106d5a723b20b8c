[tasks]
decide decide_cover: decision
array array_cover: storage

[options]
decide: mode prove
decide_cover: mode cover
decide_cover: depth 1
array: mode prove
array_cover: mode cover
array_cover: depth 30
timeout 900

[engines]
decide: abc pdr
array: abc pdr
decide_cover: smtbmc yices
array_cover: smtbmc yices

[script]
decision: read_verilog -formal -I include zl2_plru16.v zl2_tagdir_victim.v zl2_tagdir_maint_decide.v zl2_tagdir_decide.v zl2_tagdir_engine_decide.v zl2_tagdir_formal.sv
decision: prep -flatten -top zl2_tagdir_formal
storage: read_verilog -formal -I include zl2_ram_sp.v zl2_tagdir_array.v zl2_tagdir_array_formal.sv
storage: prep -flatten -top zl2_tagdir_array_formal
storage: memory_map -formal
setundef -anyseq
opt -full
techmap
opt -fast

[files]
include rtl/include
rtl/common/zl2_plru16.v
rtl/common/zl2_ram_sp.v
rtl/bank/zl2_tagdir_victim.v
rtl/bank/zl2_tagdir_maint_decide.v
rtl/bank/zl2_tagdir_decide.v
rtl/bank/zl2_tagdir_engine_decide.v
rtl/bank/zl2_tagdir_array.v
dv/formal/zl2_tagdir_formal.sv
dv/formal/zl2_tagdir_legal.vh
dv/formal/zl2_tagdir_array_formal.sv
