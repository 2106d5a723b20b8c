// Line mover of a bank's swap engine. It runs the commands of zl2_mig on
// one frame (two frames in a one-bank swap): it scans the frame, reserves
// ways, locks it, streams its lines to the partner under a window of line
// credits while installing the partner's lines, and at unlock replays or
// hands over the requests that parked on the lock. The stream does not wait
// for the drain, because the pipeline retries the extraction of a line that
// is still busy, but xf_drained tells the engine when the commits may start. Every access to the
// cache arrays goes through engine operations that the tag pipeline runs in
// its engine lane and answers in order of its own choosing.
module zl2_mig_xfer #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    xf_cmd_valid,
    xf_cmd_ready,
    xf_cmd_op,
    xf_cmd_frame,
    xf_cmd_partner_frame,
    xf_cmd_partner_ep,
    xf_cmd_page_out,
    xf_cmd_page_in,
    xf_cmd_vector,
    xf_cmd_count,
    xf_cmd_empty,
    xf_done_valid,
    xf_done_ok,
    xf_done_vector,
    xf_done_count,
    xf_drained,
    s_mig_valid,
    s_mig_flit,
    m_mig_valid,
    m_mig_ready,
    m_mig_flit,
    eop_valid,
    eop_ready,
    eop_kind,
    eop_id,
    eop_set,
    eop_tag,
    eop_way,
    eop_addr,
    eop_install_addr,
    eop_cpn,
    eop_sharers,
    eop_owner,
    eop_dirty,
    eop_poison,
    eop_record_valid,
    eop_record_kind,
    eop_record_core,
    eop_record_txn,
    eop_line_valid,
    eop_line,
    eop_flit,
    eop2_valid,
    eop2_ready,
    eop2_id,
    eop2_set,
    eop2_way,
    eop2_addr,
    eop2_cpn,
    eop2_sharers,
    eop2_owner,
    eop2_dirty,
    eop2_poison,
    eop2_record_valid,
    eop2_record_kind,
    eop2_record_core,
    eop2_record_txn,
    eop2_line_valid,
    eop2_line,
    eop_rsp_valid,
    eop_rsp_kind,
    eop_rsp_id,
    eop_rsp_retry,
    eop_rsp_ok,
    eop_rsp_present,
    eop_rsp_way,
    eop_rsp_sharers,
    eop_rsp_owner,
    eop_rsp_dirty,
    eop_rsp_poison,
    eop_rsp_uncorrectable,
    eop_rsp_quarantined,
    eop_rsp_record_valid,
    eop_rsp_record_kind,
    eop_rsp_record_core,
    eop_rsp_record_txn,
    eop_rsp_line,
    eop_rsp_flit,
    eop2_rsp_valid,
    eop2_rsp_kind,
    eop2_rsp_id,
    eop2_rsp_retry,
    eop2_rsp_ok,
    eop2_rsp_way,
    eop2_rsp_quarantined,
    lock_valid,
    lock_frame,
    lock_busy,
    lock_records,
    store_empty,
    park_valid,
    park_ready,
    park_flit,
    rsv_set,
    rsv_ways,
    probe_set,
    probe_way,
    probe_reserved
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  // Commands from zl2_mig
  input xf_cmd_valid;
  output xf_cmd_ready;
  input [XF_OP_W-1:0] xf_cmd_op;
  input [CPN_W-1:0] xf_cmd_frame;
  input [CPN_W-1:0] xf_cmd_partner_frame;
  input [EP_W-1:0] xf_cmd_partner_ep;
  input [PAGE_W-1:0] xf_cmd_page_out;
  input [PAGE_W-1:0] xf_cmd_page_in;
  input [LINES_PER_PAGE-1:0] xf_cmd_vector;
  // Records are reserved as they arrive with their lines, so the partner's
  // count is not needed here
  // verilator lint_off UNUSEDSIGNAL
  input [4:0] xf_cmd_count;
  // verilator lint_on UNUSEDSIGNAL
  input [1:0] xf_cmd_empty;
  output xf_done_valid;
  output xf_done_ok;
  output [LINES_PER_PAGE-1:0] xf_done_vector;
  output [4:0] xf_done_count;
  output xf_drained;
  // Migration lane, line mover sub-operations only
  input [1:0] s_mig_valid;
  input [2*DF_W-1:0] s_mig_flit;
  output m_mig_valid;
  input m_mig_ready;
  output [DF_W-1:0] m_mig_flit;
  // Engine operations
  output eop_valid;
  input eop_ready;
  output [EOP_KIND_W-1:0] eop_kind;
  output [EOP_ID_W-1:0] eop_id;
  output [SET_W-1:0] eop_set;
  output [TAG_W-1:0] eop_tag;
  output [WAY_W-1:0] eop_way;
  output [LINE_ADDR_W-1:0] eop_addr;
  output [LINE_ADDR_W-1:0] eop_install_addr;
  output [CPN_W-1:0] eop_cpn;
  output [NUM_CORES-1:0] eop_sharers;
  output eop_owner;
  output eop_dirty;
  output eop_poison;
  output eop_record_valid;
  output [REQ_KIND_W-1:0] eop_record_kind;
  output [CORE_W-1:0] eop_record_core;
  output [TXN_W-1:0] eop_record_txn;
  output eop_line_valid;
  output [LINE_BITS-1:0] eop_line;
  output [CF_W-1:0] eop_flit;
  // Second engine port, the install at the head of the window
  output eop2_valid;
  input eop2_ready;
  output [EOP_ID_W-1:0] eop2_id;
  output [SET_W-1:0] eop2_set;
  output [WAY_W-1:0] eop2_way;
  output [LINE_ADDR_W-1:0] eop2_addr;
  output [CPN_W-1:0] eop2_cpn;
  output [NUM_CORES-1:0] eop2_sharers;
  output eop2_owner;
  output eop2_dirty;
  output eop2_poison;
  output eop2_record_valid;
  output [REQ_KIND_W-1:0] eop2_record_kind;
  output [CORE_W-1:0] eop2_record_core;
  output [TXN_W-1:0] eop2_record_txn;
  output eop2_line_valid;
  output [LINE_BITS-1:0] eop2_line;
  input eop_rsp_valid;
  input [EOP_KIND_W-1:0] eop_rsp_kind;
  input [EOP_ID_W-1:0] eop_rsp_id;
  input eop_rsp_retry;
  input eop_rsp_ok;
  input eop_rsp_present;
  input [WAY_W-1:0] eop_rsp_way;
  input [NUM_CORES-1:0] eop_rsp_sharers;
  input eop_rsp_owner;
  input eop_rsp_dirty;
  input eop_rsp_poison;
  input eop_rsp_uncorrectable;
  input eop_rsp_quarantined;
  input eop_rsp_record_valid;
  input [REQ_KIND_W-1:0] eop_rsp_record_kind;
  input [CORE_W-1:0] eop_rsp_record_core;
  input [TXN_W-1:0] eop_rsp_record_txn;
  input [LINE_BITS-1:0] eop_rsp_line;
  input [CF_W-1:0] eop_rsp_flit;
  input eop2_rsp_valid;
  input [EOP_KIND_W-1:0] eop2_rsp_kind;
  input [EOP_ID_W-1:0] eop2_rsp_id;
  input eop2_rsp_retry;
  input eop2_rsp_ok;
  // An install's way and quarantine come back through the line state
  // verilator lint_off UNUSEDSIGNAL
  input [WAY_W-1:0] eop2_rsp_way;
  input eop2_rsp_quarantined;
  // verilator lint_on UNUSEDSIGNAL
  // Demand side of the pipeline
  output [1:0] lock_valid;
  output [2*CPN_W-1:0] lock_frame;
  input [1:0] lock_busy;
  input [2*LOCK_RECORDS_W-1:0] lock_records;
  input store_empty;
  input park_valid;
  output park_ready;
  input [CF_W-1:0] park_flit;
  input [SET_W-1:0] rsv_set;
  output [WAYS-1:0] rsv_ways;
  input [SET_W-1:0] probe_set;
  input [WAY_W-1:0] probe_way;
  output probe_reserved;

  localparam LPP = LINES_PER_PAGE;
  localparam INDEX_W = LINE_IN_PAGE_W;
  localparam SEQ_W = INDEX_W + 1;
  localparam CREDIT_W = SWAP_SEQ_W + 1;
  localparam INFLIGHT_MAX = 16;
  localparam INFLIGHT_W = 5;
  localparam RETRY_W = EOP_KIND_W + EOP_ID_W;
  localparam OUTQ_DEPTH = 8;
  localparam OUTQ_COUNT_W = 4;
  localparam LOCK_SETTLE_CYCLES = 8;
  // Tracker entries reserved ahead of the records that need them, the
  // lane-E quota of the pipeline
  localparam TRK_AHEAD = 2;
  localparam TRK_COUNT_W = 6;
  localparam [CREDIT_W-1:0] HALF_WINDOW = SWAP_WINDOW / 2;

  // Phases
  localparam PHASE_W = 4;
  localparam PH_IDLE = 4'd0;
  localparam PH_SCAN = 4'd1;
  localparam PH_RESERVE = 4'd2;
  localparam PH_LOCK_SETTLE = 4'd3;
  localparam PH_LOCK_WAIT = 4'd4;
  localparam PH_STREAM = 4'd6;
  localparam PH_RELEASE = 4'd7;
  localparam PH_DRAIN = 4'd8;
  localparam PH_DONE = 4'd9;

  wire [STOP_W-1:0] own_bank_wide = widen_bank(bank_id);
  wire [  EP_W-1:0] own_ep = bank_ep(own_bank_wide);

  // Command
  reg [PHASE_W-1:0] phase_reg;
  reg [XF_OP_W-1:0] op_reg;
  reg [CPN_W-1:0] frame_reg[0:1];
  reg [EP_W-1:0] partner_ep_reg;
  reg [PAGE_W-1:0] page_out_reg;
  reg [PAGE_W-1:0] page_in_reg;
  reg local_reg;
  reg [LPP-1:0] partner_vector_reg;
  reg fail_reg;
  reg [4:0] record_count_reg;
  reg [3:0] settle_reg;

  reg running_reg;
  reg [1:0] lock_reg;
  reg [1:0] lock_busy_reg;
  reg settled_reg;
  reg drained_reg;
  wire swap_end = phase_reg == PH_DONE && (op_reg == XF_UNLOCK || op_reg == XF_ABORT);
  wire cmd_take = xf_cmd_valid && xf_cmd_ready;
  assign xf_cmd_ready = phase_reg == PH_IDLE && running_reg;

  // Line state of both sides
  wire [2*LPP-1:0] present;
  wire [1:0] vacated_all;
  wire head_vacated;
  wire head_reserved;
  wire head_quarantined;
  wire [WAY_W-1:0] head_way;
  wire head_own_reserved;
  wire head_own_present;
  wire head_fixed;
  wire retry_reserved;
  wire retry_quarantined;
  wire [WAY_W-1:0] retry_way;
  wire retry_own_reserved;
  wire retry_own_present;
  wire retry_fixed;
  wire fix_pending;
  wire [INDEX_W-1:0] fix_index;

  // Item sequencer for scans, reservations and extractions. A one-bank swap
  // scans and reserves both frames, index by index. Its stream extracts only
  // the partner frame's line of each index, and the exchange of that line
  // takes out the own frame's line. When both frames of a two-bank swap hold
  // a page, each bank extracts every second index (the bank with the lower
  // endpoint the even ones) and exchanges the partner's lines for the
  // others, so the stream takes 96 operations a bank instead of 128.
  reg [SEQ_W:0] seq_reg;
  reg [1:0] empty_reg;
  wire seq_pairs = local_reg && phase_reg != PH_STREAM;
  wire split = !local_reg && empty_reg == 2'b00;
  wire split_parity = partner_ep_reg < own_ep;
  wire [SEQ_W:0] seq_end = seq_pairs ? {1'b1, {SEQ_W{1'b0}}}
      : (split && phase_reg == PH_STREAM) ? {3'b001, {(INDEX_W - 1) {1'b0}}}
      : {2'b01, {INDEX_W{1'b0}}};
  wire seq_running = seq_reg != seq_end;
  wire seq_side = seq_pairs ? seq_reg[0] : local_reg && !empty_reg[1];
  wire [INDEX_W-1:0] seq_index = seq_pairs ? seq_reg[SEQ_W-1:1]
      : (split && phase_reg == PH_STREAM) ? {seq_reg[INDEX_W-2:0], split_parity}
      : seq_reg[INDEX_W-1:0];
  wire [LPP-1:0] other_vector = seq_side ? present[0+:LPP]
      : (local_reg ? present[LPP+:LPP] : partner_vector_reg);
  // An empty frame holds no line and no record, so it is not extracted
  wire seq_needed = phase_reg == PH_RESERVE
      ? other_vector[seq_index] && !present[{seq_side, seq_index}]
      : phase_reg != PH_STREAM || !empty_reg[seq_side];
  // The partner line's exchange needs a second window slot for its answer
  wire seq_exchange = local_reg && seq_side && !empty_reg[0];

  // Tracker entries for the partner's pending-miss records, reserved as the
  // records arrive with their lines
  reg [TRK_COUNT_W-1:0] trk_issued_reg;
  reg [TRK_COUNT_W-1:0] trk_reserved_reg;
  reg [TRK_COUNT_W-1:0] trk_used_reg;
  reg [TRK_COUNT_W-1:0] trk_claimed_reg;
  reg [TRK_COUNT_W-1:0] records_seen_reg;

  // Outstanding operations, and operations handed back for another try.
  // Each answer channel has its own retry queue, so two retries can come
  // back in one cycle, and the first channel's queue goes first.
  reg [INFLIGHT_W-1:0] inflight_reg;
  wire retry_valid;
  wire [RETRY_W-1:0] retry_data;
  wire retry_pop;
  wire retry1_valid;
  wire [RETRY_W-1:0] retry1_data;
  wire retry2_valid;
  wire [RETRY_W-1:0] retry2_data;
  wire retry_push = eop_rsp_valid && eop_rsp_retry && eop_rsp_kind != EOP_REPLAY;
  wire retry2_push = eop2_rsp_valid && eop2_rsp_retry;
  wire rsp2_final = eop2_rsp_valid && !eop2_rsp_retry;
  // verilator lint_off UNUSEDSIGNAL
  wire [4:0] retry_count;
  wire retry_room;
  wire [4:0] retry2_count;
  wire retry2_room;
  // verilator lint_on UNUSEDSIGNAL

  zl2_fifo #(
      .WIDTH(RETRY_W),
      .DEPTH(INFLIGHT_MAX)
  ) u_retry (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(retry_push),
      .s_ready(retry_room),
      .s_data({eop_rsp_kind, eop_rsp_id}),
      .m_valid(retry1_valid),
      .m_ready(retry_pop && retry1_valid),
      .m_data(retry1_data),
      .count(retry_count)
  );

  zl2_fifo #(
      .WIDTH(RETRY_W),
      .DEPTH(INFLIGHT_MAX)
  ) u_retry2 (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(retry2_push),
      .s_ready(retry2_room),
      .s_data({eop2_rsp_kind, eop2_rsp_id}),
      .m_valid(retry2_valid),
      .m_ready(retry_pop && !retry1_valid),
      .m_data(retry2_data),
      .count(retry2_count)
  );

  assign retry_valid = retry1_valid || retry2_valid;
  assign retry_data  = retry1_valid ? retry1_data : retry2_data;
  wire [SWAP_SEQ_W-1:0] retry_slot = retry_data[SWAP_SEQ_W-1:0];

  // Credits toward the receiving window and the outgoing queue
  reg [CREDIT_W-1:0] credits_reg;
  reg [OUTQ_COUNT_W-1:0] extract_pending_reg;
  wire [1:0] markers_needed = local_reg ? 2'd2 : 2'd1;
  wire [OUTQ_COUNT_W-1:0] outq_count;

  // Receive window
  wire rx_valid;
  wire [DF_W-1:0] rx_flit;
  wire win_credit_valid;
  wire [MIG_CREDIT_W-1:0] win_credit_count;
  wire win_handoff_valid;
  wire [CF_W-1:0] win_handoff_flit;
  wire win_end_valid;
  wire window_restart;
  wire head_valid;
  wire [SWAP_SEQ_W-1:0] head_slot;
  wire head_marker;
  wire head_take;
  wire head_side;
  wire [INDEX_W-1:0] head_index;
  wire head_line_valid;
  wire head_quarantine;
  wire [LINE_ADDR_W-1:0] head_addr;
  wire [NUM_CORES-1:0] head_sharers;
  wire head_owner;
  wire head_dirty;
  wire head_poison;
  wire head_record_valid;
  wire [REQ_KIND_W-1:0] head_record_kind;
  wire [CORE_W-1:0] head_record_core;
  wire [TXN_W-1:0] head_record_txn;
  wire retry_side;
  wire [INDEX_W-1:0] retry_index;
  wire retry_line_valid;
  wire retry_quarantine;
  wire [LINE_ADDR_W-1:0] retry_addr;
  wire [NUM_CORES-1:0] retry_sharers;
  wire retry_owner;
  wire retry_dirty;
  wire retry_poison;
  wire retry_record_valid;
  wire [REQ_KIND_W-1:0] retry_record_kind;
  wire [CORE_W-1:0] retry_record_core;
  wire [TXN_W-1:0] retry_record_txn;
  wire win_rd_valid;
  wire [SWAP_SEQ_W-1:0] window_slot;
  wire [LINE_BITS-1:0] window_line;
  wire win_done_valid;
  wire [SWAP_SEQ_W-1:0] win_done_slot;
  wire done_side;
  wire [INDEX_W-1:0] done_index;
  wire done_line;
  wire done_record;
  wire win_freed;
  wire win_freed_odd;
  wire win_freed_marker;
  wire win_empty;
  wire win_record;
  wire empty_take;
  wire freed_answer;
  wire win_freed2;
  wire win_freed2_odd;
  wire win_freed2_marker;
  wire freed2_answer;
  wire [1:0] credit_freed;
  wire done2_side;
  wire [INDEX_W-1:0] done2_index;
  wire done2_line;
  wire done2_record;
  reg [1:0] rx_last_reg;
  reg rx_end_reg;
  reg install_enable_reg;

  zl2_mig_window #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .restart(window_restart),
      .s_valid(rx_valid),
      .s_flit(rx_flit),
      .local_swap(local_reg),
      .local_frame(frame_reg[1]),
      .credit_valid(win_credit_valid),
      .credit_count(win_credit_count),
      .handoff_valid(win_handoff_valid),
      .handoff_flit(win_handoff_flit),
      .end_valid(win_end_valid),
      .head_valid(head_valid),
      .head_slot(head_slot),
      .head_marker(head_marker),
      .head_take(head_take),
      .head_skip(empty_take),
      .head_side(head_side),
      .head_index(head_index),
      .head_line_valid(head_line_valid),
      .head_quarantine(head_quarantine),
      .head_addr(head_addr),
      .head_sharers(head_sharers),
      .head_owner(head_owner),
      .head_dirty(head_dirty),
      .head_poison(head_poison),
      .head_record_valid(head_record_valid),
      .head_record_kind(head_record_kind),
      .head_record_core(head_record_core),
      .head_record_txn(head_record_txn),
      .retry_slot(retry_slot),
      .retry_side(retry_side),
      .retry_index(retry_index),
      .retry_line_valid(retry_line_valid),
      .retry_quarantine(retry_quarantine),
      .retry_addr(retry_addr),
      .retry_sharers(retry_sharers),
      .retry_owner(retry_owner),
      .retry_dirty(retry_dirty),
      .retry_poison(retry_poison),
      .retry_record_valid(retry_record_valid),
      .retry_record_kind(retry_record_kind),
      .retry_record_core(retry_record_core),
      .retry_record_txn(retry_record_txn),
      .rd_valid(win_rd_valid),
      .rd_slot(window_slot),
      .rd_line(window_line),
      .done_valid(win_done_valid),
      .done_slot(win_done_slot),
      .done_side(done_side),
      .done_index(done_index),
      .done_line(done_line),
      .done_record(done_record),
      .done2_valid(rsp2_final),
      .done2_slot(eop2_rsp_id[SWAP_SEQ_W-1:0]),
      .done2_side(done2_side),
      .done2_index(done2_index),
      .done2_line(done2_line),
      .done2_record(done2_record),
      .freed(win_freed),
      .freed_odd(win_freed_odd),
      .freed_marker(win_freed_marker),
      .freed2(win_freed2),
      .freed2_odd(win_freed2_odd),
      .freed2_marker(win_freed2_marker),
      .empty(win_empty),
      .record_arrived(win_record)
  );

  // Park and handoff buffers
  wire park_out_valid;
  wire park_out_ready;
  wire [CF_W-1:0] park_moved_flit;
  wire park_empty;
  wire hand_out_valid;
  wire hand_out_ready;
  wire [CF_W-1:0] hand_out_flit;
  wire park_to_partner;
  wire park_draining = phase_reg == PH_DRAIN;
  wire replay_back = eop_rsp_valid && eop_rsp_kind == EOP_REPLAY && eop_rsp_retry;
  reg abort_reg;

  zl2_mig_xfer_park #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_park (
      .clk(clk),
      .rst_n(rst_n),
      .locked(lock_reg != 2'b00),
      .draining(park_draining),
      .local_swap(local_reg),
      .abort(abort_reg),
      .frame(frame_reg[0]),
      .partner_frame(frame_reg[1]),
      .page_out(page_out_reg),
      .page_in(page_in_reg),
      .park_valid(park_valid),
      .park_ready(park_ready),
      .park_flit(park_flit),
      .handoff_valid(win_handoff_valid),
      .handoff_flit(win_handoff_flit),
      .replay_valid(eop_rsp_valid && eop_rsp_kind == EOP_REPLAY),
      .replay_retry(eop_rsp_retry),
      .replay_handoff(eop_rsp_id[0]),
      .replay_flit(eop_rsp_flit),
      .park_out_valid(park_out_valid),
      .park_out_ready(park_out_ready),
      .park_out_flit(park_moved_flit),
      .park_pass(park_to_partner),
      .park_empty(park_empty),
      .hand_out_valid(hand_out_valid),
      .hand_out_ready(hand_out_ready),
      .hand_out_flit(hand_out_flit)
  );

  // Engine operations
  wire eop_take = eop_valid && eop_ready;
  wire eop_load_ok = (!eop_valid || eop_take)
      && (retry_valid || inflight_reg != INFLIGHT_MAX[INFLIGHT_W-1:0]);

  // Source choice: operations handed back, window installs, the sequencer,
  // then replays
  wire [EOP_KIND_W-1:0] retry_kind = retry_data[EOP_ID_W+:EOP_KIND_W];
  wire [EOP_ID_W-1:0] retry_id = retry_data[EOP_ID_W-1:0];
  wire retry_window = retry_kind == EOP_INSTALL || retry_kind == EOP_EVICT
      || retry_kind == EOP_QUARANTINE || retry_kind == EOP_EXCHANGE;
  wire extract_room = ({1'b0, outq_count} + {1'b0, extract_pending_reg})
      < OUTQ_DEPTH[OUTQ_COUNT_W:0];
  wire [TRK_COUNT_W-1:0] trk_left = trk_reserved_reg - trk_used_reg;

  // A partner line that the own line of its index has not left for is
  // exchanged for it, so it does not wait for that line. Its answer has a
  // window slot already, but it needs room in the outgoing queue. An answer
  // that carries nothing (a split stream sends one for every index) only
  // frees its slot.
  wire take_retry = eop_load_ok && retry_valid;
  wire head_candidate = (local_reg && !head_side && !empty_reg[0])
      || (split && head_index[0] != split_parity);
  wire head_exchangeable = !head_quarantine
      && (!head_line_valid || head_own_reserved || head_own_present);
  wire head_exchange = head_candidate && head_exchangeable && !head_fixed;
  wire head_empty = !head_candidate && !head_line_valid && !head_record_valid && !head_quarantine;
  wire head_open = head_valid && install_enable_reg && !head_marker;
  wire head_ready = head_open && !head_empty
      && (head_exchange ? extract_room : head_vacated)
      && (!head_record_valid || trk_reserved_reg != trk_claimed_reg);
  wire head_fix = head_open && !take_retry && head_candidate && !head_exchangeable && !head_fixed;
  assign empty_take = head_open && !take_retry && head_empty;
  wire marker_take = head_valid && install_enable_reg && head_marker;

  // Window operation for the head slot
  wire head_place = head_reserved && !head_quarantined;
  wire [EOP_KIND_W-1:0] head_kind = head_exchange ? EOP_EXCHANGE
      : head_quarantine ? EOP_QUARANTINE
      : (head_line_valid && !head_place) ? EOP_EVICT : EOP_INSTALL;

  // Window operation for a retried slot, decided again as for the head
  wire retry_candidate = (local_reg && !retry_side && !empty_reg[0])
      || (split && retry_index[0] != split_parity);
  wire retry_exchange = retry_candidate && !retry_quarantine
      && (!retry_line_valid || retry_own_reserved || retry_own_present) && !retry_fixed;
  wire retry_place = retry_reserved && !retry_quarantined;
  wire [EOP_KIND_W-1:0] retry_window_kind = retry_exchange ? EOP_EXCHANGE
      : retry_quarantine ? EOP_QUARANTINE
      : (retry_line_valid && !retry_place) ? EOP_EVICT : EOP_INSTALL;

  // The second port takes the install at the head of the window, beside
  // whatever the first port issues, unless the first port reads the window
  // for a retry in the same cycle, since the window has one read port. It
  // loads only while the engine's second port is ready, so a second port
  // that is not ready leaves the install to the first port.
  wire port2_load_ok = eop2_ready && inflight_reg < INFLIGHT_MAX[INFLIGHT_W-1:0] - 1'b1;
  wire window_retry = eop_load_ok && retry_valid && retry_window;
  wire take_head2 = port2_load_ok && !window_retry && head_ready && !head_exchange
      && head_kind == EOP_INSTALL;
  wire take_head = eop_load_ok && !retry_valid && head_ready && !take_head2;
  wire seq_phase = phase_reg == PH_SCAN || phase_reg == PH_RESERVE
      || (phase_reg == PH_STREAM && install_enable_reg);
  // In a split stream half of each window is kept for the answers to the
  // receiver's own extractions, which need no credit. The other half takes
  // the extracted lines under credits, and each bank keeps at most half a
  // window of its extractions waiting for their answers.
  reg [CREDIT_W-1:0] own_out_reg;
  wire [CREDIT_W-1:0] credit_floor = split ? HALF_WINDOW : {CREDIT_W{1'b0}};
  wire extract_credit = credits_reg > credit_floor + {{(CREDIT_W - 1) {1'b0}}, seq_exchange}
      && (!split || own_out_reg != HALF_WINDOW);
  wire fix_op = phase_reg == PH_STREAM && install_enable_reg && fix_pending && extract_room;
  wire seq_ok = seq_phase && seq_running
      && (phase_reg != PH_STREAM || (extract_room && extract_credit));
  wire seq_op = !fix_op && seq_ok && seq_needed;
  wire seq_skip = !fix_op && seq_phase && seq_running && !seq_needed;
  wire take_fix = eop_load_ok && !retry_valid && !take_head && fix_op;
  wire take_seq = eop_load_ok && !retry_valid && !take_head && seq_op;
  wire trk_phase = (phase_reg == PH_STREAM && trk_issued_reg != records_seen_reg
                    && trk_issued_reg - trk_used_reg < TRK_AHEAD[TRK_COUNT_W-1:0])
      || (phase_reg == PH_RELEASE && trk_issued_reg != trk_left);
  wire take_trk = eop_load_ok && !retry_valid && !take_head && !fix_op && !seq_op && trk_phase;
  wire free_slot = eop_load_ok && !retry_valid && !take_head && !fix_op && !seq_op && !trk_phase;
  wire take_hand = free_slot && hand_out_valid;
  wire take_park = free_slot && !hand_out_valid && park_draining && park_out_valid
      && !park_to_partner;

  assign retry_pop = take_retry;
  assign head_take = take_head || take_head2 || marker_take || empty_take;
  assign hand_out_ready = take_hand;

  // Port 1 builds a window operation from the retried slot whenever a window
  // retry waits, because it then takes no head. Only the RAM address waits
  // for the engine's ready.
  wire window_rd1 = window_retry || take_head;
  assign win_rd_valid = window_rd1 || take_head2;
  assign window_slot  = window_retry ? retry_slot : head_slot;

  wire retry_pending = retry_valid && retry_window;
  wire [SWAP_SEQ_W-1:0] sel_slot = retry_pending ? retry_slot : head_slot;
  wire sel_side = retry_pending ? retry_side : head_side;
  wire [INDEX_W-1:0] sel_index = retry_pending ? retry_index : head_index;
  wire sel_exchange = retry_pending ? retry_exchange : head_exchange;
  wire [EOP_KIND_W-1:0] window_kind = retry_pending ? retry_window_kind : head_kind;
  wire [WAY_W-1:0] sel_way = retry_pending ? retry_way : head_way;
  wire sel_own_reserved = retry_pending ? retry_own_reserved : head_own_reserved;
  wire sel_line_valid = retry_pending ? retry_line_valid : head_line_valid;
  wire [LINE_ADDR_W-1:0] sel_addr = retry_pending ? retry_addr : head_addr;
  wire [NUM_CORES-1:0] sel_sharers = retry_pending ? retry_sharers : head_sharers;
  wire sel_owner = retry_pending ? retry_owner : head_owner;
  wire sel_dirty = retry_pending ? retry_dirty : head_dirty;
  wire sel_poison = retry_pending ? retry_poison : head_poison;
  wire sel_record_valid = retry_pending ? retry_record_valid : head_record_valid;
  wire [REQ_KIND_W-1:0] sel_record_kind = retry_pending ? retry_record_kind : head_record_kind;
  wire [CORE_W-1:0] sel_record_core = retry_pending ? retry_record_core : head_record_core;
  wire [TXN_W-1:0] sel_record_txn = retry_pending ? retry_record_txn : head_record_txn;

  // Item operation for an index of a side
  wire item_side = take_retry ? retry_id[INDEX_W] : (take_fix ? 1'b0 : seq_side);
  wire [INDEX_W-1:0] item_index = take_retry ? retry_id[INDEX_W-1:0]
      : (take_fix ? fix_index : seq_index);
  wire [EOP_KIND_W-1:0] seq_kind = phase_reg == PH_RESERVE ? EOP_RESERVE
      : (phase_reg == PH_STREAM ? EOP_EXTRACT : EOP_SCAN);

  wire loaded = take_retry || take_head || take_fix || take_seq || take_trk || take_hand
      || take_park;

  zl2_mig_xfer_eop #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_eop (
      .clk(clk),
      .rst_n(rst_n),
      .load(loaded),
      .window_op(window_rd1),
      .window_kind(window_kind),
      .item_op(take_retry || take_fix || take_seq),
      .item_kind(take_retry ? retry_kind : (take_fix ? EOP_EXTRACT : seq_kind)),
      .item_side(item_side),
      .item_index(item_index),
      .trk_op(take_trk),
      .stream(phase_reg == PH_STREAM),
      .hand_op(take_hand),
      .frames({frame_reg[1], frame_reg[0]}),
      .page_out(page_out_reg),
      .page_in(page_in_reg),
      .sel_slot(sel_slot),
      .sel_side(sel_side),
      .sel_index(sel_index),
      .sel_exchange(sel_exchange),
      .sel_way(sel_way),
      .sel_own_reserved(sel_own_reserved),
      .sel_addr(sel_addr),
      .sel_sharers(sel_sharers),
      .sel_owner(sel_owner),
      .sel_dirty(sel_dirty),
      .sel_poison(sel_poison),
      .sel_record_valid(sel_record_valid),
      .sel_record_kind(sel_record_kind),
      .sel_record_core(sel_record_core),
      .sel_record_txn(sel_record_txn),
      .sel_line_valid(sel_line_valid),
      .window_line(window_line),
      .hand_flit(hand_out_flit),
      .park_flit(park_moved_flit),
      .eop_valid(eop_valid),
      .eop_ready(eop_ready),
      .eop_kind(eop_kind),
      .eop_id(eop_id),
      .eop_set(eop_set),
      .eop_tag(eop_tag),
      .eop_way(eop_way),
      .eop_addr(eop_addr),
      .eop_install_addr(eop_install_addr),
      .eop_cpn(eop_cpn),
      .eop_sharers(eop_sharers),
      .eop_owner(eop_owner),
      .eop_dirty(eop_dirty),
      .eop_poison(eop_poison),
      .eop_record_valid(eop_record_valid),
      .eop_record_kind(eop_record_kind),
      .eop_record_core(eop_record_core),
      .eop_record_txn(eop_record_txn),
      .eop_line_valid(eop_line_valid),
      .eop_line(eop_line),
      .eop_flit(eop_flit)
  );

  // Second port register. An install needs no item, tracker or replay
  // fields, so those inputs are tied off.
  // verilator lint_off UNUSEDSIGNAL
  wire [EOP_KIND_W-1:0] eop2_kind_unused;
  wire [TAG_W-1:0] eop2_tag_unused;
  wire [LINE_ADDR_W-1:0] eop2_install_addr_unused;
  wire [CF_W-1:0] eop2_flit_unused;
  // verilator lint_on UNUSEDSIGNAL

  zl2_mig_xfer_eop #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_eop2 (
      .clk(clk),
      .rst_n(rst_n),
      .load(take_head2),
      .window_op(take_head2),
      .window_kind(EOP_INSTALL),
      .item_op(1'b0),
      .item_kind(EOP_SCAN),
      .item_side(1'b0),
      .item_index({INDEX_W{1'b0}}),
      .trk_op(1'b0),
      .stream(1'b0),
      .hand_op(1'b0),
      .frames({frame_reg[1], frame_reg[0]}),
      .page_out(page_out_reg),
      .page_in(page_in_reg),
      .sel_slot(head_slot),
      .sel_side(head_side),
      .sel_index(head_index),
      .sel_exchange(1'b0),
      .sel_way(head_way),
      .sel_own_reserved(head_own_reserved),
      .sel_addr(head_addr),
      .sel_sharers(head_sharers),
      .sel_owner(head_owner),
      .sel_dirty(head_dirty),
      .sel_poison(head_poison),
      .sel_record_valid(head_record_valid),
      .sel_record_kind(head_record_kind),
      .sel_record_core(head_record_core),
      .sel_record_txn(head_record_txn),
      .sel_line_valid(head_line_valid),
      .window_line(window_line),
      .hand_flit({CF_W{1'b0}}),
      .park_flit({CF_W{1'b0}}),
      .eop_valid(eop2_valid),
      .eop_ready(eop2_ready),
      .eop_kind(eop2_kind_unused),
      .eop_id(eop2_id),
      .eop_set(eop2_set),
      .eop_tag(eop2_tag_unused),
      .eop_way(eop2_way),
      .eop_addr(eop2_addr),
      .eop_install_addr(eop2_install_addr_unused),
      .eop_cpn(eop2_cpn),
      .eop_sharers(eop2_sharers),
      .eop_owner(eop2_owner),
      .eop_dirty(eop2_dirty),
      .eop_poison(eop2_poison),
      .eop_record_valid(eop2_record_valid),
      .eop_record_kind(eop2_record_kind),
      .eop_record_core(eop2_record_core),
      .eop_record_txn(eop2_record_txn),
      .eop_line_valid(eop2_line_valid),
      .eop_line(eop2_line),
      .eop_flit(eop2_flit_unused)
  );


  // Answers. The second channel answers installs only.
  wire rsp_final = eop_rsp_valid && !eop_rsp_retry;
  wire rsp_side = eop_rsp_id[INDEX_W];
  wire [INDEX_W-1:0] rsp_index = eop_rsp_id[INDEX_W-1:0];
  wire rsp_scan = rsp_final && eop_rsp_kind == EOP_SCAN;
  wire rsp_reserve = rsp_final && eop_rsp_kind == EOP_RESERVE;
  wire rsp_extract = rsp_final && eop_rsp_kind == EOP_EXTRACT;
  wire rsp_exchange = rsp_final && eop_rsp_kind == EOP_EXCHANGE;
  wire rsp_window = rsp_final && (eop_rsp_kind == EOP_INSTALL || eop_rsp_kind == EOP_EVICT
      || eop_rsp_kind == EOP_QUARANTINE || eop_rsp_kind == EOP_EXCHANGE);
  wire rsp_trk_reserve = rsp_final && eop_rsp_kind == EOP_TRK_RESERVE && eop_rsp_ok;
  // A record carried by an exchange takes the tracker entry of the record
  // that the exchange closes, when there is one, and leaves its reserved
  // entry for a later record
  wire record_swapped = rsp_exchange && done_record && eop_rsp_record_valid;

  // Lines taken out by an extraction or an exchange. An exchange is named
  // by its window slot, which gives the side and index of the own line.
  wire rsp_out = rsp_extract || rsp_exchange;
  wire out_side = rsp_exchange ? done_side : rsp_side;
  wire [INDEX_W-1:0] out_index = rsp_exchange ? done_index : rsp_index;
  wire extract_line = eop_rsp_present && !eop_rsp_quarantined;
  wire extract_way = eop_rsp_ok && !eop_rsp_quarantined;
  // A partner line of a one-bank swap goes round the window even when empty,
  // because its exchange is what takes out the own line. Every line of a
  // split stream goes to the partner even when empty, because the partner
  // counts on one for each index.
  wire exchange_next = local_reg && rsp_side && !empty_reg[0];
  wire extract_send = extract_line || eop_rsp_record_valid || eop_rsp_quarantined || split
      || (rsp_extract && exchange_next);
  wire loaded_extract = (take_seq && phase_reg == PH_STREAM) || take_fix
      || (take_head && head_exchange);

  assign win_done_valid = rsp_window;
  assign win_done_slot  = eop_rsp_id[SWAP_SEQ_W-1:0];

  // Outgoing lines and flits
  wire outq_push = rsp_out && extract_send;
  wire dirty_error = eop_rsp_uncorrectable && eop_rsp_dirty;
  wire outq_valid;
  wire marker_push;
  wire markers_done;
  wire credit_return_idle;
  wire tx_handoff_take;
  wire out_valid;
  wire end_sent;

  // The closing marker follows the last line, which an exchange may send
  // after the last extraction. Every own line has left by then.
  wire extracts_done = phase_reg == PH_STREAM && install_enable_reg && !seq_running
      && !fix_pending && extract_pending_reg == {OUTQ_COUNT_W{1'b0}} && !retry_valid
      && vacated_all[0] && (!local_reg || vacated_all[1]);

  zl2_mig_xfer_send #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_send (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .local_swap(local_reg),
      .swap_done(phase_reg == PH_DONE),
      .swap_end(swap_end),
      .frame(frame_reg[0]),
      .partner_frame(frame_reg[1]),
      .partner_ep(partner_ep_reg),
      .page_out(page_out_reg),
      .page_in(page_in_reg),
      .line_push(outq_push),
      .line_quarantine(eop_rsp_quarantined),
      .line_valid(extract_line),
      .line_record_valid(eop_rsp_record_valid),
      .line_record_kind(eop_rsp_record_kind),
      .line_record_core(eop_rsp_record_core),
      .line_record_txn(eop_rsp_record_txn),
      .line_sharers(eop_rsp_sharers),
      .line_owner(eop_rsp_owner),
      .line_dirty(eop_rsp_dirty),
      .line_poison(eop_rsp_poison || dirty_error),
      .line_side(out_side),
      .line_index(out_index),
      .line_data(eop_rsp_line),
      .outq_count(outq_count),
      .outq_valid(outq_valid),
      .extracts_done(extracts_done),
      .credit_available(credits_reg > credit_floor),
      .marker_push(marker_push),
      .markers_done(markers_done),
      .credit_freed(credit_freed),
      .credit_return_idle(credit_return_idle),
      .handoff_pass(park_to_partner),
      .handoff_flit(park_moved_flit),
      .handoff_take(tx_handoff_take),
      .draining(park_draining),
      .abort(abort_reg),
      .park_empty(park_empty),
      .out_valid(out_valid),
      .end_sent(end_sent),
      .m_mig_valid(m_mig_valid),
      .m_mig_ready(m_mig_ready),
      .m_mig_flit(m_mig_flit),
      .s_mig_valid(s_mig_valid),
      .s_mig_flit(s_mig_flit),
      .rx_valid(rx_valid),
      .rx_flit(rx_flit)
  );

  assign park_out_ready = take_park || tx_handoff_take;

  // Credits and counts
  wire [CREDIT_W-1:0] credit_in = win_credit_valid ? win_credit_count : {CREDIT_W{1'b0}};
  wire [1:0] freed_count = {1'b0, win_freed} + {1'b0, win_freed2};
  wire [1:0] credit_local = local_reg ? freed_count : 2'd0;
  assign freed_answer = split && win_freed && !win_freed_marker && win_freed_odd == split_parity;
  assign freed2_answer = split && win_freed2 && !win_freed2_marker
      && win_freed2_odd == split_parity;
  assign credit_freed = {1'b0, win_freed && !local_reg && !freed_answer}
      + {1'b0, win_freed2 && !local_reg && !freed2_answer};
  // Read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire credit_take = (take_seq && phase_reg == PH_STREAM) || marker_push;
  // verilator lint_on UNUSEDSIGNAL
  wire [1:0] credit_amount = {1'b0, marker_push}
      + (take_seq && phase_reg == PH_STREAM ? (seq_exchange ? 2'd2 : 2'd1) : 2'd0);
  wire credit_refund = rsp_out && !extract_send;

  // The sender numbers each swap's lines from 0, so the window starts over
  // at every swap end
  assign window_restart = swap_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      credits_reg <= SWAP_WINDOW[CREDIT_W-1:0];
      extract_pending_reg <= {OUTQ_COUNT_W{1'b0}};
      inflight_reg <= {INFLIGHT_W{1'b0}};
      rx_last_reg <= 2'd0;
      rx_end_reg <= 1'b0;
    end else begin
      credits_reg <= credits_reg + credit_in + {{(CREDIT_W - 2) {1'b0}}, credit_local}
          + {{(CREDIT_W - 1) {1'b0}}, credit_refund} - {{(CREDIT_W - 2) {1'b0}}, credit_amount};
      extract_pending_reg <= extract_pending_reg + {{(OUTQ_COUNT_W - 1) {1'b0}}, loaded_extract}
          - {{(OUTQ_COUNT_W - 1) {1'b0}}, rsp_out};
      inflight_reg <= inflight_reg + {{(INFLIGHT_W - 1) {1'b0}}, loaded && !take_retry}
          + {{(INFLIGHT_W - 1) {1'b0}}, take_head2}
          - {{(INFLIGHT_W - 1) {1'b0}}, rsp_final || replay_back}
          - {{(INFLIGHT_W - 1) {1'b0}}, rsp2_final};
      if (marker_take) begin
        rx_last_reg <= rx_last_reg + 2'd1;
      end
      if (win_end_valid) begin
        rx_end_reg <= 1'b1;
      end
      if (swap_end) begin
        rx_last_reg <= 2'd0;
        rx_end_reg  <= 1'b0;
      end
    end
  end

  // Line state of both sides
  zl2_mig_xfer_lines #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_lines (
      .clk(clk),
      .rst_n(rst_n),
      .scan_start(cmd_take && xf_cmd_op == XF_SCAN),
      .swap_end(swap_end),
      .rsp_side(rsp_side),
      .rsp_index(rsp_index),
      .rsp_present(rsp_scan && phase_reg == PH_SCAN && eop_rsp_present),
      .rsp_reserved((rsp_extract && extract_way) || (rsp_reserve && eop_rsp_ok)),
      .rsp_empty(rsp_reserve),
      .rsp_way(eop_rsp_way),
      .out_valid(rsp_out),
      .out_side(out_side),
      .out_index(out_index),
      .out_quarantine((rsp_scan || rsp_reserve || rsp_out) && eop_rsp_quarantined),
      .skip_valid((take_seq || seq_skip) && phase_reg == PH_STREAM),
      .skip_index(seq_index),
      .empty(empty_reg),
      .done_side(done_side),
      .done_index(done_index),
      .done_install(rsp_window && eop_rsp_kind == EOP_INSTALL && done_line),
      .done2_side(done2_side),
      .done2_index(done2_index),
      .done2_install(rsp2_final && done2_line),
      .done_exchange(rsp_exchange),
      .done_quarantine(rsp_window && eop_rsp_kind == EOP_QUARANTINE),
      .fix_set(head_fix),
      .fix_clear(take_fix),
      .head_side(head_side),
      .head_index(head_index),
      .head_vacated(head_vacated),
      .head_reserved(head_reserved),
      .head_quarantined(head_quarantined),
      .head_way(head_way),
      .head_own_reserved(head_own_reserved),
      .head_own_present(head_own_present),
      .head_fixed(head_fixed),
      .retry_side(retry_side),
      .retry_index(retry_index),
      .retry_reserved(retry_reserved),
      .retry_quarantined(retry_quarantined),
      .retry_way(retry_way),
      .retry_own_reserved(retry_own_reserved),
      .retry_own_present(retry_own_present),
      .retry_fixed(retry_fixed),
      .present(present),
      .vacated_all(vacated_all),
      .fix_pending(fix_pending),
      .fix_index(fix_index),
      .frames({frame_reg[1], frame_reg[0]}),
      .rsv_set(rsv_set),
      .rsv_ways(rsv_ways),
      .probe_set(probe_set),
      .probe_way(probe_way),
      .probe_reserved(probe_reserved)
  );

  // Phases
  wire ops_idle = inflight_reg == {INFLIGHT_W{1'b0}} && !retry_valid && !eop_valid && !eop2_valid;
  wire stream_done = extracts_done && markers_done && !outq_valid
      && !out_valid && credits_reg == SWAP_WINDOW[CREDIT_W-1:0]
      && rx_last_reg == markers_needed && win_empty && ops_idle
      && credit_return_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      lock_busy_reg <= 2'b00;
      settled_reg <= 1'b0;
      drained_reg <= 1'b0;
      phase_reg <= PH_IDLE;
      op_reg <= XF_SCAN;
      lock_reg <= 2'b00;
      local_reg <= 1'b0;
      abort_reg <= 1'b0;
      install_enable_reg <= 1'b0;
      fail_reg <= 1'b0;
      record_count_reg <= 5'd0;
      seq_reg <= {(SEQ_W + 1) {1'b0}};
      settle_reg <= 4'd0;
      trk_issued_reg <= {TRK_COUNT_W{1'b0}};
      trk_reserved_reg <= {TRK_COUNT_W{1'b0}};
      trk_used_reg <= {TRK_COUNT_W{1'b0}};
      trk_claimed_reg <= {TRK_COUNT_W{1'b0}};
      records_seen_reg <= {TRK_COUNT_W{1'b0}};
      own_out_reg <= {CREDIT_W{1'b0}};
      empty_reg <= 2'b00;
    end else begin
      running_reg   <= 1'b1;
      lock_busy_reg <= lock_busy & lock_reg;
      if (settled_reg && lock_busy_reg == 2'b00 && (lock_busy & lock_reg) == 2'b00) begin
        drained_reg <= 1'b1;
      end
      if (take_seq || seq_skip) begin
        seq_reg <= seq_reg + 1'b1;
      end
      if (take_trk) begin
        trk_issued_reg <= trk_issued_reg + 1'b1;
      end
      if (swap_end) begin
        trk_reserved_reg <= {TRK_COUNT_W{1'b0}};
        trk_used_reg <= {TRK_COUNT_W{1'b0}};
        trk_claimed_reg <= {TRK_COUNT_W{1'b0}};
        records_seen_reg <= {TRK_COUNT_W{1'b0}};
        own_out_reg <= {CREDIT_W{1'b0}};
      end else begin
        own_out_reg <= own_out_reg
            + {{(CREDIT_W - 1) {1'b0}}, split && take_seq && phase_reg == PH_STREAM}
            - {{(CREDIT_W - 1) {1'b0}}, freed_answer} - {{(CREDIT_W - 1) {1'b0}}, freed2_answer};
        if (rsp_trk_reserve) begin
          trk_reserved_reg <= trk_reserved_reg + 1'b1;
        end
        trk_used_reg <= trk_used_reg
            + {{(TRK_COUNT_W - 1) {1'b0}}, rsp_window && done_record && eop_rsp_ok && !record_swapped}
            + {{(TRK_COUNT_W - 1) {1'b0}}, rsp2_final && done2_record && eop2_rsp_ok};
        trk_claimed_reg <= trk_claimed_reg
            + {{(TRK_COUNT_W - 1) {1'b0}}, (take_head || take_head2) && head_record_valid}
            - {{(TRK_COUNT_W - 1) {1'b0}}, record_swapped};
        if (win_record) begin
          records_seen_reg <= records_seen_reg + 1'b1;
        end
      end
      if ((rsp_scan && phase_reg == PH_SCAN && eop_rsp_quarantined)
          || (rsp_reserve && !eop_rsp_ok)) begin
        fail_reg <= 1'b1;
      end

      case (phase_reg)
        PH_IDLE: begin
          if (cmd_take) begin
            op_reg <= xf_cmd_op;
            local_reg <= xf_cmd_partner_ep == own_ep;
            fail_reg <= 1'b0;
            seq_reg <= {(SEQ_W + 1) {1'b0}};
            abort_reg <= xf_cmd_op == XF_ABORT;
            case (xf_cmd_op)
              XF_SCAN: phase_reg <= PH_SCAN;
              XF_RESERVE: phase_reg <= PH_RESERVE;
              XF_LOCK: begin
                if (store_empty) begin
                  lock_reg   <= {xf_cmd_partner_ep == own_ep, 1'b1};
                  settle_reg <= LOCK_SETTLE_CYCLES[3:0];
                  phase_reg  <= PH_LOCK_SETTLE;
                end else begin
                  phase_reg <= PH_LOCK_WAIT;
                end
              end
              XF_STREAM: begin
                empty_reg <= xf_cmd_empty;
                trk_issued_reg <= {TRK_COUNT_W{1'b0}};
                install_enable_reg <= 1'b1;
                phase_reg <= PH_STREAM;
              end
              XF_UNLOCK, XF_ABORT: begin
                lock_reg <= 2'b00;
                settled_reg <= 1'b0;
                drained_reg <= 1'b0;
                trk_issued_reg <= {TRK_COUNT_W{1'b0}};
                phase_reg <= PH_RELEASE;
              end
              default: phase_reg <= PH_DONE;
            endcase
          end
        end
        PH_SCAN: begin
          if (!seq_running && ops_idle) begin
            phase_reg <= PH_DONE;
          end
        end
        // The reservations end only with an empty record store. Both banks
        // reserve before the initiator locks, and nothing fills a store
        // between its swap's reservations and its stream, so the partner
        // never waits for its store under the initiator's lock.
        PH_RESERVE: begin
          if (!seq_running && ops_idle && store_empty) begin
            phase_reg <= PH_DONE;
          end
        end
        // XF_RESERVE has already waited for the store, so this wait is only
        // a guard for a lock without reservations
        PH_LOCK_WAIT: begin
          if (store_empty) begin
            lock_reg   <= {local_reg, 1'b1};
            settle_reg <= LOCK_SETTLE_CYCLES[3:0];
            phase_reg  <= PH_LOCK_SETTLE;
          end
        end
        // XF_LOCK ends after the settle, not at the drain. No record opens
        // or closes on a locked frame after the settle, so the count holds.
        PH_LOCK_SETTLE: begin
          if (settle_reg != 4'd0) begin
            settle_reg <= settle_reg - 4'd1;
          end else begin
            record_count_reg <= lock_records[0+:LOCK_RECORDS_W]
                + (lock_reg[1] ? lock_records[LOCK_RECORDS_W+:LOCK_RECORDS_W] : 5'd0);
            settled_reg <= 1'b1;
            phase_reg <= PH_DONE;
          end
        end
        PH_STREAM: begin
          if (stream_done) begin
            install_enable_reg <= 1'b0;
            phase_reg <= PH_DONE;
          end
        end
        PH_RELEASE: begin
          if (trk_issued_reg == trk_left && ops_idle) begin
            phase_reg <= PH_DRAIN;
          end
        end
        PH_DRAIN: begin
          if (park_empty && ops_idle && !out_valid
              && (abort_reg || local_reg || (end_sent && rx_end_reg))) begin
            phase_reg <= PH_DONE;
          end
        end
        default: phase_reg <= PH_IDLE;
      endcase
    end

    if (cmd_take) begin
      frame_reg[0] <= xf_cmd_frame;
      frame_reg[1] <= xf_cmd_partner_frame;
      partner_ep_reg <= xf_cmd_partner_ep;
      page_out_reg <= xf_cmd_page_out;
      page_in_reg <= xf_cmd_page_in;
      if (xf_cmd_op == XF_RESERVE) begin
        partner_vector_reg <= xf_cmd_vector;
      end
    end
  end

  assign xf_done_valid = phase_reg == PH_DONE;
  assign xf_done_ok = !fail_reg;
  assign xf_done_vector = present[0+:LPP];
  assign xf_done_count = record_count_reg;
  assign xf_drained = drained_reg;

  // Demand side
  assign lock_valid = lock_reg;
  assign lock_frame = {frame_reg[1], frame_reg[0]};

endmodule
