// Proof harness of zl2_mig_xfer: two line movers swap their frames' lines
module zl2_mig_xfer_formal #(
    parameter NUM_BANKS = 2,
    parameter BANK_BYTES = 8192,
    parameter RING_DATA_W = 64,
    parameter REMAP_ENTRIES = 16,
    parameter ANSWER_SLOTS = 3,
    parameter ANSWER_MIN = 2,
    parameter ANSWER_MAX = 4,
    parameter READY_STALL_MAX = 2,
    parameter LANE_MAX = 3,
    parameter CMD_DELAY_MAX = 2,
    parameter BUSY_MAX = 10,
    parameter RETRY_MAX = 2,
    parameter SWAP_BOUND = 260
) (
    input clk,
    input rst_n
);

  `include "zl2_defs.vh"

  localparam LPP = LINES_PER_PAGE;
  localparam INDEX_W = LINE_IN_PAGE_W;
  localparam LINES = 2 * LPP;
  localparam AGE_W = 3;
  localparam COUNT_W = 9;
  // Answer slots are addressed by two bits, so their arrays have four
  // entries and the last one stays empty. An index out of range would read
  // as a free value.
  localparam SLOT_ENTRIES = 4;

  // Swap engine steps of each bank
  localparam STEP_W = 3;
  localparam [STEP_W-1:0] STEP_SCAN = 3'd0;
  localparam [STEP_W-1:0] STEP_RESERVE = 3'd1;
  localparam [STEP_W-1:0] STEP_LOCK = 3'd2;
  localparam [STEP_W-1:0] STEP_STREAM = 3'd3;
  localparam [STEP_W-1:0] STEP_UNLOCK = 3'd4;
  localparam [STEP_W-1:0] STEP_END = 3'd5;

  // Choices fixed for the whole trace: the initiator, an empty frame, and
  // the lines and ways that each frame holds at the start
  (* anyconst *) reg initiator;
  (* anyconst *) reg [1:0] empty;
  (* anyconst *) reg [2*LPP-1:0] start_here;
  (* anyconst *) reg [2*LPP*WAY_W-1:0] start_way;

  // Free choices of the environment, every cycle
  (* anyseq *) reg [1:0] cmd_go;
  (* anyseq *) reg [1:0] eop_ready_free;
  (* anyseq *) reg [1:0] retry_free;
  (* anyseq *) reg [2*WAY_W-1:0] reserve_way_free;
  (* anyseq *) reg [1:0] way_free;
  (* anyseq *) reg [1:0] answer_free;
  (* anyseq *) reg [3:0] answer_pick_free;
  (* anyseq *) reg [1:0] busy_free;
  (* anyseq *) reg [1:0] lane_ready_free;
  (* anyseq *) reg [1:0] lane_deliver_free;
  (* anyseq *) reg [1:0] eop2_ready_free;
  (* anyseq *) reg [1:0] retry2_free;
  (* anyseq *) reg [1:0] way2_free;
  (* anyseq *) reg [1:0] answer2_free;
  (* anyseq *) reg [3:0] answer2_pick_free;
  (* anyseq *) reg [1:0] demand_valid;
  (* anyseq *) reg [2*INDEX_W-1:0] demand_index;
  (* anyseq *) reg [2*WAY_W-1:0] demand_way;

  always @(*) begin
    assume (empty != 2'b11);
  end

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg) assume (!rst_n);
    else assume (rst_n);
  end

  // Frame b sits in bank b, in page set 0 with tag 0, so line index i of it
  // is set i. Page b leaves frame b and page 1-b arrives.
  function automatic [CPN_W-1:0] frame_of;
    input bank;
    begin
      frame_of = {{(CPN_W - 1) {1'b0}}, bank};
    end
  endfunction

  function automatic [PAGE_W-1:0] page_of;
    input bank;
    begin
      page_of = {{(PAGE_W - 1) {1'b0}}, bank};
    end
  endfunction

  wire [EP_W-1:0] bank_eps[0:1];

  assign bank_eps[0] = bank_ep(4'd0);
  assign bank_eps[1] = bank_ep(4'd1);

  // Mover ports
  wire [1:0] cmd_valid;
  wire [1:0] cmd_ready;
  wire [XF_OP_W-1:0] cmd_op[0:1];
  wire [LPP-1:0] cmd_vector[0:1];
  wire [1:0] done_valid;
  wire [1:0] done_ok;
  wire [LPP-1:0] done_vector[0:1];
  wire [1:0] mig_valid;
  wire [1:0] mig_ready;
  wire [DF_W-1:0] mig_flit[0:1];
  wire [1:0] arrive_valid;
  wire [DF_W-1:0] arrive_flit[0:1];
  wire [1:0] eop_valid;
  wire [1:0] eop_ready;
  wire [EOP_KIND_W-1:0] eop_kind[0:1];
  wire [EOP_ID_W-1:0] eop_id[0:1];
  wire [SET_W-1:0] eop_set[0:1];
  wire [WAY_W-1:0] eop_way[0:1];
  wire [LINE_ADDR_W-1:0] eop_addr[0:1];
  wire [LINE_ADDR_W-1:0] eop_install_addr[0:1];
  wire [CPN_W-1:0] eop_cpn[0:1];
  wire [1:0] eop_line_valid;
  wire [LINE_BITS-1:0] eop_line[0:1];
  wire [1:0] rsp_valid;
  wire [EOP_KIND_W-1:0] rsp_kind[0:1];
  wire [EOP_ID_W-1:0] rsp_id[0:1];
  wire [1:0] rsp_retry;
  wire [1:0] rsp_ok;
  wire [1:0] rsp_present;
  wire [WAY_W-1:0] rsp_way[0:1];
  wire [LINE_BITS-1:0] rsp_line[0:1];
  wire [1:0] eop2_valid;
  wire [1:0] eop2_ready;
  wire [EOP_ID_W-1:0] eop2_id[0:1];
  wire [SET_W-1:0] eop2_set[0:1];
  wire [WAY_W-1:0] eop2_way[0:1];
  wire [LINE_ADDR_W-1:0] eop2_addr[0:1];
  wire [CPN_W-1:0] eop2_cpn[0:1];
  wire [1:0] eop2_line_valid;
  wire [LINE_BITS-1:0] eop2_line[0:1];
  wire [1:0] rsp2_valid;
  wire [EOP_KIND_W-1:0] rsp2_kind[0:1];
  wire [EOP_ID_W-1:0] rsp2_id[0:1];
  wire [1:0] rsp2_retry;
  wire [1:0] rsp2_ok;
  wire [WAY_W-1:0] rsp2_way[0:1];
  wire [1:0] lock_valid[0:1];
  wire [1:0] lock_busy[0:1];
  wire [1:0] drained;

  genvar gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      // verilator lint_off UNUSEDSIGNAL
      wire [4:0] done_count;
      wire [TAG_W-1:0] eop_tag;
      wire [NUM_CORES-1:0] eop_sharers;
      wire eop_owner;
      wire eop_dirty;
      wire eop_poison;
      wire eop_record_valid;
      wire [REQ_KIND_W-1:0] eop_record_kind;
      wire [CORE_W-1:0] eop_record_core;
      wire [TXN_W-1:0] eop_record_txn;
      wire [CF_W-1:0] eop_flit;
      wire [2*CPN_W-1:0] lock_frame;
      wire park_ready;
      wire [WAYS-1:0] rsv_ways;
      wire probe_reserved;
      wire [NUM_CORES-1:0] eop2_sharers;
      wire eop2_owner;
      wire eop2_dirty;
      wire eop2_poison;
      wire eop2_record_valid;
      wire [REQ_KIND_W-1:0] eop2_record_kind;
      wire [CORE_W-1:0] eop2_record_core;
      wire [TXN_W-1:0] eop2_record_txn;
      // verilator lint_on UNUSEDSIGNAL

      localparam integer BANK_NUM_I = gb;
      localparam [BANK_W-1:0] BANK_NUM = BANK_NUM_I[BANK_W-1:0];

      zl2_mig_xfer #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .bank_id(BANK_NUM),
          .xf_cmd_valid(cmd_valid[gb]),
          .xf_cmd_ready(cmd_ready[gb]),
          .xf_cmd_op(cmd_op[gb]),
          .xf_cmd_frame(frame_of(gb)),
          .xf_cmd_partner_frame(frame_of(1 - gb)),
          .xf_cmd_partner_ep(bank_eps[1-gb]),
          .xf_cmd_page_out(page_of(gb)),
          .xf_cmd_page_in(page_of(1 - gb)),
          .xf_cmd_vector(cmd_vector[gb]),
          .xf_cmd_count(5'd0),
          .xf_cmd_empty({empty[1-gb], empty[gb]}),
          .xf_done_valid(done_valid[gb]),
          .xf_done_ok(done_ok[gb]),
          .xf_done_vector(done_vector[gb]),
          .xf_done_count(done_count),
          .xf_drained(drained[gb]),
          .s_mig_valid({1'b0, arrive_valid[gb]}),
          .s_mig_flit({{DF_W{1'b0}}, arrive_flit[gb]}),
          .m_mig_valid(mig_valid[gb]),
          .m_mig_ready(mig_ready[gb]),
          .m_mig_flit(mig_flit[gb]),
          .eop_valid(eop_valid[gb]),
          .eop_ready(eop_ready[gb]),
          .eop_kind(eop_kind[gb]),
          .eop_id(eop_id[gb]),
          .eop_set(eop_set[gb]),
          .eop_tag(eop_tag),
          .eop_way(eop_way[gb]),
          .eop_addr(eop_addr[gb]),
          .eop_install_addr(eop_install_addr[gb]),
          .eop_cpn(eop_cpn[gb]),
          .eop_sharers(eop_sharers),
          .eop_owner(eop_owner),
          .eop_dirty(eop_dirty),
          .eop_poison(eop_poison),
          .eop_record_valid(eop_record_valid),
          .eop_record_kind(eop_record_kind),
          .eop_record_core(eop_record_core),
          .eop_record_txn(eop_record_txn),
          .eop_line_valid(eop_line_valid[gb]),
          .eop_line(eop_line[gb]),
          .eop_flit(eop_flit),
          .eop_rsp_valid(rsp_valid[gb]),
          .eop_rsp_kind(rsp_kind[gb]),
          .eop_rsp_id(rsp_id[gb]),
          .eop_rsp_retry(rsp_retry[gb]),
          .eop_rsp_ok(rsp_ok[gb]),
          .eop_rsp_present(rsp_present[gb]),
          .eop_rsp_way(rsp_way[gb]),
          .eop_rsp_sharers({NUM_CORES{1'b0}}),
          .eop_rsp_owner(1'b0),
          .eop_rsp_dirty(1'b0),
          .eop_rsp_poison(1'b0),
          .eop_rsp_uncorrectable(1'b0),
          .eop_rsp_quarantined(1'b0),
          .eop_rsp_record_valid(1'b0),
          .eop_rsp_record_kind({REQ_KIND_W{1'b0}}),
          .eop_rsp_record_core({CORE_W{1'b0}}),
          .eop_rsp_record_txn({TXN_W{1'b0}}),
          .eop_rsp_line(rsp_line[gb]),
          .eop_rsp_flit({CF_W{1'b0}}),
          .eop2_valid(eop2_valid[gb]),
          .eop2_ready(eop2_ready[gb]),
          .eop2_id(eop2_id[gb]),
          .eop2_set(eop2_set[gb]),
          .eop2_way(eop2_way[gb]),
          .eop2_addr(eop2_addr[gb]),
          .eop2_cpn(eop2_cpn[gb]),
          .eop2_sharers(eop2_sharers),
          .eop2_owner(eop2_owner),
          .eop2_dirty(eop2_dirty),
          .eop2_poison(eop2_poison),
          .eop2_record_valid(eop2_record_valid),
          .eop2_record_kind(eop2_record_kind),
          .eop2_record_core(eop2_record_core),
          .eop2_record_txn(eop2_record_txn),
          .eop2_line_valid(eop2_line_valid[gb]),
          .eop2_line(eop2_line[gb]),
          .eop2_rsp_valid(rsp2_valid[gb]),
          .eop2_rsp_kind(rsp2_kind[gb]),
          .eop2_rsp_id(rsp2_id[gb]),
          .eop2_rsp_retry(rsp2_retry[gb]),
          .eop2_rsp_ok(rsp2_ok[gb]),
          .eop2_rsp_way(rsp2_way[gb]),
          .eop2_rsp_quarantined(1'b0),
          .lock_valid(lock_valid[gb]),
          .lock_frame(lock_frame),
          .lock_busy(lock_busy[gb]),
          .lock_records({(2 * LOCK_RECORDS_W) {1'b0}}),
          .store_empty(1'b1),
          .park_valid(1'b0),
          .park_ready(park_ready),
          .park_flit({CF_W{1'b0}}),
          .rsv_set({SET_W{1'b0}}),
          .rsv_ways(rsv_ways),
          .probe_set({SET_W{1'b0}}),
          .probe_way({WAY_W{1'b0}}),
          .probe_reserved(probe_reserved)
      );
    end
  endgenerate

  // Swap engine: scan and reserve together, lock once both have reserved,
  // stream once the own lock has settled, and unlock once the own stream is
  // done and both frames have drained. The partner unlocks only after the initiator has.
  reg [STEP_W-1:0] step_reg[0:1];
  reg [1:0] issued_reg;
  reg [1:0] offered_reg;
  reg [1:0] cmd_wait_reg[0:1];
  reg [LPP-1:0] vector_reg[0:1];
  reg started_reg;
  reg swap_done_reg;
  reg [COUNT_W-1:0] swap_cycles_reg;
  wire [1:0] cmd_take = cmd_valid & cmd_ready;
  wire [1:0] step_due;
  integer cb;

  function automatic [XF_OP_W-1:0] step_op;
    input [STEP_W-1:0] step;
    begin
      case (step)
        STEP_SCAN: step_op = XF_SCAN;
        STEP_RESERVE: step_op = XF_RESERVE;
        STEP_LOCK: step_op = XF_LOCK;
        STEP_STREAM: step_op = XF_STREAM;
        default: step_op = XF_UNLOCK;
      endcase
    end
  endfunction

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_engine
      reg due;

      always @(*) begin
        case (step_reg[gb])
          STEP_SCAN, STEP_STREAM: due = 1'b1;
          STEP_RESERVE, STEP_LOCK: due = step_reg[1-gb] >= step_reg[gb];
          STEP_UNLOCK:
          due = initiator == (gb == 1) ? drained == 2'b11
              : step_reg[1-gb] == STEP_END || (step_reg[1-gb] == STEP_UNLOCK && issued_reg[1-gb]);
          default: due = 1'b0;
        endcase
      end

      assign step_due[gb] = due && !issued_reg[gb];
      assign cmd_valid[gb] = step_due[gb]
          && (cmd_go[gb] || offered_reg[gb] || cmd_wait_reg[gb] == CMD_DELAY_MAX[1:0]);
      assign cmd_op[gb] = step_op(step_reg[gb]);
      assign cmd_vector[gb] = vector_reg[1-gb];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg[0] <= STEP_SCAN;
      step_reg[1] <= STEP_SCAN;
      issued_reg <= 2'b00;
      offered_reg <= 2'b00;
      cmd_wait_reg[0] <= 2'd0;
      cmd_wait_reg[1] <= 2'd0;
      vector_reg[0] <= {LPP{1'b0}};
      vector_reg[1] <= {LPP{1'b0}};
      started_reg <= 1'b0;
      swap_done_reg <= 1'b0;
      swap_cycles_reg <= {COUNT_W{1'b0}};
    end else begin
      for (cb = 0; cb < 2; cb = cb + 1) begin
        offered_reg[cb] <= cmd_valid[cb] && !cmd_ready[cb];
        if (cmd_take[cb]) begin
          issued_reg[cb] <= 1'b1;
          cmd_wait_reg[cb] <= 2'd0;
        end else if (step_due[cb] && !cmd_valid[cb]) begin
          cmd_wait_reg[cb] <= cmd_wait_reg[cb] + 2'd1;
        end
        if (done_valid[cb]) begin
          issued_reg[cb] <= 1'b0;
          step_reg[cb] <= step_reg[cb] + 3'd1;
          if (step_reg[cb] == STEP_SCAN) begin
            vector_reg[cb] <= done_vector[cb];
          end
        end
      end
      if (cmd_take != 2'b00) begin
        started_reg <= 1'b1;
      end
      if (started_reg && !swap_done_reg) begin
        swap_cycles_reg <= swap_cycles_reg + 1'b1;
      end
      if (step_reg[0] == STEP_END && step_reg[1] == STEP_END) begin
        swap_done_reg <= 1'b1;
      end
    end
  end

  // Scans and reservations always succeed here
  always @(*) begin
    if (done_valid[0]) assume (done_ok[0]);
    if (done_valid[1]) assume (done_ok[1]);
  end

  // MIG lane: each direction holds up to two flits in order and delivers
  // the head within LANE_MAX cycles of its arrival
  reg [1:0] lane_full_reg[0:1];
  reg [DF_W-1:0] lane_flit_reg[0:1][0:1];
  reg [AGE_W-1:0] lane_age_reg[0:1][0:1];
  reg [1:0] lane_stall_reg[0:1];
  wire [1:0] lane_out;
  integer ld;

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_lane
      wire forced = lane_full_reg[gb][0] && lane_age_reg[gb][0] >= LANE_MAX[AGE_W-1:0];
      assign lane_out[gb] = lane_full_reg[gb][0] && lane_age_reg[gb][0] != 3'd0
          && (lane_deliver_free[gb] || forced);
      assign mig_ready[gb] = !lane_full_reg[gb][1]
          && (lane_ready_free[gb] || lane_stall_reg[gb] == READY_STALL_MAX[1:0]);
      assign arrive_valid[1-gb] = lane_out[gb];
      assign arrive_flit[1-gb] = lane_flit_reg[gb][0];
    end
  endgenerate

  always @(posedge clk) begin
    for (ld = 0; ld < 2; ld = ld + 1) begin
      if (!rst_n) begin
        lane_full_reg[ld] <= 2'b00;
        lane_stall_reg[ld] <= 2'd0;
      end else begin
        lane_stall_reg[ld] <= mig_valid[ld] && !mig_ready[ld] ? lane_stall_reg[ld] + 2'd1 : 2'd0;
        lane_age_reg[ld][0] <= lane_age_reg[ld][0] + 3'd1;
        lane_age_reg[ld][1] <= lane_age_reg[ld][1] + 3'd1;
        if (lane_out[ld]) begin
          lane_full_reg[ld][0] <= lane_full_reg[ld][1];
          lane_flit_reg[ld][0] <= lane_flit_reg[ld][1];
          lane_age_reg[ld][0] <= lane_age_reg[ld][1] + 3'd1;
          lane_full_reg[ld][1] <= 1'b0;
        end
        if (mig_valid[ld] && mig_ready[ld]) begin
          if (!lane_full_reg[ld][0] || (lane_out[ld] && !lane_full_reg[ld][1])) begin
            lane_full_reg[ld][0] <= 1'b1;
            lane_flit_reg[ld][0] <= mig_flit[ld];
            lane_age_reg[ld][0] <= 3'd0;
          end else begin
            lane_full_reg[ld][1] <= 1'b1;
            lane_flit_reg[ld][1] <= mig_flit[ld];
            lane_age_reg[ld][1] <= 3'd0;
          end
        end
      end
    end
  end

  always @(*) begin
    for (ld = 0; ld < 2; ld = ld + 1) begin
      if (lane_full_reg[ld][0]) assume (lane_age_reg[ld][0] <= LANE_MAX[AGE_W-1:0]);
    end
  end

  // Drain after the lock: busy for at most BUSY_MAX cycles
  reg [3:0] busy_age_reg[0:1];

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_busy
      assign lock_busy[gb] = {1'b0, lock_valid[gb][0] && busy_free[gb]
                              && busy_age_reg[gb] != BUSY_MAX[3:0]};
    end
  endgenerate

  always @(posedge clk) begin
    for (ld = 0; ld < 2; ld = ld + 1) begin
      if (!rst_n || !lock_valid[ld][0]) begin
        busy_age_reg[ld] <= 4'd0;
      end else if (busy_age_reg[ld] != BUSY_MAX[3:0]) begin
        busy_age_reg[ld] <= busy_age_reg[ld] + 4'd1;
      end
    end
  end

  // Tag pipelines. Each holds, per line index of its frame, whether the frame
  // has a line there, whose page it is and its way, and the way reserved for
  // an arriving line. Lines of other frames are not modelled; a way is free
  // for an arriving line when it is reserved, and otherwise when the
  // environment says so.
  reg [LPP-1:0] here_reg[0:1];
  reg [LPP-1:0] page_reg[0:1];
  reg [WAY_W-1:0] way_reg[0:1][0:LPP-1];
  reg [LPP-1:0] rsv_reg[0:1];
  reg [WAY_W-1:0] rsv_way_reg[0:1][0:LPP-1];

  // Lines of both pages, numbered {page, index}: taken out of a frame and
  // not yet installed or evicted, and installed in this swap
  reg [LINES-1:0] flight_reg;
  reg [LINES-1:0] installed_reg;
  reg [LINES-1:0] flight_next;
  reg [LINES-1:0] placed_lines;

  // Answers waiting in each pipeline
  reg [SLOT_ENTRIES-1:0] slot_full_reg[0:1];
  reg [AGE_W-1:0] slot_age_reg[0:1][0:SLOT_ENTRIES-1];
  reg [EOP_KIND_W-1:0] slot_kind_reg[0:1][0:SLOT_ENTRIES-1];
  reg [EOP_ID_W-1:0] slot_id_reg[0:1][0:SLOT_ENTRIES-1];
  reg [SLOT_ENTRIES-1:0] slot_retry_reg[0:1];
  reg [SLOT_ENTRIES-1:0] slot_ok_reg[0:1];
  reg [SLOT_ENTRIES-1:0] slot_present_reg[0:1];
  reg [WAY_W-1:0] slot_way_reg[0:1][0:SLOT_ENTRIES-1];
  reg [INDEX_W:0] slot_line_reg[0:1][0:SLOT_ENTRIES-1];
  reg [1:0] retries_reg[0:1];
  reg [1:0] eop_stall_reg[0:1];
  reg [1:0] eop2_stall_reg[0:1];

  wire [1:0] slot_pick[0:1];
  wire [1:0] slot_pick2[0:1];
  wire [1:0] slot_room;
  wire [1:0] slot_room2;
  wire [1:0] slot_free_index[0:1];
  wire [1:0] slot_after_index[0:1];

  assign slot_pick[0] = answer_pick_free[1:0];
  assign slot_pick[1] = answer_pick_free[3:2];
  assign slot_pick2[0] = answer2_pick_free[1:0];
  assign slot_pick2[1] = answer2_pick_free[3:2];

  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_answer
      assign slot_room[gb] = slot_full_reg[gb][ANSWER_SLOTS-1:0] != {ANSWER_SLOTS{1'b1}};
      assign slot_free_index[gb] = !slot_full_reg[gb][0] ? 2'd0 : !slot_full_reg[gb][1] ? 2'd1 : 2'd2;
      assign eop_ready[gb] = slot_room[gb]
          && (eop_ready_free[gb] || eop_stall_reg[gb] == READY_STALL_MAX[1:0]);

      // The second port is ready with two free slots, so that both ports
      // can push in one cycle. Its operation takes the free slot after the
      // first port's.
      assign slot_room2[gb] = {1'b0, slot_full_reg[gb][0]} + {1'b0, slot_full_reg[gb][1]}
          + {1'b0, slot_full_reg[gb][2]} <= 2'd1;
      assign slot_after_index[gb] = slot_free_index[gb] != 2'd0 ? 2'd2
          : !slot_full_reg[gb][1] ? 2'd1 : 2'd2;
      assign eop2_ready[gb] = slot_room2[gb]
          && (eop2_ready_free[gb] || eop2_stall_reg[gb] == READY_STALL_MAX[1:0]);
      assign rsp_valid[gb] = answer_free[gb];
      assign rsp_kind[gb] = slot_kind_reg[gb][slot_pick[gb]];
      assign rsp_id[gb] = slot_id_reg[gb][slot_pick[gb]];
      assign rsp_retry[gb] = slot_retry_reg[gb][slot_pick[gb]];
      assign rsp_ok[gb] = slot_ok_reg[gb][slot_pick[gb]];
      assign rsp_present[gb] = slot_present_reg[gb][slot_pick[gb]];
      assign rsp_way[gb] = slot_way_reg[gb][slot_pick[gb]];
      assign rsp_line[gb] = {{(LINE_BITS - INDEX_W - 2) {1'b0}}, 1'b1, slot_line_reg[gb][slot_pick[gb]]};

      // Second answer channel, installs only
      assign rsp2_valid[gb] = answer2_free[gb];
      assign rsp2_kind[gb] = slot_kind_reg[gb][slot_pick2[gb]];
      assign rsp2_id[gb] = slot_id_reg[gb][slot_pick2[gb]];
      assign rsp2_retry[gb] = slot_retry_reg[gb][slot_pick2[gb]];
      assign rsp2_ok[gb] = slot_ok_reg[gb][slot_pick2[gb]];
      assign rsp2_way[gb] = slot_way_reg[gb][slot_pick2[gb]];
    end
  endgenerate

  // Up to one answer a channel a cycle, each from a full slot at least
  // ANSWER_MIN cycles old. The second channel answers installs only, from
  // either port. A slot that reaches ANSWER_MAX is answered then.
  integer ab;
  integer sa;

  always @(*) begin
    for (ab = 0; ab < 2; ab = ab + 1) begin
      if (answer_free[ab]) begin
        assume (slot_pick[ab] < ANSWER_SLOTS);
        assume (slot_full_reg[ab][slot_pick[ab]]);
        assume (slot_age_reg[ab][slot_pick[ab]] >= ANSWER_MIN[AGE_W-1:0]);
      end
      if (answer2_free[ab]) begin
        assume (slot_pick2[ab] < ANSWER_SLOTS);
        assume (slot_full_reg[ab][slot_pick2[ab]]);
        assume (slot_age_reg[ab][slot_pick2[ab]] >= ANSWER_MIN[AGE_W-1:0]);
        assume (slot_kind_reg[ab][slot_pick2[ab]] == EOP_INSTALL);
        assume (!answer_free[ab] || slot_pick2[ab] != slot_pick[ab]);
      end
      for (sa = 0; sa < ANSWER_SLOTS; sa = sa + 1) begin
        if (slot_full_reg[ab][sa] && slot_age_reg[ab][sa] >= ANSWER_MAX[AGE_W-1:0]) begin
          assume ((answer_free[ab] && slot_pick[ab] == sa[1:0])
                  || (answer2_free[ab] && slot_pick2[ab] == sa[1:0]));
        end
      end
    end
  end

  // Operation taken this cycle, and what it does
  reg [1:0] take;
  reg [1:0] take_retry;
  reg [INDEX_W-1:0] take_index[0:1];
  reg [1:0] carried;
  reg [INDEX_W:0] carried_line[0:1];
  reg [1:0] out_present;
  reg [WAY_W-1:0] out_way[0:1];
  reg [INDEX_W:0] out_line[0:1];
  reg [1:0] place_ok;
  reg [WAY_W-1:0] place_way[0:1];
  reg [1:0] reserve_hits_line;
  reg [1:0] demand;
  reg [INDEX_W-1:0] demand_at[0:1];
  integer ob;

  // Install taken on the second port this cycle
  reg [1:0] take2;
  reg [1:0] take2_retry;
  reg [1:0] take2_slot[0:1];
  reg [INDEX_W-1:0] take2_index[0:1];
  reg [1:0] carried2;
  reg [INDEX_W:0] carried2_line[0:1];
  reg [1:0] out2_present;
  reg [WAY_W-1:0] out2_way[0:1];
  reg [1:0] place2_ok;
  reg [1:0] set_op;

  // Line number of an OS line address of either page
  function automatic [INDEX_W:0] line_number;
    input [LINE_ADDR_W-1:0] addr;
    begin
      line_number = addr[INDEX_W:0];
    end
  endfunction

  always @(*) begin
    for (ob = 0; ob < 2; ob = ob + 1) begin
      take[ob] = eop_valid[ob] && eop_ready[ob];
      take_index[ob] = eop_set[ob][INDEX_W-1:0];
      take_retry[ob] = retry_free[ob] && retries_reg[ob] != RETRY_MAX[1:0]
          && eop_kind[ob] != EOP_SCAN && eop_kind[ob] != EOP_TRK_RELEASE
          && eop_kind[ob] != EOP_QUARANTINE;
      carried[ob] = eop_line_valid[ob] && (eop_kind[ob] == EOP_INSTALL
          || eop_kind[ob] == EOP_EVICT || eop_kind[ob] == EOP_EXCHANGE);
      carried_line[ob] = line_number(eop_kind[ob] == EOP_EXCHANGE ? eop_install_addr[ob]
          : eop_addr[ob]);
      out_present[ob] = here_reg[ob][take_index[ob]];
      out_way[ob] = way_reg[ob][take_index[ob]];
      out_line[ob] = {page_reg[ob][take_index[ob]], take_index[ob]};
      place_way[ob] = eop_kind[ob] == EOP_EXCHANGE && out_present[ob] ? out_way[ob] : eop_way[ob];
      // A reserved way is always free, another one only when the environment
      // says so, and never the way of the frame's own line
      place_ok[ob] = eop_kind[ob] == EOP_EXCHANGE && out_present[ob]
          || ((rsv_reg[ob][take_index[ob]] && rsv_way_reg[ob][take_index[ob]] == eop_way[ob]
               || way_free[ob])
              && !(out_present[ob] && out_way[ob] == eop_way[ob]));
      reserve_hits_line[ob] = out_present[ob]
          && out_way[ob] == reserve_way_free[ob*WAY_W+:WAY_W];

      take2[ob] = eop2_valid[ob] && eop2_ready[ob];
      take2_slot[ob] = take[ob] ? slot_after_index[ob] : slot_free_index[ob];
      take2_index[ob] = eop2_set[ob][INDEX_W-1:0];
      take2_retry[ob] = retry2_free[ob]
          && {1'b0, retries_reg[ob]} + {2'd0, take[ob] && take_retry[ob]} < RETRY_MAX[2:0];
      carried2[ob] = eop2_line_valid[ob];
      carried2_line[ob] = line_number(eop2_addr[ob]);
      out2_present[ob] = here_reg[ob][take2_index[ob]];
      out2_way[ob] = way_reg[ob][take2_index[ob]];
      place2_ok[ob] = (rsv_reg[ob][take2_index[ob]] && rsv_way_reg[ob][take2_index[ob]] == eop2_way[ob]
                       || way2_free[ob])
          && !(out2_present[ob] && out2_way[ob] == eop2_way[ob]);
      set_op[ob] = eop_kind[ob] != EOP_TRK_RESERVE && eop_kind[ob] != EOP_TRK_RELEASE
          && eop_kind[ob] != EOP_REPLAY;
      // Demand fills and evicts the own page's lines until the lock, in
      // sets the mover is not working on in that cycle
      demand_at[ob] = demand_index[ob*INDEX_W+:INDEX_W];
      demand[ob] = demand_valid[ob] && !lock_valid[ob][0] && step_reg[ob] <= STEP_LOCK
          && !empty[ob] && !take[ob] && !take2[ob];
    end
  end

  always @(*) begin
    for (ob = 0; ob < 2; ob = ob + 1) begin
      if (demand[ob] && !here_reg[ob][demand_at[ob]] && rsv_reg[ob][demand_at[ob]]) begin
        assume (demand_way[ob*WAY_W+:WAY_W] != rsv_way_reg[ob][demand_at[ob]]);
      end
      if (take[ob] && eop_kind[ob] == EOP_RESERVE && rsv_reg[ob][take_index[ob]]) begin
        assume (reserve_way_free[ob*WAY_W+:WAY_W] != rsv_way_reg[ob][take_index[ob]]);
      end
    end
  end

  integer nb;
  integer ni;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (nb = 0; nb < 2; nb = nb + 1) begin
        here_reg[nb] <= empty[nb] ? {LPP{1'b0}} : start_here[nb*LPP+:LPP];
        page_reg[nb] <= {LPP{nb[0]}};
        rsv_reg[nb] <= {LPP{1'b0}};
        slot_full_reg[nb] <= {SLOT_ENTRIES{1'b0}};
        retries_reg[nb] <= 2'd0;
        eop_stall_reg[nb] <= 2'd0;
        eop2_stall_reg[nb] <= 2'd0;
        for (ni = 0; ni < LPP; ni = ni + 1) begin
          way_reg[nb][ni] <= start_way[(nb*LPP+ni)*WAY_W+:WAY_W];
        end
      end
      flight_reg <= {LINES{1'b0}};
      installed_reg <= {LINES{1'b0}};
    end else begin
      for (nb = 0; nb < 2; nb = nb + 1) begin
        eop_stall_reg[nb] <= eop_valid[nb] && !eop_ready[nb] ? eop_stall_reg[nb] + 2'd1 : 2'd0;
        eop2_stall_reg[nb] <= eop2_valid[nb] && !eop2_ready[nb] ? eop2_stall_reg[nb] + 2'd1 : 2'd0;
        retries_reg[nb] <= retries_reg[nb] + {1'b0, take[nb] && take_retry[nb]}
            + {1'b0, take2[nb] && take2_retry[nb]};
        for (ni = 0; ni < SLOT_ENTRIES; ni = ni + 1) begin
          slot_age_reg[nb][ni] <= slot_age_reg[nb][ni] + 3'd1;
        end
        if (rsp_valid[nb]) begin
          slot_full_reg[nb][slot_pick[nb]] <= 1'b0;
        end
        if (rsp2_valid[nb]) begin
          slot_full_reg[nb][slot_pick2[nb]] <= 1'b0;
        end

        if (take[nb]) begin
          slot_full_reg[nb][slot_free_index[nb]] <= 1'b1;
          slot_age_reg[nb][slot_free_index[nb]] <= 3'd0;
          slot_kind_reg[nb][slot_free_index[nb]] <= eop_kind[nb];
          slot_id_reg[nb][slot_free_index[nb]] <= eop_id[nb];
          slot_retry_reg[nb][slot_free_index[nb]] <= take_retry[nb];
          slot_ok_reg[nb][slot_free_index[nb]] <= 1'b1;
          slot_present_reg[nb][slot_free_index[nb]] <= 1'b0;
          slot_way_reg[nb][slot_free_index[nb]] <= eop_way[nb];
          slot_line_reg[nb][slot_free_index[nb]] <= out_line[nb];
          if (take_retry[nb]) begin
            slot_ok_reg[nb][slot_free_index[nb]] <= 1'b0;
          end
        end

        if (take2[nb]) begin
          slot_full_reg[nb][take2_slot[nb]] <= 1'b1;
          slot_age_reg[nb][take2_slot[nb]] <= 3'd0;
          slot_kind_reg[nb][take2_slot[nb]] <= EOP_INSTALL;
          slot_id_reg[nb][take2_slot[nb]] <= eop2_id[nb];
          slot_retry_reg[nb][take2_slot[nb]] <= take2_retry[nb];
          slot_ok_reg[nb][take2_slot[nb]] <= !take2_retry[nb];
          slot_present_reg[nb][take2_slot[nb]] <= 1'b0;
          slot_way_reg[nb][take2_slot[nb]] <= eop2_way[nb];
          slot_line_reg[nb][take2_slot[nb]] <= {page_reg[nb][take2_index[nb]], take2_index[nb]};
        end

        if (take[nb] && !take_retry[nb]) begin
          case (eop_kind[nb])
            EOP_SCAN: begin
              slot_present_reg[nb][slot_free_index[nb]] <= out_present[nb];
            end

            EOP_RESERVE: begin
              slot_way_reg[nb][slot_free_index[nb]] <= reserve_way_free[nb*WAY_W+:WAY_W];
              rsv_reg[nb][take_index[nb]] <= 1'b1;
              rsv_way_reg[nb][take_index[nb]] <= reserve_way_free[nb*WAY_W+:WAY_W];
              // The victim may be a line filled into the frame since the scan
              if (reserve_hits_line[nb]) begin
                here_reg[nb][take_index[nb]] <= 1'b0;
              end
            end

            EOP_EXTRACT, EOP_EXCHANGE: begin
              slot_present_reg[nb][slot_free_index[nb]] <= out_present[nb];
              slot_ok_reg[nb][slot_free_index[nb]] <= out_present[nb]
                  || eop_kind[nb] == EOP_EXCHANGE;
              slot_way_reg[nb][slot_free_index[nb]] <= out_present[nb] ? out_way[nb] : eop_way[nb];
              if (out_present[nb]) begin
                here_reg[nb][take_index[nb]] <= 1'b0;
                if (eop_kind[nb] == EOP_EXTRACT) begin
                  rsv_reg[nb][take_index[nb]] <= 1'b1;
                  rsv_way_reg[nb][take_index[nb]] <= out_way[nb];
                end
              end
            end

            default: begin
            end
          endcase

          // The carried line is placed or evicted
          if (carried[nb] && eop_kind[nb] != EOP_EVICT) begin
            rsv_reg[nb][take_index[nb]] <= 1'b0;
            if (place_ok[nb]) begin
              here_reg[nb][take_index[nb]] <= 1'b1;
              page_reg[nb][take_index[nb]] <= carried_line[nb][INDEX_W];
              way_reg[nb][take_index[nb]] <= place_way[nb];
            end
          end
        end

        // The second port's install comes after the first port's operation
        if (take2[nb] && !take2_retry[nb] && carried2[nb]) begin
          rsv_reg[nb][take2_index[nb]] <= 1'b0;
          if (place2_ok[nb]) begin
            here_reg[nb][take2_index[nb]] <= 1'b1;
            page_reg[nb][take2_index[nb]] <= carried2_line[nb][INDEX_W];
            way_reg[nb][take2_index[nb]] <= eop2_way[nb];
          end
        end

        // Demand
        if (demand[nb]) begin
          if (here_reg[nb][demand_at[nb]]) begin
            here_reg[nb][demand_at[nb]] <= 1'b0;
          end else begin
            here_reg[nb][demand_at[nb]] <= 1'b1;
            page_reg[nb][demand_at[nb]] <= nb[0];
            way_reg[nb][demand_at[nb]] <= demand_way[nb*WAY_W+:WAY_W];
          end
        end
      end

      flight_reg <= flight_next;
      installed_reg <= installed_reg | placed_lines;
    end
  end

  // Lines taken out and put back in this cycle
  integer fb;

  always @(*) begin
    flight_next  = flight_reg;
    placed_lines = {LINES{1'b0}};
    for (fb = 0; fb < 2; fb = fb + 1) begin
      if (take[fb] && !take_retry[fb]) begin
        if (carried[fb]) begin
          flight_next[carried_line[fb]] = 1'b0;
          if (eop_kind[fb] != EOP_EVICT && place_ok[fb]) begin
            placed_lines[carried_line[fb]] = 1'b1;
          end
        end
        if ((eop_kind[fb] == EOP_EXTRACT || eop_kind[fb] == EOP_EXCHANGE) && out_present[fb]) begin
          flight_next[out_line[fb]] = 1'b1;
        end
      end
      if (take2[fb] && !take2_retry[fb] && carried2[fb]) begin
        flight_next[carried2_line[fb]] = 1'b0;
        if (place2_ok[fb]) begin
          placed_lines[carried2_line[fb]] = 1'b1;
        end
      end
    end
  end

  // Where each line is
  reg [LINES-1:0] in_frame[0:1];
  reg [LINES-1:0] left_behind;
  integer pb;
  integer pi;

  always @(*) begin
    left_behind = {LINES{1'b0}};
    for (pb = 0; pb < 2; pb = pb + 1) begin
      in_frame[pb] = {LINES{1'b0}};
      for (pi = 0; pi < LPP; pi = pi + 1) begin
        if (here_reg[pb][pi]) begin
          in_frame[pb][{page_reg[pb][pi], pi[INDEX_W-1:0]}] = 1'b1;
          if (page_reg[pb][pi] == pb[0]) begin
            left_behind[{page_reg[pb][pi], pi[INDEX_W-1:0]}] = 1'b1;
          end
        end
      end
    end
  end

  wire [LINES-1:0] two_places = (in_frame[0] & in_frame[1]) | (in_frame[0] & flight_reg)
      | (in_frame[1] & flight_reg);

  // Checks on each operation the pipelines take
  reg [1:0] bad_frame;
  reg [1:0] not_in_flight;
  reg [1:0] twice;
  reg [1:0] set_taken;
  reg [1:0] wrong_data;
  reg [1:0] wrong_set;
  reg [1:0] ports_together;
  integer kb;

  always @(*) begin
    for (kb = 0; kb < 2; kb = kb + 1) begin
      bad_frame[kb] = eop_valid[kb] && eop_kind[kb] != EOP_TRK_RESERVE
          && eop_kind[kb] != EOP_TRK_RELEASE && eop_kind[kb] != EOP_REPLAY
          && (eop_cpn[kb] != frame_of(kb[0]) || eop_set[kb][SET_W-1:INDEX_W] != 0);
      bad_frame[kb] = bad_frame[kb] || (eop2_valid[kb]
          && (eop2_cpn[kb] != frame_of(kb[0]) || eop2_set[kb][SET_W-1:INDEX_W] != 0));
      not_in_flight[kb] = take[kb] && carried[kb] && !flight_reg[carried_line[kb]]
          || take2[kb] && carried2[kb] && !flight_reg[carried2_line[kb]];
      twice[kb] = take[kb] && carried[kb] && installed_reg[carried_line[kb]]
          || take2[kb] && carried2[kb] && (installed_reg[carried2_line[kb]]
                                          || take[kb] && carried[kb]
                                             && carried_line[kb] == carried2_line[kb]);
      set_taken[kb] = take[kb] && !take_retry[kb] && carried[kb] && eop_kind[kb] == EOP_INSTALL
          && place_ok[kb] && here_reg[kb][take_index[kb]]
          || take2[kb] && !take2_retry[kb] && carried2[kb] && place2_ok[kb]
             && here_reg[kb][take2_index[kb]];
      wrong_data[kb] = take[kb] && carried[kb]
          && eop_line[kb][INDEX_W+1:0] != {1'b1, carried_line[kb]}
          || take2[kb] && carried2[kb] && eop2_line[kb][INDEX_W+1:0] != {1'b1, carried2_line[kb]};
      wrong_set[kb] = take[kb] && carried[kb]
          && (carried_line[kb][INDEX_W-1:0] != take_index[kb]
              || (eop_kind[kb] == EOP_EXCHANGE ? eop_install_addr[kb] : eop_addr[kb])
                 >> (INDEX_W + 1) != 0)
          || take2[kb] && carried2[kb]
             && (carried2_line[kb][INDEX_W-1:0] != take2_index[kb]
                 || eop2_addr[kb] >> (INDEX_W + 1) != 0);
      // The model applies the two operations of a cycle one after the
      // other, which is exact only when they are in different sets
      ports_together[kb] = take[kb] && set_op[kb] && take2[kb] && take_index[kb] == take2_index[kb];
    end
  end

  // Properties, left out of the reach tasks so that only the reach point
  // can fail there
`ifndef ZL2_XFER_REACH
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      one_place : assert (two_places == {LINES{1'b0}});
      install_in_flight : assert (not_in_flight == 2'b00);
      install_once : assert (twice == 2'b00);
      one_line_per_set : assert (set_taken == 2'b00);
      data_with_line : assert (wrong_data == 2'b00 && wrong_set == 2'b00);
      own_frame : assert (bad_frame == 2'b00);
      ports_apart : assert (ports_together == 2'b00);
      done_nothing_in_flight : assert (!swap_done_reg || flight_reg == {LINES{1'b0}});
      done_pages_moved : assert (!swap_done_reg || left_behind == {LINES{1'b0}});
    end
  end
`endif

  // The time bound is a task of its own, because a counter slows the other
  // proofs down
`ifdef ZL2_XFER_BOUND
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      swap_in_bound : assert (swap_done_reg || swap_cycles_reg < SWAP_BOUND[COUNT_W-1:0]);
    end
  end
`endif

  // Reachability: a whole swap, a swap into an empty frame, a carried line
  // evicted, an exchange, a line filled after the scan, back-pressure on
  // the MIG lane, both ports issuing with a line on the second, and an
  // install answered on the second channel
  wire reach_swap = swap_done_reg && empty == 2'b00 && start_here != {2 * LPP{1'b0}};
  wire reach_empty = swap_done_reg && empty != 2'b00;
  wire reach_evict = take != 2'b00 && take_retry == 2'b00 && carried != 2'b00
      && (eop_kind[0] == EOP_EVICT || eop_kind[1] == EOP_EVICT
          || (!place_ok[0] && carried[0]) || (!place_ok[1] && carried[1]));
  wire reach_exchange = take[0] && eop_kind[0] == EOP_EXCHANGE && out_present[0] && carried[0];
  wire reach_late = demand[0] && !here_reg[0][demand_at[0]] && step_reg[0] >= STEP_RESERVE;
  wire reach_backpressure = mig_valid[0] && !mig_ready[0] && lane_full_reg[0][1];
  wire reach_second = take[0] && take2[0] && carried2[0] && !take2_retry[0];
  wire reach_answer2 = rsp2_valid[0] && !rsp2_retry[0];

  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      swap_finished : cover (reach_swap);
      swap_into_empty : cover (reach_empty);
      carried_evicted : cover (reach_evict);
      exchanged : cover (reach_exchange);
      late_fill : cover (reach_late);
      lane_backpressure : cover (reach_backpressure);
      both_ports : cover (reach_second);
      second_answer : cover (reach_answer2);
    end
  end

  // For the swap task and the whole-swap reach tasks every delay is held at
  // its least. This only narrows the harness, so a trace found here is one
  // of the full harness too.
`ifdef ZL2_XFER_QUICK
  always @(*) begin
    assume (cmd_go == 2'b11);
    assume (eop_ready_free == 2'b11);
    assume (retry_free == 2'b00);
    assume (busy_free == 2'b00);
    assume (lane_ready_free == 2'b11);
    assume (lane_deliver_free == 2'b11);
    assume (demand_valid == 2'b00);
    assume (eop2_ready_free == 2'b11);
    assume (retry2_free == 2'b00);
  end
`endif

  // Narrowings for the quick bound, the swap task and the whole-swap reach
  // tasks. A fixed start has full frames with line i in way i, bank 0
  // initiating, and reservations in way 8 + i (12 + i over an earlier one).
  // Ordered answers take the oldest operation first. The schedule also
  // answers as early as it may and frees no way outside a reservation.
`ifdef ZL2_XFER_FIXED
  integer ew;

  always @(*) begin
    assume (initiator == 1'b0);
    for (ew = 0; ew < 2 * LPP; ew = ew + 1) begin
      assume (start_way[ew*WAY_W+:WAY_W] == ew % LPP);
    end
    assume (start_here == {2 * LPP{1'b1}});
`ifdef ZL2_XFER_EMPTY
    assume (empty == 2'b10);
`else
    assume (empty == 2'b00);
`endif
    for (ew = 0; ew < 2; ew = ew + 1) begin
      assume (reserve_way_free[ew*WAY_W+:WAY_W] == {1'b1,
          rsv_reg[ew][take_index[ew]] && rsv_way_reg[ew][take_index[ew]][WAY_W-1],
          {(WAY_W - 2 - INDEX_W) {1'b0}}, take_index[ew]});
    end
  end
`endif

`ifdef ZL2_XFER_ORDERED
  reg [1:0] ready_slot;
  reg [1:0] oldest_slot[0:1];
  reg [AGE_W-1:0] oldest_age[0:1];
  reg [1:0] ready2_slot;
  reg [1:0] oldest2_slot[0:1];
  reg [AGE_W-1:0] oldest2_age[0:1];
  integer eb;
  integer es;

  // The second channel takes the oldest install that the first leaves
  always @(*) begin
    for (eb = 0; eb < 2; eb = eb + 1) begin
      ready_slot[eb]  = 1'b0;
      oldest_slot[eb] = 2'd0;
      oldest_age[eb]  = {AGE_W{1'b0}};
      for (es = 0; es < ANSWER_SLOTS; es = es + 1) begin
        if (slot_full_reg[eb][es] && slot_age_reg[eb][es] >= ANSWER_MIN[AGE_W-1:0]
            && slot_age_reg[eb][es] >= oldest_age[eb]) begin
          ready_slot[eb]  = 1'b1;
          oldest_slot[eb] = es[1:0];
          oldest_age[eb]  = slot_age_reg[eb][es];
        end
      end
      ready2_slot[eb]  = 1'b0;
      oldest2_slot[eb] = 2'd0;
      oldest2_age[eb]  = {AGE_W{1'b0}};
      for (es = 0; es < ANSWER_SLOTS; es = es + 1) begin
        if (slot_full_reg[eb][es] && slot_age_reg[eb][es] >= ANSWER_MIN[AGE_W-1:0]
            && slot_kind_reg[eb][es] == EOP_INSTALL
            && !(ready_slot[eb] && oldest_slot[eb] == es[1:0])
            && slot_age_reg[eb][es] >= oldest2_age[eb]) begin
          ready2_slot[eb]  = 1'b1;
          oldest2_slot[eb] = es[1:0];
          oldest2_age[eb]  = slot_age_reg[eb][es];
        end
      end
    end
  end

  always @(*) begin
    for (eb = 0; eb < 2; eb = eb + 1) begin
      assume (slot_pick[eb] == oldest_slot[eb]);
      assume (slot_pick2[eb] == oldest2_slot[eb]);
      if (answer2_free[eb]) assume (ready2_slot[eb]);
`ifdef ZL2_XFER_SCHEDULE
      assume (answer_free[eb] == ready_slot[eb]);
      assume (answer2_free[eb] == ready2_slot[eb]);
`endif
    end
`ifdef ZL2_XFER_SCHEDULE
    assume (way_free == 2'b00);
    assume (way2_free == 2'b00);
`endif
  end
`endif

  // One of the points above as a failing assertion, for the reach tasks,
  // because abc bmc3 finds a deep trace far sooner than a cover search
`ifdef ZL2_XFER_REACH
  localparam REACH_POINT = `ZL2_XFER_REACH;
  wire reach_point = REACH_POINT == 1 ? reach_swap : REACH_POINT == 2 ? reach_empty
      : REACH_POINT == 3 ? reach_evict : REACH_POINT == 4 ? reach_exchange
      : REACH_POINT == 5 ? reach_backpressure : REACH_POINT == 6 ? reach_late
      : REACH_POINT == 7 ? reach_second : reach_answer2;

  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      reach_failed : assert (!reach_point);
    end
  end
`endif

`ifdef ZL2_XFER_INDUCT
`include "zl2_mig_xfer_invariants.vh"
`endif

endmodule
