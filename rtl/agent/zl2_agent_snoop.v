// Snoops of one cluster. Each bank has one arrival slot, matching its single
// SNP credit. A snoop moves from its slot to the snp channel only when one of
// the 16 answer trackers is free, and m_snp_id names that tracker, because
// the bank gets its credit back as soon as the cluster takes the snoop and
// may send the next one before the first is answered.
module zl2_agent_snoop #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    cluster_id,
    init_done,
    snoop_valid,
    snoop_bank,
    snoop_op,
    snoop_core,
    snoop_txn,
    snoop_addr,
    snoop_cpn,
    m_snp_valid,
    m_snp_ready,
    m_snp_core,
    m_snp_op,
    m_snp_id,
    m_snp_addr,
    s_srsp_valid,
    s_srsp_ready,
    s_srsp_core,
    s_srsp_id,
    data_tracker,
    data_dst,
    data_core,
    data_txn,
    data_addr,
    data_cpn,
    data_done,
    offer_valid,
    offer_take,
    offer_flit,
    slot_overflow,
    answer_unexpected
);

  `include "zl2_defs.vh"

  localparam PORTS = 2;
  localparam TRACKERS = 16;
  localparam TRACKER_W = 4;
  localparam SNP_ID_W = 8;
  localparam OFFERS = NUM_BANKS + TRACKERS;

  // Tracker states
  localparam TS_W = 2;
  localparam [TS_W-1:0] TS_FREE = 2'd0;
  localparam [TS_W-1:0] TS_OUT = 2'd1;
  localparam [TS_W-1:0] TS_WAIT = 2'd2;
  localparam [TS_W-1:0] TS_ACK = 2'd3;

  input clk;
  input rst_n;
  input [CLUSTER_W-1:0] cluster_id;
  input init_done;

  // Snoops from the ring, one per ejection port
  input [PORTS-1:0] snoop_valid;
  input [PORTS*BANK_W-1:0] snoop_bank;
  input [PORTS-1:0] snoop_op;
  input [PORTS*CORE_W-1:0] snoop_core;
  input [PORTS*TXN_W-1:0] snoop_txn;
  input [PORTS*LINE_ADDR_W-1:0] snoop_addr;
  input [PORTS*CPN_W-1:0] snoop_cpn;

  output m_snp_valid;
  input m_snp_ready;
  output m_snp_core;
  output m_snp_op;
  output [SNP_ID_W-1:0] m_snp_id;
  output [PA_W-1:0] m_snp_addr;

  input s_srsp_valid;
  output s_srsp_ready;
  input s_srsp_core;
  input [SNP_ID_W-1:0] s_srsp_id;

  // Dirty snoop data
  input [TRACKER_W-1:0] data_tracker;
  output [EP_W-1:0] data_dst;
  output [CORE_W-1:0] data_core;
  output [TXN_W-1:0] data_txn;
  output [LINE_ADDR_W-1:0] data_addr;
  output [CPN_W-1:0] data_cpn;
  input data_done;

  // SNP_ACK and SNP credits offered to the RSP lane
  output offer_valid;
  input offer_take;
  output [CF_W-1:0] offer_flit;

  // Seen by the bound checker
  output slot_overflow;
  output answer_unexpected;


  wire [EP_W-1:0] agent_endpoint = agent_ep(widen_cluster(cluster_id));

  // Arrival slots
  reg [NUM_BANKS-1:0] slot_valid_reg;
  reg [NUM_BANKS-1:0] slot_op_reg;
  reg [CORE_W-1:0] slot_core_reg[0:NUM_BANKS-1];
  reg [TXN_W-1:0] slot_txn_reg[0:NUM_BANKS-1];
  reg [LINE_ADDR_W-1:0] slot_addr_reg[0:NUM_BANKS-1];
  reg [CPN_W-1:0] slot_cpn_reg[0:NUM_BANKS-1];

  // Answer trackers
  reg [TS_W-1:0] tracker_state_reg[0:TRACKERS-1];
  reg [TS_W-1:0] tracker_state_next[0:TRACKERS-1];
  reg [BANK_W-1:0] tracker_bank_reg[0:TRACKERS-1];
  reg [CORE_W-1:0] tracker_core_reg[0:TRACKERS-1];
  reg [TXN_W-1:0] tracker_txn_reg[0:TRACKERS-1];
  reg [LINE_ADDR_W-1:0] tracker_addr_reg[0:TRACKERS-1];
  reg [CPN_W-1:0] tracker_cpn_reg[0:TRACKERS-1];

  // Credits owed to banks
  reg [NUM_BANKS-1:0] credit_owed_reg;

  // Free tracker, lowest first
  reg tracker_free;
  reg [TRACKER_W-1:0] tracker_free_index;

  always @(*) begin : p_free_tracker
    integer tracker;

    tracker_free = 1'b0;
    tracker_free_index = {TRACKER_W{1'b0}};
    for (tracker = TRACKERS - 1; tracker >= 0; tracker = tracker - 1) begin
      if (tracker_state_reg[tracker] == TS_FREE) begin
        tracker_free = 1'b1;
        tracker_free_index = tracker[TRACKER_W-1:0];
      end
    end
  end

  // Slot to snp channel
  reg snp_valid_reg;
  reg [TRACKER_W-1:0] snp_tracker_reg;
  reg snp_op_reg;
  wire snp_taken = snp_valid_reg && m_snp_ready;
  wire [NUM_BANKS-1:0] slot_grant;
  wire snp_load = (!snp_valid_reg || m_snp_ready) && tracker_free && |slot_valid_reg;
  reg [BANK_W-1:0] slot_pick;

  zl2_rr_arb #(
      .N(NUM_BANKS)
  ) u_slot_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(slot_valid_reg),
      .accept(snp_load),
      .grant(slot_grant)
  );

  always @(*) begin : p_slot_pick
    integer bank;

    slot_pick = {BANK_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (slot_grant[bank]) begin
        slot_pick = slot_pick | bank[BANK_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_reg <= 1'b0;
    end else if (snp_load) begin
      snp_valid_reg <= 1'b1;
    end else if (m_snp_ready) begin
      snp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (snp_load) begin
      snp_tracker_reg <= tracker_free_index;
      snp_op_reg <= slot_op_reg[slot_pick];
    end
  end

  assign m_snp_valid = snp_valid_reg;
  assign m_snp_core = tracker_core_reg[snp_tracker_reg][0];
  assign m_snp_op = snp_op_reg;
  assign m_snp_id = {{(SNP_ID_W - TRACKER_W) {1'b0}}, snp_tracker_reg};
  assign m_snp_addr = {tracker_addr_reg[snp_tracker_reg], {LINE_OFFSET_W{1'b0}}};

  // Slot occupancy
  reg [NUM_BANKS-1:0] slot_valid_next;
  reg slot_over;

  always @(*) begin : p_slot_valid
    integer port;

    slot_valid_next = slot_valid_reg;
    slot_over = 1'b0;
    if (snp_load) begin
      slot_valid_next[slot_pick] = 1'b0;
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      if (snoop_valid[port]) begin
        if (slot_valid_next[snoop_bank[port*BANK_W+:BANK_W]]) begin
          slot_over = 1'b1;
        end
        slot_valid_next[snoop_bank[port*BANK_W+:BANK_W]] = 1'b1;
      end
    end
  end

  assign slot_overflow = slot_over;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {NUM_BANKS{1'b0}};
    end else begin
      slot_valid_reg <= slot_valid_next;
    end
  end

  always @(posedge clk) begin : p_slot_fields
    integer port;

    for (port = 0; port < PORTS; port = port + 1) begin
      if (snoop_valid[port]) begin
        slot_op_reg[snoop_bank[port*BANK_W+:BANK_W]] <= snoop_op[port];
        slot_core_reg[snoop_bank[port*BANK_W+:BANK_W]] <= snoop_core[port*CORE_W+:CORE_W];
        slot_txn_reg[snoop_bank[port*BANK_W+:BANK_W]] <= snoop_txn[port*TXN_W+:TXN_W];
        slot_addr_reg[snoop_bank[port*BANK_W+:BANK_W]] <= snoop_addr[port*LINE_ADDR_W+:LINE_ADDR_W];
        slot_cpn_reg[snoop_bank[port*BANK_W+:BANK_W]] <= snoop_cpn[port*CPN_W+:CPN_W];
      end
    end
  end

  // Clean answers
  wire [TRACKER_W-1:0] srsp_tracker = s_srsp_id[TRACKER_W-1:0];
  wire srsp_take = s_srsp_valid && s_srsp_ready;

  assign s_srsp_ready = init_done;

  // RSP offers: credits owed, then acks, round robin over both
  reg [OFFERS-1:0] offer_request;
  wire [OFFERS-1:0] offer_grant;
  reg offer_is_ack;
  reg [BANK_W-1:0] offer_bank;
  reg [TRACKER_W-1:0] offer_tracker;

  always @(*) begin : p_offer_request
    integer tracker;

    offer_request[NUM_BANKS-1:0] = credit_owed_reg;
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      offer_request[NUM_BANKS+tracker] = tracker_state_reg[tracker] == TS_ACK;
    end
  end

  zl2_rr_arb #(
      .N(OFFERS)
  ) u_offer_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(offer_request),
      .accept(offer_take),
      .grant(offer_grant)
  );

  always @(*) begin : p_offer_fields
    integer bank;
    integer tracker;

    offer_is_ack = |offer_grant[OFFERS-1:NUM_BANKS];
    offer_bank = {BANK_W{1'b0}};
    offer_tracker = {TRACKER_W{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      if (offer_grant[bank]) begin
        offer_bank = offer_bank | bank[BANK_W-1:0];
      end
    end
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      if (offer_grant[NUM_BANKS+tracker]) begin
        offer_tracker = offer_tracker | tracker[TRACKER_W-1:0];
      end
    end
  end

  wire [BANK_W-1:0] offer_dst_bank = offer_is_ack ? tracker_bank_reg[offer_tracker] : offer_bank;
  wire [STOP_W-1:0] offer_dst_wide = {{(STOP_W - BANK_W) {1'b0}}, offer_dst_bank};

  assign offer_valid = |offer_request;
  assign offer_flit = {
    LANE_RSP,
    bank_ep(offer_dst_wide),
    agent_endpoint,
    offer_is_ack ? OP_SNP_ACK : OP_CREDIT,
    offer_is_ack ? tracker_core_reg[offer_tracker] : {CORE_W{1'b0}},
    offer_is_ack ? tracker_txn_reg[offer_tracker] : {TXN_W{1'b0}},
    offer_is_ack ? tracker_addr_reg[offer_tracker] : {LINE_ADDR_W{1'b0}},
    offer_is_ack ? tracker_cpn_reg[offer_tracker] : {CPN_W{1'b0}},
    offer_is_ack ? {CTRL_AUX_W{1'b0}} : {{(CTRL_AUX_W - CREDIT_CLASS_W) {1'b0}}, CREDIT_SNP}
  };

  // Dirty data fields
  wire [STOP_W-1:0] data_bank_wide = {{(STOP_W - BANK_W) {1'b0}}, tracker_bank_reg[data_tracker]};

  assign data_dst  = bank_ep(data_bank_wide);
  assign data_core = tracker_core_reg[data_tracker];
  assign data_txn  = tracker_txn_reg[data_tracker];
  assign data_addr = tracker_addr_reg[data_tracker];
  assign data_cpn  = tracker_cpn_reg[data_tracker];

  // Tracker states
  reg answer_bad;

  always @(*) begin : p_tracker_next
    integer tracker;

    answer_bad = 1'b0;
    for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
      tracker_state_next[tracker] = tracker_state_reg[tracker];
      case (tracker_state_reg[tracker])
        TS_FREE: begin
          if (snp_load && tracker_free_index == tracker[TRACKER_W-1:0]) begin
            tracker_state_next[tracker] = TS_OUT;
          end
        end
        TS_OUT: begin
          if (snp_taken && snp_tracker_reg == tracker[TRACKER_W-1:0]) begin
            tracker_state_next[tracker] = TS_WAIT;
          end
        end
        TS_WAIT: begin
          if (srsp_take && srsp_tracker == tracker[TRACKER_W-1:0]) begin
            tracker_state_next[tracker] = TS_ACK;
          end else if (data_done && data_tracker == tracker[TRACKER_W-1:0]) begin
            tracker_state_next[tracker] = TS_FREE;
          end
        end
        default: begin
          if (offer_take && offer_grant[NUM_BANKS+tracker]) begin
            tracker_state_next[tracker] = TS_FREE;
          end
        end
      endcase
    end
    if (srsp_take && (tracker_state_reg[srsp_tracker] != TS_WAIT ||
        s_srsp_id[SNP_ID_W-1:TRACKER_W] != {(SNP_ID_W - TRACKER_W) {1'b0}} ||
        tracker_core_reg[srsp_tracker][0] != s_srsp_core)) begin
      answer_bad = 1'b1;
    end
    if (data_done && tracker_state_reg[data_tracker] != TS_WAIT) begin
      answer_bad = 1'b1;
    end
  end

  assign answer_unexpected = answer_bad;

  reg [NUM_BANKS-1:0] credit_owed_next;

  always @(*) begin
    credit_owed_next = credit_owed_reg;
    if (offer_take && !offer_is_ack) begin
      credit_owed_next[offer_bank] = 1'b0;
    end
    if (snp_taken) begin
      credit_owed_next[tracker_bank_reg[snp_tracker_reg]] = 1'b1;
    end
  end

  always @(posedge clk) begin : p_tracker_state
    integer tracker;

    if (!rst_n) begin
      credit_owed_reg <= {NUM_BANKS{1'b0}};
      for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
        tracker_state_reg[tracker] <= TS_FREE;
      end
    end else begin
      credit_owed_reg <= credit_owed_next;
      for (tracker = 0; tracker < TRACKERS; tracker = tracker + 1) begin
        tracker_state_reg[tracker] <= tracker_state_next[tracker];
      end
    end
  end

  always @(posedge clk) begin
    if (snp_load) begin
      tracker_bank_reg[tracker_free_index] <= slot_pick;
      tracker_core_reg[tracker_free_index] <= slot_core_reg[slot_pick];
      tracker_txn_reg[tracker_free_index]  <= slot_txn_reg[slot_pick];
      tracker_addr_reg[tracker_free_index] <= slot_addr_reg[slot_pick];
      tracker_cpn_reg[tracker_free_index]  <= slot_cpn_reg[slot_pick];
    end
  end

endmodule
