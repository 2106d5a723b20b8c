// Park and handoff side of the line mover. Requests that meet a locked frame
// wait in the park buffer, and requests handed over by the partner wait in
// the handoff buffer. After the unlock a parked request for the page that
// left goes to the partner (or to the other frame of a one-bank swap) with
// its new frame, and everything else replays here.
module zl2_mig_xfer_park #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    locked,
    draining,
    local_swap,
    abort,
    frame,
    partner_frame,
    page_out,
    page_in,
    park_valid,
    park_ready,
    park_flit,
    handoff_valid,
    handoff_flit,
    replay_valid,
    replay_retry,
    replay_handoff,
    replay_flit,
    park_out_valid,
    park_out_ready,
    park_out_flit,
    park_pass,
    park_empty,
    hand_out_valid,
    hand_out_ready,
    hand_out_flit
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input locked;
  input draining;
  input local_swap;
  input abort;
  input [CPN_W-1:0] frame;
  input [CPN_W-1:0] partner_frame;
  input [PAGE_W-1:0] page_out;
  input [PAGE_W-1:0] page_in;
  input park_valid;
  output park_ready;
  input [CF_W-1:0] park_flit;
  input handoff_valid;
  input [CF_W-1:0] handoff_flit;
  input replay_valid;
  input replay_retry;
  input replay_handoff;
  input [CF_W-1:0] replay_flit;
  output park_out_valid;
  input park_out_ready;
  output [CF_W-1:0] park_out_flit;
  output park_pass;
  output park_empty;
  output hand_out_valid;
  input hand_out_ready;
  output [CF_W-1:0] hand_out_flit;

  localparam INDEX_W = LINE_IN_PAGE_W;

  wire park_room;
  wire [CF_W-1:0] park_head_flit;
  // Handoffs are bounded by the partner's park buffer
  // verilator lint_off UNUSEDSIGNAL
  wire hand_empty;
  wire hand_room;
  // verilator lint_on UNUSEDSIGNAL
  wire replay_back = replay_valid && replay_retry;
  wire replay_done = replay_valid && !replay_retry;

  assign park_ready = park_room && locked;

  zl2_park #(
      .WIDTH(CF_W),
      .DEPTH(PARK_ENTRIES)
  ) u_park (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(park_valid && locked),
      .s_ready(park_room),
      .s_data(park_flit),
      .back_valid(replay_back && !replay_handoff),
      .back_data(replay_flit),
      .done(replay_done && !replay_handoff),
      .pass(park_pass),
      .m_valid(park_out_valid),
      .m_ready(park_out_ready),
      .m_data(park_head_flit),
      .empty(park_empty)
  );

  zl2_park #(
      .WIDTH(CF_W),
      .DEPTH(HANDOFF_ENTRIES)
  ) u_handoff (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(handoff_valid),
      .s_ready(hand_room),
      .s_data(handoff_flit),
      .back_valid(replay_back && replay_handoff),
      .back_data(replay_flit),
      .done(replay_done && replay_handoff),
      .pass(1'b0),
      .m_valid(hand_out_valid),
      .m_ready(hand_out_ready),
      .m_data(hand_out_flit),
      .empty(hand_empty)
  );

  // Sort by page
  wire [PAGE_W-1:0] park_page = park_head_flit[CF_ADDR_LSB+INDEX_W+:PAGE_W];
  wire park_leaving = park_page == page_out;
  wire park_arriving = park_page == page_in;
  wire [CPN_W-1:0] park_new_frame = park_leaving ? partner_frame : frame;

  assign park_pass = draining && park_out_valid && park_leaving && !local_swap && !abort;
  assign park_out_flit = (abort || !(park_leaving || park_arriving))
      ? park_head_flit
      : {park_head_flit[CF_W-1:CF_CPN_LSB+CPN_W], park_new_frame, park_head_flit[CF_CPN_LSB-1:0]};

endmodule
