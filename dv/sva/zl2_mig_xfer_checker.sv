// Assertions for zl2_mig_xfer
module zl2_mig_xfer_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic xf_cmd_valid,
    input logic xf_cmd_ready,
    input logic xf_done_valid,
    input logic xf_drained,
    input logic [1:0] lock_busy,
    input logic m_mig_valid,
    input logic m_mig_ready,
    input logic [DF_W-1:0] m_mig_flit,
    input logic eop_valid,
    input logic eop_ready,
    input logic [EOP_KIND_W-1:0] eop_kind,
    input logic [EOP_ID_W-1:0] eop_id,
    input logic [SET_W-1:0] eop_set,
    input logic [WAY_W-1:0] eop_way,
    input logic eop_line_valid,
    input logic [CF_W-1:0] eop_flit,
    input logic eop2_valid,
    input logic eop2_ready,
    input logic [EOP_ID_W-1:0] eop2_id,
    input logic [SET_W-1:0] eop2_set,
    input logic [WAY_W-1:0] eop2_way,
    input logic eop2_line_valid,
    input logic [1:0] retry_pushes,
    input logic [4:0] retry_count,
    input logic [4:0] retry2_count,
    input logic [1:0] lock_valid,
    input logic [2*CPN_W-1:0] lock_frame,
    input logic park_valid,
    input logic park_ready,
    input logic [1:0] s_mig_valid,
    input logic local_reg,
    input logic [SWAP_SEQ_W:0] credits_reg,
    input logic credit_take,
    input logic [4:0] inflight_reg,
    input logic [3:0] extract_pending_reg,
    input logic [3:0] outq_count,
    input logic split,
    input logic [SWAP_SEQ_W:0] own_out_reg,
    input logic [SWAP_SEQ_W-1:0] win_issue_ptr,
    input logic [SWAP_SEQ_W-1:0] win_free_ptr,
    input logic [SWAP_SEQ_W:0] win_pending,
    input logic [SWAP_WINDOW-1:0] win_full,
    input logic [SWAP_WINDOW-1:0] win_done,
    input logic window_read,
    input logic window_load,
    input logic [SWAP_SEQ_W-1:0] sel_slot,
    input logic [SWAP_SEQ_W-1:0] window_slot,
    input logic window_read2,
    input logic [LINES_PER_PAGE-1:0] fix,
    input logic [LINES_PER_PAGE-1:0] fixed,
    input logic stream_phase,
    input logic done_phase,
    input logic stream_finished,
    input logic install_enable,
    input logic [SWAP_SEQ_W-1:0] tx_seq,
    input logic [1:0] markers_sent,
    input logic [1:0] rx_last,
    input logic [1:0] markers_needed
);

  `include "zl2_defs.vh"

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Handshakes hold until taken
  a_eop_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      eop_valid && !eop_ready |=> $stable(eop_kind) && $stable(eop_id) && $stable(eop_set)
      && $stable(eop_way) && $stable(eop_flit));

  a_eop2_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      eop2_valid && !eop2_ready |=> eop2_valid && $stable(eop2_id) && $stable(eop2_set)
      && $stable(eop2_way) && $stable(eop2_line_valid));

  c_two_retries :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) retry_pushes == 2'b11);

  a_mig_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      m_mig_valid && !m_mig_ready |=> m_mig_valid && $stable(m_mig_flit));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      xf_done_valid |=> !xf_done_valid);

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      xf_done_valid |-> !xf_cmd_ready);

  // Window credits never go below zero or above the window
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) credits_reg <= SWAP_WINDOW);

  a_credit_available :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      credit_take |-> credits_reg != 0);

  // A split stream keeps half of each window for the answers to its own
  // extractions
  a_split_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      split |-> credits_reg >= SWAP_WINDOW / 2);

  a_split_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) own_out_reg <= SWAP_WINDOW / 2);

  // Exchanges only run on a locked frame
  a_exchange_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      eop_valid && eop_kind == EOP_EXCHANGE |-> lock_valid[0]);

  // Outstanding engine operations and outgoing lines stay within their room
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) inflight_reg <= 16);

  // The retry queues hold every outstanding operation, two retries a cycle
  a_retry_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      32'(retry_count) + 32'(retry2_count) <= 32'(inflight_reg));

  a_outq_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      outq_count + extract_pending_reg <= 8);

  // Requests park only on a lock, and the second lock only in a one-bank swap
  a_park_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      park_ready |-> lock_valid != 2'b00);

  a_second_lock_local :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      lock_valid[1] |-> local_reg);

  // A parked request replays only after its frame has unlocked
  a_replay_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      eop_valid && eop_kind == EOP_REPLAY && !eop_id[0] |-> lock_valid == 2'b00);

  // The drain is reported only for a locked frame whose report was clear
  a_drained_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      xf_drained |-> lock_valid != 2'b00);

  a_drained_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      $rose(xf_drained) |-> $past((lock_busy & lock_valid) == 2'b00));

  // Receive window: slots are issued and freed in order, an issued slot is
  // full, and the full slots run on from the oldest one
  logic [SWAP_SEQ_W:0] win_occupied;

  always_comb begin
    win_occupied = '0;
    for (int k = 0; k < SWAP_WINDOW; k++) win_occupied += win_full[k];
  end

  a_window_pointers :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      win_issue_ptr == win_free_ptr + win_pending[SWAP_SEQ_W-1:0] && win_pending <= SWAP_WINDOW);

  for (genvar k = 0; k < SWAP_WINDOW; k++) begin : g_slot
    wire [SWAP_SEQ_W-1:0] offset = SWAP_SEQ_W'(k) - win_free_ptr;

    a_window_issued_full :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        {1'b0, offset} < win_pending |-> win_full[k]);

    a_window_done_issued :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        win_done[k] |-> {1'b0, offset} < win_pending);

    a_window_in_order :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        win_full[k] == ({1'b0, offset} < win_occupied));
  end

  // The held line data belongs to a window operation
  a_window_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      window_read |-> eop_valid && (eop_kind == EOP_INSTALL || eop_kind == EOP_EVICT
          || eop_kind == EOP_EXCHANGE || eop_kind == EOP_QUARANTINE));

  // The first port builds a window operation from the slot that the RAM reads
  a_window_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      window_load |-> sel_slot == window_slot);

  // The window has one read port, so only one of the two registers takes
  // its read data in a cycle
  a_window_read2 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      window_read2 |-> eop2_valid && !window_read);

  // An item operation names the set of its own index
  a_item_set :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      eop_valid && (eop_kind == EOP_SCAN || eop_kind == EOP_RESERVE || eop_kind == EOP_EXTRACT)
      |-> eop_set[LINE_IN_PAGE_W-1:0] == eop_id[LINE_IN_PAGE_W-1:0]);

  // A pending fix belongs to a slot marked fixed
  a_fix_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (fix & ~fixed) == '0);

  // Lines are numbered only in the stream (the count clears in the cycle
  // after its done), and each side sends and takes its closing markers once
  a_seq_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      tx_seq != '0 |-> stream_phase || done_phase);

  // A finished stream has sent and taken its markers, has every credit
  // back and nothing outstanding
  a_stream_finished :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      stream_finished |-> markers_sent == markers_needed && rx_last == markers_needed
      && credits_reg == SWAP_WINDOW && inflight_reg == 0 && !eop_valid && !eop2_valid
      && retry_count == 0 && retry2_count == 0 && outq_count == 0 && win_full == '0
      && win_pending == 0);

  // Window slots are issued and answered only while installs are on
  a_window_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !install_enable |-> win_pending == 0 && win_done == '0);

  a_markers_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      markers_sent <= markers_needed && rx_last <= markers_needed);

  // Line mover traffic comes from one partner, one flit per cycle
  a_one_flit :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s_mig_valid != 2'b11);

endmodule

bind zl2_mig_xfer zl2_mig_xfer_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_mig_xfer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .xf_cmd_valid(xf_cmd_valid),
    .xf_cmd_ready(xf_cmd_ready),
    .xf_done_valid(xf_done_valid),
    .xf_drained(xf_drained),
    .lock_busy(lock_busy),
    .m_mig_valid(m_mig_valid),
    .m_mig_ready(m_mig_ready),
    .m_mig_flit(m_mig_flit),
    .eop_valid(eop_valid),
    .eop_ready(eop_ready),
    .eop_kind(eop_kind),
    .eop_id(eop_id),
    .eop_set(eop_set),
    .eop_way(eop_way),
    .eop_line_valid(eop_line_valid),
    .eop_flit(eop_flit),
    .eop2_valid(eop2_valid),
    .eop2_ready(eop2_ready),
    .eop2_id(eop2_id),
    .eop2_set(eop2_set),
    .eop2_way(eop2_way),
    .eop2_line_valid(eop2_line_valid),
    .retry_pushes({retry2_push, retry_push}),
    .retry_count(retry_count),
    .retry2_count(retry2_count),
    .lock_valid(lock_valid),
    .lock_frame(lock_frame),
    .park_valid(park_valid),
    .park_ready(park_ready),
    .s_mig_valid(s_mig_valid),
    .local_reg(local_reg),
    .credits_reg(credits_reg),
    .credit_take(credit_take),
    .inflight_reg(inflight_reg),
    .extract_pending_reg(extract_pending_reg),
    .outq_count(outq_count),
    .split(split),
    .own_out_reg(own_out_reg),
    .win_issue_ptr(u_window.issue_ptr_reg),
    .win_free_ptr(u_window.free_ptr_reg),
    .win_pending(u_window.pending_reg),
    .win_full(u_window.full_reg),
    .win_done(u_window.done_reg),
    .window_read(u_eop.window_read_reg),
    .window_load(window_rd1),
    .sel_slot(sel_slot),
    .window_slot(window_slot),
    .window_read2(u_eop2.window_read_reg),
    .fix(u_lines.fix_reg),
    .fixed(u_lines.fixed_reg),
    .stream_phase(phase_reg == PH_STREAM),
    .done_phase(phase_reg == PH_DONE),
    .stream_finished(phase_reg == PH_DONE && op_reg == XF_STREAM),
    .install_enable(install_enable_reg),
    .tx_seq(u_send.tx_seq_reg),
    .markers_sent(u_send.markers_sent_reg),
    .rx_last(rx_last_reg),
    .markers_needed(markers_needed)
);
