[tasks]
prove plain
bound
bmc plain
swap
quick
quick_pdr
reach_swap reach
reach_evict reach
reach_exchange reach
reach_backpressure reach
reach_late reach
reach_empty reach

[options]
prove: mode prove
prove: timeout 1800
bound: mode prove
bound: timeout 1800
bmc: mode bmc
bmc: depth 48
bmc: timeout 3600
swap: mode bmc
swap: depth 104
swap: timeout 7200
quick: mode bmc
quick: depth 110
quick: timeout 5400
quick_pdr: mode prove
quick_pdr: timeout 3600
reach: mode bmc
reach: expect fail
reach: timeout 1800
reach_swap: depth 90
reach_evict: depth 60
reach_exchange: depth 60
reach_backpressure: depth 60
reach_late: depth 30
reach_empty: depth 90

[engines]
prove: abc scorr; dc2; pdr
bound: abc scorr; dc2; pdr
bmc: abc bmc3
swap: smtbmc yices
quick: abc bmc3
quick_pdr: abc scorr; dc2; pdr
reach_swap: abc bmc3 -S 70
reach_empty: abc bmc3 -S 60
reach_evict: abc bmc3
reach_exchange: abc bmc3
reach_backpressure: abc bmc3
reach_late: abc bmc3

[script]
# Line mover sources, kept in this one list
plain: read_verilog -formal -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
bound: read_verilog -formal -DZL2_XFER_BOUND -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
swap: read_verilog -formal -defer -DSYNTHESIS -DZL2_XFER_QUICK -DZL2_XFER_ORDERED -DZL2_XFER_SCHEDULE -DZL2_XFER_BOUND -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
quick: read_verilog -formal -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_XFER_ORDERED -DZL2_XFER_BOUND -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
quick_pdr: read_verilog -formal -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
quick: chparam -set SWAP_BOUND 108 zl2_mig_xfer_formal
swap: chparam -set SWAP_BOUND 100 zl2_mig_xfer_formal
reach_swap: read_verilog -formal -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_XFER_ORDERED -DZL2_XFER_SCHEDULE -DZL2_XFER_REACH=1 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_evict: read_verilog -formal -DZL2_XFER_REACH=3 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_exchange: read_verilog -formal -DZL2_XFER_REACH=4 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_backpressure: read_verilog -formal -DZL2_XFER_REACH=5 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_late: read_verilog -formal -DZL2_XFER_REACH=6 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_empty: read_verilog -formal -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_XFER_EMPTY -DZL2_XFER_ORDERED -DZL2_XFER_SCHEDULE -DZL2_XFER_REACH=2 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
prep -flatten -top zl2_mig_xfer_formal
memory_map -formal
# Don't-care values (the write data of a disabled memory write) are resolved
# as synthesis would before anything left undriven becomes a free input
opt -full
setundef -undriven -anyseq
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
rtl/bank/zl2_mig_xfer_eop.v
rtl/bank/zl2_mig_xfer_lines.v
rtl/bank/zl2_mig_xfer.v
dv/formal/zl2_mig_xfer_formal.sv
