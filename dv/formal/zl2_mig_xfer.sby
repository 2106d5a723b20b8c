[tasks]
prove
bound
bmc
cover

[options]
prove: mode prove
bound: mode prove
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 80

[engines]
prove: abc scorr; dc2; pdr
bound: abc scorr; dc2; pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
# Line mover sources, kept in this one list
bound: read_verilog -formal -DZL2_XFER_BOUND -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
~bound: read_verilog -formal -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
prep -flatten -top zl2_mig_xfer_formal
memory_map -formal
setundef -anyseq
setundef -zero -init
opt -full
techmap
opt -fast

[files]
include rtl/include
rtl/common/zl2_fifo.v
rtl/common/zl2_ram_1r1w.v
rtl/bank/zl2_park.v
rtl/bank/zl2_mig_window.v
rtl/bank/zl2_mig_xfer_park.v
rtl/bank/zl2_mig_xfer_send.v
rtl/bank/zl2_mig_xfer.v
dv/formal/zl2_mig_xfer_formal.sv
