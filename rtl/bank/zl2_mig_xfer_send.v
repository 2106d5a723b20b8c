// Outgoing side of the line mover. Extracted lines wait in a small queue and
// leave as MIG_LINE flits, two beats each at a 256-bit ring, numbered from 0
// in every swap. The same flit register sends the window credits owed to the
// partner, the handed-over requests and MIG_XFER_END. A flit addressed to
// this bank (a one-bank swap) loops back into the receive register instead
// of the ring.
module zl2_mig_xfer_send #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    local_swap,
    swap_done,
    swap_end,
    frame,
    partner_frame,
    partner_ep,
    page_out,
    page_in,
    line_push,
    line_quarantine,
    line_valid,
    line_record_valid,
    line_record_kind,
    line_record_core,
    line_record_txn,
    line_sharers,
    line_owner,
    line_dirty,
    line_poison,
    line_side,
    line_index,
    line_data,
    outq_count,
    outq_valid,
    extracts_done,
    credit_available,
    marker_push,
    markers_done,
    credit_freed,
    credit_return_idle,
    handoff_pass,
    handoff_flit,
    handoff_take,
    draining,
    abort,
    park_empty,
    out_valid,
    end_sent,
    m_mig_valid,
    m_mig_ready,
    m_mig_flit,
    s_mig_valid,
    s_mig_flit,
    rx_valid,
    rx_flit
);

  `include "zl2_defs.vh"

  localparam INDEX_W = LINE_IN_PAGE_W;
  localparam CREDIT_W = SWAP_SEQ_W + 1;
  localparam OUTQ_DEPTH = 8;
  localparam OUTQ_COUNT_W = 4;
  localparam OUTQ_W = 1 + 1 + 1 + 1 + REQ_KIND_W + CORE_W + TXN_W + NUM_CORES + 1 + 1 + 1 + 1
      + INDEX_W + LINE_BITS;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  input local_swap;
  input swap_done;
  input swap_end;
  input [CPN_W-1:0] frame;
  input [CPN_W-1:0] partner_frame;
  input [EP_W-1:0] partner_ep;
  input [PAGE_W-1:0] page_out;
  input [PAGE_W-1:0] page_in;
  // Extracted line
  input line_push;
  input line_quarantine;
  input line_valid;
  input line_record_valid;
  input [REQ_KIND_W-1:0] line_record_kind;
  input [CORE_W-1:0] line_record_core;
  input [TXN_W-1:0] line_record_txn;
  input [NUM_CORES-1:0] line_sharers;
  input line_owner;
  input line_dirty;
  input line_poison;
  input line_side;
  input [LINE_IN_PAGE_W-1:0] line_index;
  input [LINE_BITS-1:0] line_data;
  output [OUTQ_COUNT_W-1:0] outq_count;
  output outq_valid;
  // Closing markers
  input extracts_done;
  input credit_available;
  output marker_push;
  output markers_done;
  // Window credits owed to the partner
  input [1:0] credit_freed;
  output credit_return_idle;
  // Handoffs and the end of the handoffs
  input handoff_pass;
  input [CF_W-1:0] handoff_flit;
  output handoff_take;
  input draining;
  input abort;
  input park_empty;
  output out_valid;
  output end_sent;
  // Migration lane
  output m_mig_valid;
  input m_mig_ready;
  output [DF_W-1:0] m_mig_flit;
  input [1:0] s_mig_valid;
  input [2*DF_W-1:0] s_mig_flit;
  output rx_valid;
  output [DF_W-1:0] rx_flit;

  wire [STOP_W-1:0] own_bank_wide = widen_bank(bank_id);
  wire [EP_W-1:0] own_ep = bank_ep(own_bank_wide);

  reg [1:0] markers_sent_reg;
  reg [CREDIT_W-1:0] credit_return_reg;
  wire [1:0] markers_needed = local_swap ? 2'd2 : 2'd1;

  // Outgoing line queue
  wire outq_ready;
  wire [OUTQ_W-1:0] outq_data;
  // verilator lint_off UNUSEDSIGNAL
  wire outq_room;
  // verilator lint_on UNUSEDSIGNAL

  zl2_fifo #(
      .WIDTH(OUTQ_W),
      .DEPTH(OUTQ_DEPTH)
  ) u_outq (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(line_push || marker_push),
      .s_ready(outq_room),
      .s_data(marker_push ? {1'b1, 3'b000, {(OUTQ_W - 5 - INDEX_W - LINE_BITS) {1'b0}},
                             markers_sent_reg[0], {INDEX_W{1'b0}}, {LINE_BITS{1'b0}}}
          : {1'b0, line_quarantine, line_valid, line_record_valid, line_record_kind,
             line_record_core, line_record_txn, line_sharers, line_owner, line_dirty, line_poison,
             line_side, line_index, line_data}),
      .m_valid(outq_valid),
      .m_ready(outq_ready),
      .m_data(outq_data),
      .count(outq_count)
  );

  assign marker_push = extracts_done && markers_sent_reg != markers_needed && !line_push
      && credit_available && outq_count != OUTQ_DEPTH[OUTQ_COUNT_W-1:0];
  assign markers_done = markers_sent_reg == markers_needed;

  // Sender
  wire q_marker;
  wire q_quarantine;
  wire q_line;
  wire q_record;
  wire [REQ_KIND_W-1:0] q_record_kind;
  wire [CORE_W-1:0] q_record_core;
  wire [TXN_W-1:0] q_record_txn;
  wire [NUM_CORES-1:0] q_sharers;
  wire q_owner;
  wire q_dirty;
  wire q_poison;
  wire q_side;
  wire [INDEX_W-1:0] q_index;
  wire [LINE_BITS-1:0] q_data;

  assign {q_marker, q_quarantine, q_line, q_record, q_record_kind, q_record_core, q_record_txn,
          q_sharers, q_owner, q_dirty, q_poison, q_side, q_index, q_data} = outq_data;

  reg tx_beat_reg;
  reg [SWAP_SEQ_W-1:0] tx_seq_reg;
  reg out_valid_reg;
  reg [DF_W-1:0] out_flit_reg;
  reg end_sent_reg;

  wire out_to_loop = out_valid_reg && out_flit_reg[RING_DATA_W+DH_DST_LSB+:EP_W] == own_ep;
  wire out_load = !out_valid_reg || out_to_loop || m_mig_ready;
  wire [EP_W-1:0] dst_ep = local_swap ? own_ep : partner_ep;
  wire [DATA_AUX_W-1:0] line_aux;
  wire [PAGE_W-1:0] q_page = q_side ? page_in : page_out;
  wire last_beat = !q_line || BEATS_PER_LINE == 1 || tx_beat_reg;

  assign line_aux = {
    {(DATA_AUX_W - ML_SHARERS_LSB - NUM_CORES) {1'b0}},
    q_sharers,
    q_record_txn,
    q_record_core,
    q_record_kind,
    q_record,
    q_owner,
    q_poison,
    q_dirty,
    tx_seq_reg,
    q_index,
    q_quarantine,
    q_marker,
    q_line,
    MIG_LINE
  };

  wire send_credit = credit_return_reg != {CREDIT_W{1'b0}};
  wire send_handoff = !send_credit && handoff_pass;
  wire send_end = !send_credit && draining && !local_swap && !abort && park_empty && !end_sent_reg;
  wire send_line = !send_credit && !send_handoff && !send_end && outq_valid;
  wire tx_line_take = out_load && send_line;

  assign handoff_take = out_load && send_handoff;
  assign outq_ready   = tx_line_take && last_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      tx_beat_reg <= 1'b0;
      tx_seq_reg <= {SWAP_SEQ_W{1'b0}};
      end_sent_reg <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_reg <= send_credit || send_handoff || send_end || send_line;
      end
      if (tx_line_take) begin
        tx_beat_reg <= !last_beat;
        if (last_beat) begin
          tx_seq_reg <= tx_seq_reg + 1'b1;
        end
      end
      if (out_load && send_end) begin
        end_sent_reg <= 1'b1;
      end
      if (swap_done) begin
        end_sent_reg <= 1'b0;
        tx_seq_reg   <= {SWAP_SEQ_W{1'b0}};
      end
    end

    if (out_load) begin
      if (send_credit) begin
        out_flit_reg <= {
          LANE_MIG,
          partner_ep,
          own_ep,
          OP_MIG,
          {CORE_W{1'b0}},
          {{(TXN_W - STOP_W) {1'b0}}, own_bank_wide},
          {LINE_ADDR_W{1'b0}},
          {CPN_W{1'b0}},
          1'b0,
          {
            {(DATA_AUX_W - MIG_CREDIT_LSB - MIG_CREDIT_W) {1'b0}},
            credit_return_reg,
            {(MIG_CREDIT_LSB - MIG_SUB_W) {1'b0}},
            MIG_LINE_CREDIT
          },
          {RING_DATA_W{1'b0}}
        };
      end else if (send_handoff || send_end) begin
        out_flit_reg <= {
          LANE_MIG,
          partner_ep,
          own_ep,
          OP_MIG,
          {CORE_W{1'b0}},
          {{(TXN_W - STOP_W) {1'b0}}, own_bank_wide},
          {LINE_ADDR_W{1'b0}},
          partner_frame,
          1'b0,
          {{(DATA_AUX_W - MIG_SUB_W) {1'b0}}, send_handoff ? MIG_HANDOFF : MIG_XFER_END},
          {(RING_DATA_W - CF_W) {1'b0}},
          handoff_flit
        };
      end else begin
        out_flit_reg <= {
          LANE_MIG,
          dst_ep,
          own_ep,
          OP_MIG,
          {CORE_W{1'b0}},
          {{(TXN_W - STOP_W) {1'b0}}, own_bank_wide},
          {q_page, q_index},
          q_side ? frame : partner_frame,
          tx_beat_reg,
          line_aux,
          q_data[tx_beat_reg*RING_DATA_W+:RING_DATA_W]
        };
      end
    end
  end

  assign m_mig_valid = out_valid_reg && !out_to_loop;
  assign m_mig_flit = out_flit_reg;
  assign out_valid = out_valid_reg;
  assign end_sent = end_sent_reg;

  // Receiver input, from the ring or looped back in a one-bank swap
  reg rx_valid_reg;
  reg [DF_W-1:0] rx_flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_valid_reg <= 1'b0;
    end else begin
      rx_valid_reg <= (|s_mig_valid) || out_to_loop;
    end
    if (s_mig_valid[0]) begin
      rx_flit_reg <= s_mig_flit[0+:DF_W];
    end else if (s_mig_valid[1]) begin
      rx_flit_reg <= s_mig_flit[DF_W+:DF_W];
    end else begin
      rx_flit_reg <= out_flit_reg;
    end
  end

  assign rx_valid = rx_valid_reg;
  assign rx_flit  = rx_flit_reg;

  // Markers and credits owed
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_return_reg <= {CREDIT_W{1'b0}};
      markers_sent_reg  <= 2'd0;
    end else begin
      credit_return_reg <= (out_load && send_credit ? {CREDIT_W{1'b0}} : credit_return_reg)
          + {{(CREDIT_W - 2) {1'b0}}, credit_freed};
      if (marker_push) begin
        markers_sent_reg <= markers_sent_reg + 2'd1;
      end
      if (swap_end) begin
        markers_sent_reg <= 2'd0;
      end
    end
  end

  assign credit_return_idle = credit_return_reg == {CREDIT_W{1'b0}};

endmodule
