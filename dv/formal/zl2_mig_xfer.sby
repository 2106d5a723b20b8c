[tasks]
prove plain
bound
bmc plain
free
free_tight
swap
quick
quick_pdr
reach_swap reach
reach_evict reach
reach_exchange reach
reach_backpressure reach
reach_late reach
reach_second reach
reach_answer2 reach
reach_empty reach
induct inv free_inv
induct_cti inv free_inv
invariants inv fixed_inv
invariants_pdr inv fixed_inv
invariants_empty inv

[options]
prove: mode prove
prove: timeout 1800
bound: mode prove
bound: timeout 1800
bmc: mode bmc
bmc: depth 48
bmc: timeout 3600
free: mode bmc
free: depth 120
free: timeout 1800
free_tight: mode bmc
free_tight: depth 120
free_tight: timeout 1800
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
reach_second: depth 60
reach_answer2: depth 60
induct: mode prove
induct: depth 3
induct: timeout 1800
induct_cti: mode prove
induct_cti: depth 1
induct_cti: timeout 1800
invariants: mode bmc
invariants: depth 104
invariants: timeout 7200
invariants_pdr: mode prove
invariants_pdr: timeout 1800
invariants_empty: mode bmc
invariants_empty: depth 104
invariants_empty: timeout 7200
reach_empty: depth 90

[engines]
prove: abc scorr; dc2; pdr
bound: abc scorr; dc2; pdr
bmc: abc bmc3
free: abc bmc3
free_tight: abc bmc3
swap: smtbmc yices
quick: abc bmc3
quick_pdr: abc scorr; dc2; pdr
reach_swap: abc bmc3 -S 70
reach_empty: abc bmc3 -S 60
reach_evict: abc bmc3
reach_exchange: abc bmc3
reach_backpressure: abc bmc3
reach_late: abc bmc3
reach_second: abc bmc3
reach_answer2: abc bmc3
induct: smtbmc yices
induct_cti: smtbmc yices
invariants: abc bmc3
invariants_pdr: abc scorr; dc2; pdr
invariants_empty: abc bmc3

[script]
# Line mover sources, kept in this one list
plain: read_verilog -formal -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
free_inv: read_verilog -formal -defer -DSYNTHESIS -DZL2_XFER_INDUCT -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
fixed_inv: read_verilog -formal -defer -DSYNTHESIS -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_XFER_ORDERED -DZL2_XFER_SCHEDULE -DZL2_XFER_INDUCT -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
invariants_empty: read_verilog -formal -defer -DSYNTHESIS -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_XFER_EMPTY -DZL2_XFER_ORDERED -DZL2_XFER_SCHEDULE -DZL2_XFER_INDUCT -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
bound: read_verilog -formal -DZL2_XFER_BOUND -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
free: read_verilog -formal -defer -DSYNTHESIS -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
free_tight: read_verilog -formal -defer -DSYNTHESIS -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
swap: read_verilog -formal -defer -DSYNTHESIS -DZL2_XFER_QUICK -DZL2_XFER_ORDERED -DZL2_XFER_SCHEDULE -DZL2_XFER_BOUND -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
quick: read_verilog -formal -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_XFER_ORDERED -DZL2_XFER_BOUND -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
quick_pdr: read_verilog -formal -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
quick: chparam -set SWAP_BOUND 108 zl2_mig_xfer_formal
swap: chparam -set SWAP_BOUND 100 zl2_mig_xfer_formal
free_tight: chparam -set ANSWER_MAX 3 -set READY_STALL_MAX 1 -set LANE_MAX 2 -set CMD_DELAY_MAX 1 -set BUSY_MAX 4 -set RETRY_MAX 1 zl2_mig_xfer_formal
reach_swap: read_verilog -formal -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_XFER_ORDERED -DZL2_XFER_SCHEDULE -DZL2_XFER_REACH=1 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_evict: read_verilog -formal -DZL2_XFER_REACH=3 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_exchange: read_verilog -formal -DZL2_XFER_REACH=4 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_backpressure: read_verilog -formal -DZL2_XFER_REACH=5 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_late: read_verilog -formal -DZL2_XFER_REACH=6 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_second: read_verilog -formal -DZL2_XFER_REACH=7 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_answer2: read_verilog -formal -DZL2_XFER_REACH=8 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
reach_empty: read_verilog -formal -DZL2_XFER_QUICK -DZL2_XFER_FIXED -DZL2_XFER_EMPTY -DZL2_XFER_ORDERED -DZL2_XFER_SCHEDULE -DZL2_XFER_REACH=2 -DZL2_PA_W=14 -DZL2_LINE_BITS=64 -DZL2_PAGE_OFFSET_W=8 -DZL2_SWAP_SEQ_W=2 -DZL2_PARK_ENTRIES=2 -I include zl2_fifo.v zl2_ram_1r1w.v zl2_park.v zl2_mig_window.v zl2_mig_xfer_park.v zl2_mig_xfer_send.v zl2_mig_xfer_eop.v zl2_mig_xfer_lines.v zl2_mig_xfer.v zl2_mig_xfer_formal.sv
prep -flatten -top zl2_mig_xfer_formal
memory_map -formal
# The invariants read both movers' registers through probe wires of the
# harness, connected here after flattening. A renamed register stops the task
# with a connect error.
--pycode-begin--
registers = [
    ("phase", "phase_reg"), ("op", "op_reg"), ("running", "running_reg"), ("lock", "lock_reg"),
    ("settle", "settle_reg"), ("settled", "settled_reg"), ("drained", "drained_reg"),
    ("lock_busy", "lock_busy_reg"), ("fail", "fail_reg"), ("abort", "abort_reg"),
    ("local", "local_reg"), ("install", "install_enable_reg"), ("empty", "empty_reg"),
    ("seq", "seq_reg"), ("partner_vector", "partner_vector_reg"), ("frame", "frame_reg[0]"),
    ("partner_frame", "frame_reg[1]"), ("partner_ep", "partner_ep_reg"),
    ("page_out", "page_out_reg"), ("page_in", "page_in_reg"),
    ("trk_issued", "trk_issued_reg"), ("trk_reserved", "trk_reserved_reg"),
    ("trk_used", "trk_used_reg"), ("trk_claimed", "trk_claimed_reg"),
    ("records_seen", "records_seen_reg"), ("inflight", "inflight_reg"),
    ("credits", "credits_reg"), ("extract_pending", "extract_pending_reg"),
    ("own_out", "own_out_reg"), ("rx_last", "rx_last_reg"), ("rx_end", "rx_end_reg"),
    ("retry_read", "u_retry.read_ptr_reg"), ("retry_write", "u_retry.write_ptr_reg"),
    ("retry_count", "u_retry.count_reg"),
    ("retry2_read", "u_retry2.read_ptr_reg"), ("retry2_write", "u_retry2.write_ptr_reg"),
    ("retry2_count", "u_retry2.count_reg"),
    ("rdata", "u_window.g_beat[0].u_ram.rdata_reg"), ("full", "u_window.full_reg"),
    ("done", "u_window.done_reg"), ("issue", "u_window.issue_ptr_reg"),
    ("free", "u_window.free_ptr_reg"), ("pending", "u_window.pending_reg"),
    ("present0", "u_lines.present_reg[0]"), ("present1", "u_lines.present_reg[1]"),
    ("vacated0", "u_lines.vacated_reg[0]"), ("vacated1", "u_lines.vacated_reg[1]"),
    ("quarantine0", "u_lines.quarantine_reg[0]"), ("quarantine1", "u_lines.quarantine_reg[1]"),
    ("rsv_valid0", "u_lines.rsv_valid_reg[0]"), ("rsv_valid1", "u_lines.rsv_valid_reg[1]"),
    ("fix", "u_lines.fix_reg"), ("fixed", "u_lines.fixed_reg"),
    ("window_read", "u_eop.window_read_reg"), ("line_hold", "u_eop.line_hold_reg"),
    ("window_read2", "u_eop2.window_read_reg"), ("line_hold2", "u_eop2.line_hold_reg"),
    ("outq_read", "u_send.u_outq.read_ptr_reg"), ("outq_write", "u_send.u_outq.write_ptr_reg"),
    ("outq_count", "u_send.u_outq.count_reg"), ("markers", "u_send.markers_sent_reg"),
    ("credit_return", "u_send.credit_return_reg"), ("tx_beat", "u_send.tx_beat_reg"),
    ("tx_seq", "u_send.tx_seq_reg"), ("out_valid", "u_send.out_valid_reg"),
    ("out_flit", "u_send.out_flit_reg"), ("end_sent", "u_send.end_sent_reg"),
    ("rx_valid", "u_send.rx_valid_reg"), ("rx_flit", "u_send.rx_flit_reg"),
    ("park_count", "u_park.u_park.count_reg"), ("park_held", "u_park.u_park.held_reg"),
    ("hand_count", "u_park.u_handoff.count_reg"), ("hand_held", "u_park.u_handoff.held_reg"),
]
for bank in range(2):
    mover = f"g_bank[{bank}].dut"
    probe = f"g_probe[{bank}]"
    for name, register in registers:
        output(f"inv: connect -set {probe}.{name}_probe {mover}.{register}")
    for entry in range(8):
        output(f"inv: connect -set {probe}.g_queue[{entry}].outq_probe {mover}.u_send.u_outq.slot_reg[{entry}]")
    for entry in range(16):
        output(f"inv: connect -set {probe}.g_retry[{entry}].retry_probe {mover}.u_retry.slot_reg[{entry}]")
        output(f"inv: connect -set {probe}.g_retry[{entry}].retry2_probe {mover}.u_retry2.slot_reg[{entry}]")
    for slot in range(4):
        output(f"inv: connect -set {probe}.g_slot[{slot}].meta_probe {mover}.u_window.meta_reg[{slot}]")
        output(f"inv: connect -set {probe}.g_slot[{slot}].beats_probe {mover}.u_window.beats_reg[{slot}]")
        output(f"inv: connect -set {probe}.g_slot[{slot}].mem_probe {mover}.u_window.g_beat[0].u_ram.mem[{slot}]")
--pycode-end--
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
dv/formal/zl2_mig_xfer_invariants.vh
