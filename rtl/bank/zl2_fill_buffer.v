// Fill buffer headers, one entry per OS home bank. A landed fill asks the
// pipeline to install it. The requests merged into it then go through the
// pipeline one at a time, each taking over the line's tracker entry when the
// previous requester has acked, and the entry answers FILL_ACK once the
// last of them has passed, which also returns the home's fill credit.
module zl2_fill_buffer #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    hdr_valid,
    hdr_index,
    hdr_addr,
    hdr_cpn,
    hdr_core,
    hdr_txn,
    hdr_aux,
    land_valid,
    land_index,
    op_valid,
    op_index,
    op_merged,
    op_addr,
    op_cpn,
    op_core,
    op_txn,
    op_kind,
    op_err,
    op_tracker,
    op_more,
    op_take,
    res_valid,
    res_index,
    res_code,
    res_tracker,
    handoff,
    m_rsp_valid,
    m_rsp_ready,
    m_rsp_flit
);

  `include "zl2_defs.vh"

  localparam FILL_IDX_W = BANK_W;
  localparam TRK_W = 4;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  // Fill headers as flits eject
  input [1:0] hdr_valid;
  input [2*FILL_IDX_W-1:0] hdr_index;
  input [2*LINE_ADDR_W-1:0] hdr_addr;
  input [2*CPN_W-1:0] hdr_cpn;
  input [2*CORE_W-1:0] hdr_core;
  input [2*TXN_W-1:0] hdr_txn;
  input [2*DATA_AUX_W-1:0] hdr_aux;
  // Whole lines landed
  input [1:0] land_valid;
  input [2*FILL_IDX_W-1:0] land_index;
  // Pass request to the scheduler
  output op_valid;
  output [FILL_IDX_W-1:0] op_index;
  output op_merged;
  output [LINE_ADDR_W-1:0] op_addr;
  output [CPN_W-1:0] op_cpn;
  output [CORE_W-1:0] op_core;
  output [TXN_W-1:0] op_txn;
  output [REQ_KIND_W-1:0] op_kind;
  output op_err;
  output [TRK_W-1:0] op_tracker;
  output op_more;
  input op_take;
  // Outcome from the decide stage
  input res_valid;
  input [FILL_IDX_W-1:0] res_index;
  input [1:0] res_code;
  input [TRK_W-1:0] res_tracker;
  input [TRACKER_ENTRIES-1:0] handoff;
  // FILL_ACK and FILL_NACK
  output m_rsp_valid;
  input m_rsp_ready;
  output [CF_W-1:0] m_rsp_flit;

  localparam N = NUM_BANKS;
  localparam MERGE_COUNT_W = 3;
  localparam MERGE_IDX_W = 3;

  localparam [1:0] RES_REPLAY = 2'd0;
  localparam [1:0] RES_NACK = 2'd1;
  localparam [1:0] RES_INSTALLED = 2'd2;
  localparam [1:0] RES_MERGED = 2'd3;

  localparam [2:0] F_EMPTY = 3'd0;
  localparam [2:0] F_LANDING = 3'd1;
  localparam [2:0] F_INSTALL = 3'd2;
  localparam [2:0] F_PASS = 3'd3;
  localparam [2:0] F_MERGE = 3'd4;
  localparam [2:0] F_ACK = 3'd5;
  localparam [2:0] F_NACK = 3'd6;

  reg [2:0] state_reg[0:N-1];
  reg [LINE_ADDR_W-1:0] addr_reg[0:N-1];
  reg [CPN_W-1:0] cpn_reg[0:N-1];
  reg [CORE_W-1:0] core_reg[0:N-1];
  reg [TXN_W-1:0] txn_reg[0:N-1];
  reg [DATA_AUX_W-1:0] aux_reg[0:N-1];
  reg [MERGE_IDX_W-1:0] next_reg[0:N-1];
  reg [TRK_W-1:0] tracker_reg[0:N-1];
  reg installed_reg[0:N-1];


  // Field views
  reg [MERGE_COUNT_W-1:0] merge_count[0:N-1];
  reg [FILL_MERGE_ENTRY_W-1:0] merge_entry[0:N-1];
  reg [N-1:0] want;
  reg [N-1:0] reply_want;

  always @(*) begin : field_views
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      merge_count[i] = aux_reg[i][FILL_MERGE_COUNT_LSB+:MERGE_COUNT_W];
      merge_entry[i] = aux_reg[i][FILL_MERGE_LSB+next_reg[i]*FILL_MERGE_ENTRY_W+:FILL_MERGE_ENTRY_W];
      want[i] = state_reg[i] == F_INSTALL || (state_reg[i] == F_MERGE && handoff[tracker_reg[i]]);
      reply_want[i] = state_reg[i] == F_ACK || state_reg[i] == F_NACK;
    end
  end

  // Pass request. The next entry to pass is chosen a cycle ahead into a
  // candidate register, so the arbiter ends at a flop and the scheduler sees
  // only the candidate. A candidate is offered while its entry still wants
  // to pass, and a new one is chosen when it is taken or no longer wants.
  reg cand_valid_reg;
  reg [FILL_IDX_W-1:0] cand_index_reg;
  reg cand_merged_reg;
  reg [LINE_ADDR_W-1:0] cand_addr_reg;
  reg [CPN_W-1:0] cand_cpn_reg;
  reg [CORE_W-1:0] cand_core_reg;
  reg [TXN_W-1:0] cand_txn_reg;
  reg [REQ_KIND_W-1:0] cand_kind_reg;
  reg cand_err_reg;
  reg [TRK_W-1:0] cand_tracker_reg;
  reg cand_more_reg;

  wire cand_live = cand_valid_reg && (cand_merged_reg
      ? state_reg[cand_index_reg] == F_MERGE && handoff[cand_tracker_reg]
      : state_reg[cand_index_reg] == F_INSTALL);
  wire cand_load = !cand_live || op_take;

  // The taken candidate still shows as wanting in this cycle
  reg [N-1:0] cand_mask;
  always @(*) begin : candidate_mask
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      cand_mask[i] = cand_valid_reg && cand_index_reg == i[FILL_IDX_W-1:0];
    end
  end

  wire [N-1:0] pick_request = want & ~cand_mask;
  wire [N-1:0] grant_vec;

  zl2_rr_arb #(
      .N(N)
  ) u_op_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(pick_request),
      .accept(cand_load),
      .grant(grant_vec)
  );

  reg [FILL_IDX_W-1:0] pick;
  always @(*) begin : pick_index
    integer i;
    pick = {FILL_IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant_vec[i]) begin
        pick = i[FILL_IDX_W-1:0];
      end
    end
  end

  wire pick_merged = state_reg[pick] == F_MERGE;
  wire [FILL_MERGE_ENTRY_W-1:0] pick_entry = merge_entry[pick];
  wire [MERGE_IDX_W-1:0] pick_next_plus = next_reg[pick] + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
    end else if (cand_load) begin
      cand_valid_reg <= |pick_request;
    end
    if (cand_load) begin
      cand_index_reg <= pick;
      cand_merged_reg <= pick_merged;
      cand_addr_reg <= addr_reg[pick];
      cand_cpn_reg <= cpn_reg[pick];
      cand_core_reg <= pick_merged ? pick_entry[4+:CORE_W] : core_reg[pick];
      cand_txn_reg <= pick_merged ? {{(TXN_W - 4) {1'b0}}, pick_entry[3:0]} : txn_reg[pick];
      cand_kind_reg <= pick_merged ? pick_entry[4+CORE_W+:REQ_KIND_W]
          : aux_reg[pick][FILL_KIND_LSB+:REQ_KIND_W];
      cand_err_reg <= aux_reg[pick][FILL_ERR_BIT];
      cand_tracker_reg <= tracker_reg[pick];
      cand_more_reg <= pick_merged ? (pick_next_plus < merge_count[pick])
          : (merge_count[pick] != 0);
    end
  end

  assign op_valid = cand_live;
  assign op_index = cand_index_reg;
  assign op_merged = cand_merged_reg;
  assign op_addr = cand_addr_reg;
  assign op_cpn = cand_cpn_reg;
  assign op_core = cand_core_reg;
  assign op_txn = cand_txn_reg;
  assign op_kind = cand_kind_reg;
  assign op_err = cand_err_reg;
  assign op_tracker = cand_tracker_reg;
  assign op_more = cand_more_reg;

  // Replies to the home bank, the offered one held until taken
  reg [FILL_IDX_W-1:0] reply_first;
  reg reply_hold_reg;
  reg [FILL_IDX_W-1:0] reply_hold_index_reg;

  always @(*) begin : reply_scan
    integer i;
    reply_first = {FILL_IDX_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (reply_want[i]) begin
        reply_first = i[FILL_IDX_W-1:0];
      end
    end
  end

  wire [FILL_IDX_W-1:0] reply_pick = reply_hold_reg ? reply_hold_index_reg : reply_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      reply_hold_reg <= 1'b0;
      reply_hold_index_reg <= {FILL_IDX_W{1'b0}};
    end else begin
      reply_hold_reg <= m_rsp_valid && !m_rsp_ready;
      reply_hold_index_reg <= reply_pick;
    end
  end

  // Zero-extended to the width bank_ep takes
  // verilator lint_off UNUSEDSIGNAL
  wire [STOP_W+FILL_IDX_W-1:0] home_padded = {{STOP_W{1'b0}}, reply_pick};
  // verilator lint_on UNUSEDSIGNAL
  wire [STOP_W-1:0] home_wide = home_padded[STOP_W-1:0];
  wire [STOP_W-1:0] own_wide = widen_bank(bank_id);
  wire [3:0] reply_mshr = aux_reg[reply_pick][FILL_MSHR_LSB+:4];
  wire [CTRL_AUX_W-1:0] reply_aux = {{(CTRL_AUX_W - AUX_MSHR_LSB - 4) {1'b0}}, reply_mshr,
                                     {AUX_MSHR_LSB{1'b0}}};

  assign m_rsp_valid = |reply_want;
  assign m_rsp_flit = {
    LANE_RSP,
    bank_ep(home_wide),
    bank_ep(own_wide),
    (state_reg[reply_pick] == F_ACK) ? OP_FILL_ACK : OP_FILL_NACK,
    core_reg[reply_pick],
    {{(TXN_W - 4) {1'b0}}, reply_mshr},
    addr_reg[reply_pick],
    cpn_reg[reply_pick],
    reply_aux
  };

  wire reply_fire = m_rsp_valid && m_rsp_ready;

  // Entry updates

  always @(posedge clk) begin : entry_updates
    integer i;
    integer p;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        state_reg[i] <= F_EMPTY;
        next_reg[i] <= {MERGE_IDX_W{1'b0}};
        installed_reg[i] <= 1'b0;
      end else begin
        if (state_reg[i] == F_EMPTY && ((hdr_valid[0] && hdr_index[0+:FILL_IDX_W] == i[FILL_IDX_W-1:0])
            || (hdr_valid[1] && hdr_index[FILL_IDX_W+:FILL_IDX_W] == i[FILL_IDX_W-1:0]))) begin
          state_reg[i] <= F_LANDING;
          next_reg[i] <= {MERGE_IDX_W{1'b0}};
          installed_reg[i] <= 1'b0;
        end
        for (p = 0; p < 2; p = p + 1) begin
          if (land_valid[p] && land_index[p*FILL_IDX_W+:FILL_IDX_W] == i[FILL_IDX_W-1:0]) begin
            state_reg[i] <= F_INSTALL;
          end
        end
        if (op_take && cand_index_reg == i[FILL_IDX_W-1:0]) begin
          state_reg[i] <= F_PASS;
        end
        if (res_valid && res_index == i[FILL_IDX_W-1:0]) begin
          case (res_code)
            RES_REPLAY: state_reg[i] <= installed_reg[i] ? F_MERGE : F_INSTALL;
            RES_NACK: state_reg[i] <= F_NACK;
            RES_INSTALLED: begin
              installed_reg[i] <= 1'b1;
              tracker_reg[i] <= res_tracker;
              state_reg[i] <= (merge_count[i] != 0) ? F_MERGE : F_ACK;
            end
            RES_MERGED: begin
              next_reg[i] <= next_reg[i] + 1'b1;
              state_reg[i] <= (next_reg[i] + 1'b1 < merge_count[i]) ? F_MERGE : F_ACK;
            end
          endcase
        end
        if (reply_fire && reply_pick == i[FILL_IDX_W-1:0]) begin
          state_reg[i] <= F_EMPTY;
        end
      end
    end
  end

  always @(posedge clk) begin : headers
    integer i;
    integer p;
    for (i = 0; i < N; i = i + 1) begin
      for (p = 0; p < 2; p = p + 1) begin
        if (hdr_valid[p] && hdr_index[p*FILL_IDX_W+:FILL_IDX_W] == i[FILL_IDX_W-1:0]) begin
          addr_reg[i] <= hdr_addr[p*LINE_ADDR_W+:LINE_ADDR_W];
          cpn_reg[i] <= hdr_cpn[p*CPN_W+:CPN_W];
          core_reg[i] <= hdr_core[p*CORE_W+:CORE_W];
          txn_reg[i] <= hdr_txn[p*TXN_W+:TXN_W];
          aux_reg[i] <= hdr_aux[p*DATA_AUX_W+:DATA_AUX_W];
        end
      end
    end
  end

endmodule
