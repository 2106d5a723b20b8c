[tasks]
bmc
cover
prove

[options]
prove: mode prove
prove: timeout 3600
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 12
bmc: timeout 1800
cover: timeout 1800

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal -I include zl2_fifo.v zl2_plru16.v zl2_tagdir_sched.v zl2_tagdir_victim.v zl2_tagdir_maint_decide.v zl2_tagdir_decide.v zl2_tagdir_engine_decide.v zl2_tagdir_lane.v zl2_tagdir_engine_answer.v zl2_tagdir_install.v zl2_tagdir_engine.v zl2_tagdir_readout.v zl2_tagdir_pipe.v zl2_tagdir_pipe_formal.sv
prep -flatten -top zl2_tagdir_pipe_formal
memory_map -formal
setundef -anyseq
opt -full
techmap
opt -fast

[files]
include rtl/include
rtl/common/zl2_fifo.v
rtl/common/zl2_plru16.v
rtl/bank/zl2_tagdir_sched.v
rtl/bank/zl2_tagdir_victim.v
rtl/bank/zl2_tagdir_maint_decide.v
rtl/bank/zl2_tagdir_decide.v
rtl/bank/zl2_tagdir_engine_decide.v
rtl/bank/zl2_tagdir_lane.v
rtl/bank/zl2_tagdir_engine_answer.v
rtl/bank/zl2_tagdir_install.v
rtl/bank/zl2_tagdir_engine.v
rtl/bank/zl2_tagdir_readout.v
rtl/bank/zl2_tagdir_pipe.v
dv/formal/zl2_tagdir_pipe_formal.sv
dv/formal/zl2_tagdir_legal.vh
