// Outstanding-request table of one cluster, 16 entries per core indexed by
// {core, id}, with the REQ credits and the REQ injection register. A request
// that finds no older request ready and a credit for its bank goes straight
// to the injection register in the cycle it is accepted; otherwise it waits
// in its entry and a round-robin pick among ready entries and remap lookups
// sends it later. The entry then follows the answers of the bank until the
// cluster has its data or response and the completion ack is sent.
module zl2_agent_table #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter LOOKUP_SLOTS = 4
) (
    clk,
    rst_n,
    cluster_id,
    init_done,
    s_req_valid,
    s_req_ready,
    s_req_core,
    s_req_op,
    s_req_id,
    request_line,
    request_cpn,
    m_rsp_valid,
    m_rsp_ready,
    m_rsp_core,
    m_rsp_id,
    m_rsp_op,
    m_rsp_err,
    event_valid,
    event_op,
    event_entry,
    event_src,
    event_err,
    data_valid,
    data_entry,
    data_src,
    data_done,
    data_done_entry,
    writeback_entry,
    writeback_dst,
    writeback_addr,
    writeback_cpn,
    writeback_done,
    request_hold,
    relookup_valid,
    relookup_ready,
    relookup_core,
    relookup_page,
    relookup_cpn,
    lookup_pending,
    lookup_page,
    lookup_core,
    lookup_issued,
    credit_valid,
    credit_bank,
    m_ring_req_valid,
    m_ring_req_ready,
    m_ring_req_flit,
    ack_valid,
    ack_take,
    ack_flit,
    allocate_valid,
    allocate_entry,
    event_unexpected,
    data_unexpected,
    writeback_unexpected,
    credit_overflow
);

  `include "zl2_defs.vh"

  localparam CORES = 2;
  localparam ENTRIES = CORES * CORE_OUTSTANDING;
  localparam ENTRY_W = 5;
  localparam ID_W = 4;
  localparam PORTS = 2;
  localparam REQUESTERS = ENTRIES + LOOKUP_SLOTS;
  localparam CREDIT_W = 2;
  localparam BACKOFF_W = 5;
  localparam LEVEL_W = 2;
  localparam [LEVEL_W-1:0] LEVEL_MAX = 2'd2;
  localparam [BACKOFF_W-1:0] BACKOFF_BASE = 5'd4;
  localparam [CREDIT_W-1:0] CREDITS_FULL = CREDITS_AGENT_BANK;
  localparam [TXN_W-1:0] TXN_LOOKUP = 8'h80;

  // Entry states
  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_ISSUE = 4'd1;
  localparam [ST_W-1:0] ST_SENT = 4'd2;
  localparam [ST_W-1:0] ST_BACKOFF = 4'd3;
  localparam [ST_W-1:0] ST_RELOOKUP = 4'd4;
  localparam [ST_W-1:0] ST_RSP = 4'd5;
  localparam [ST_W-1:0] ST_RSP_OUT = 4'd6;
  localparam [ST_W-1:0] ST_WB_DATA = 4'd7;
  localparam [ST_W-1:0] ST_ACK = 4'd8;

  // Cluster response codes
  localparam [1:0] RSP_GRANT = 2'd0;
  localparam [1:0] RSP_WB_GO = 2'd1;
  localparam [1:0] RSP_WB_ACK = 2'd2;

  localparam [1:0] REQ_OP_WRITEBACK = 2'd3;
  localparam [1:0] REQ_OP_UPGRADE = 2'd2;

  input clk;
  input rst_n;
  input [CLUSTER_W-1:0] cluster_id;
  input init_done;

  // Cluster requests
  input s_req_valid;
  output s_req_ready;
  input s_req_core;
  input [1:0] s_req_op;
  input [ID_W-1:0] s_req_id;
  input [LINE_ADDR_W-1:0] request_line;
  input [CPN_W-1:0] request_cpn;

  // Cluster responses
  output m_rsp_valid;
  input m_rsp_ready;
  output m_rsp_core;
  output [ID_W-1:0] m_rsp_id;
  output [1:0] m_rsp_op;
  output m_rsp_err;

  // Control answers from the ring, one per ejection port
  input [PORTS-1:0] event_valid;
  input [PORTS*OP_W-1:0] event_op;
  input [PORTS*ENTRY_W-1:0] event_entry;
  input [PORTS*EP_W-1:0] event_src;
  input [PORTS-1:0] event_err;

  // Read data arrivals and completions
  input [PORTS-1:0] data_valid;
  input [PORTS*ENTRY_W-1:0] data_entry;
  input [PORTS*EP_W-1:0] data_src;
  input data_done;
  input [ENTRY_W-1:0] data_done_entry;

  // Writeback data
  input [ENTRY_W-1:0] writeback_entry;
  output [EP_W-1:0] writeback_dst;
  output [LINE_ADDR_W-1:0] writeback_addr;
  output [CPN_W-1:0] writeback_cpn;
  input writeback_done;

  // Remap cache probe for retries, and requests held off the cache
  input request_hold;
  output relookup_valid;
  input relookup_ready;
  output relookup_core;
  output [PAGE_W-1:0] relookup_page;
  input [CPN_W-1:0] relookup_cpn;

  // Remap lookups waiting for the REQ lane
  input [LOOKUP_SLOTS-1:0] lookup_pending;
  input [LOOKUP_SLOTS*PAGE_W-1:0] lookup_page;
  input [LOOKUP_SLOTS-1:0] lookup_core;
  output [LOOKUP_SLOTS-1:0] lookup_issued;

  // Credit returns
  input [PORTS-1:0] credit_valid;
  input [PORTS*BANK_W-1:0] credit_bank;

  // REQ injection
  output m_ring_req_valid;
  input m_ring_req_ready;
  output [CF_W-1:0] m_ring_req_flit;

  // Completion acks offered to the RSP lane
  output ack_valid;
  input ack_take;
  output [CF_W-1:0] ack_flit;

  output allocate_valid;
  output [ENTRY_W-1:0] allocate_entry;

  // Seen by the bound checker
  output [PORTS-1:0] event_unexpected;
  output [PORTS-1:0] data_unexpected;
  output writeback_unexpected;
  output credit_overflow;


  reg [ST_W-1:0] state_reg[0:ENTRIES-1];
  reg [ST_W-1:0] state_next[0:ENTRIES-1];
  reg [1:0] op_reg[0:ENTRIES-1];
  reg [LINE_ADDR_W-1:0] addr_reg[0:ENTRIES-1];
  reg [CPN_W-1:0] cpn_reg[0:ENTRIES-1];
  reg [EP_W-1:0] responder_reg[0:ENTRIES-1];
  reg [1:0] rsp_op_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] rsp_err_reg;
  reg [BACKOFF_W-1:0] backoff_reg[0:ENTRIES-1];
  reg [LEVEL_W-1:0] level_reg[0:ENTRIES-1];
  reg [CREDIT_W-1:0] credit_reg[0:NUM_BANKS-1];
  reg [CREDIT_W-1:0] credit_next[0:NUM_BANKS-1];

  wire [STOP_W-1:0] cluster_num = widen_cluster(cluster_id);
  wire [CORE_W-1:0] core_base = {cluster_num[CORE_W-2:0], 1'b0};
  wire [EP_W-1:0] agent_endpoint = agent_ep(cluster_num);

  // Request intake
  wire [ENTRY_W-1:0] request_entry = {s_req_core, s_req_id};
  wire [BANK_W-1:0] request_bank = request_cpn[BANK_W-1:0];
  wire request_take = s_req_valid && s_req_ready;

  assign s_req_ready = init_done && !request_hold && state_reg[request_entry] == ST_IDLE;
  assign allocate_valid = request_take;
  assign allocate_entry = request_entry;

  // Credits available per bank
  reg [NUM_BANKS-1:0] credit_ok;

  always @(*) begin : p_credit_ok
    integer bank;

    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      credit_ok[bank] = credit_reg[bank] != {CREDIT_W{1'b0}};
    end
  end

  // Issue candidates: table entries, then remap lookups
  reg [REQUESTERS-1:0] issue_waiting;
  reg [REQUESTERS-1:0] issue_credit;

  always @(*) begin : p_issue_candidates
    integer entry;
    integer slot;

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      issue_waiting[entry] = state_reg[entry] == ST_ISSUE;
      issue_credit[entry]  = credit_ok[cpn_reg[entry][BANK_W-1:0]];
    end
    for (slot = 0; slot < LOOKUP_SLOTS; slot = slot + 1) begin
      issue_waiting[ENTRIES+slot] = lookup_pending[slot];
      issue_credit[ENTRIES+slot]  = credit_ok[lookup_page[slot*PAGE_W+:BANK_W]];
    end
  end

  // Oldest first. Row i of the age matrix marks the requesters that were
  // already waiting when i started to wait, and requesters that start in one
  // cycle are ordered by index. A requester joins the pick in its second
  // waiting cycle, once its row is written.
  reg [REQUESTERS-1:0] waited_reg;
  reg [REQUESTERS-1:0] older_reg[0:REQUESTERS-1];
  reg relookup_valid_reg;
  reg [ENTRY_W-1:0] relookup_entry_reg;
  reg [REQUESTERS-1:0] relookup_waiting;

  always @(*) begin : p_relookup_waiting
    integer requester;

    for (requester = 0; requester < REQUESTERS; requester = requester + 1) begin
      relookup_waiting[requester] = relookup_valid_reg && requester < ENTRIES &&
          relookup_entry_reg == requester[ENTRY_W-1:0];
    end
  end

  wire [REQUESTERS-1:0] issue_entering = issue_waiting & ~waited_reg;
  wire [REQUESTERS-1:0] issue_request = issue_waiting & waited_reg & issue_credit & ~relookup_waiting;
  reg [REQUESTERS-1:0] issue_grant;

  always @(*) begin : p_issue_grant
    integer requester;

    for (requester = 0; requester < REQUESTERS; requester = requester + 1) begin
      issue_grant[requester] = issue_request[requester] &&
          !(|(issue_request & older_reg[requester]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waited_reg <= {REQUESTERS{1'b0}};
    end else begin
      waited_reg <= issue_waiting;
    end
  end

  always @(posedge clk) begin : p_age
    integer requester;

    for (requester = 0; requester < REQUESTERS; requester = requester + 1) begin
      if (issue_entering[requester]) begin
        older_reg[requester] <= waited_reg | (issue_entering & ~({REQUESTERS{1'b1}} << requester));
      end else begin
        older_reg[requester] <= older_reg[requester] & ~issue_entering;
      end
    end
  end

  reg req_valid_reg;
  reg [CF_W-1:0] req_flit_reg;
  wire req_free = !req_valid_reg || m_ring_req_ready;
  wire issue_pick = req_free && |issue_request;
  wire issue_bypass = req_free && !(|issue_request) && request_take && credit_ok[request_bank];

  assign lookup_issued = issue_pick ? issue_grant[REQUESTERS-1:ENTRIES] : {LOOKUP_SLOTS{1'b0}};

  // Fields of the picked requester
  reg [OP_W-1:0] pick_op;
  reg [CORE_W-1:0] pick_core;
  reg [TXN_W-1:0] pick_txn;
  reg [LINE_ADDR_W-1:0] pick_addr;
  reg [CPN_W-1:0] pick_cpn;

  always @(*) begin : p_pick_fields
    integer entry;
    integer slot;

    pick_op   = {OP_W{1'b0}};
    pick_core = {CORE_W{1'b0}};
    pick_txn  = {TXN_W{1'b0}};
    pick_addr = {LINE_ADDR_W{1'b0}};
    pick_cpn  = {CPN_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (issue_grant[entry]) begin
        pick_op   = pick_op | {3'd0, op_reg[entry]};
        pick_core = pick_core | (core_base | {{(CORE_W - 1) {1'b0}}, entry[ENTRY_W-1]});
        pick_txn  = pick_txn | {4'd0, entry[ID_W-1:0]};
        pick_addr = pick_addr | addr_reg[entry];
        pick_cpn  = pick_cpn | cpn_reg[entry];
      end
    end
    for (slot = 0; slot < LOOKUP_SLOTS; slot = slot + 1) begin
      if (issue_grant[ENTRIES+slot]) begin
        pick_op   = pick_op | OP_REMAP_LOOKUP;
        pick_core = pick_core | (core_base | {{(CORE_W - 1) {1'b0}}, lookup_core[slot]});
        pick_txn  = pick_txn | (TXN_LOOKUP | slot[TXN_W-1:0]);
        pick_addr = pick_addr | {lookup_page[slot*PAGE_W+:PAGE_W], {LINE_IN_PAGE_W{1'b0}}};
        pick_cpn  = pick_cpn | {1'b0, lookup_page[slot*PAGE_W+:PAGE_W]};
      end
    end
  end

  wire [OP_W-1:0] send_op = issue_pick ? pick_op : {3'd0, s_req_op};
  wire [CORE_W-1:0] send_core = issue_pick ? pick_core : (core_base | {{(CORE_W - 1) {1'b0}}, s_req_core});
  wire [TXN_W-1:0] send_txn = issue_pick ? pick_txn : {4'd0, s_req_id};
  wire [LINE_ADDR_W-1:0] send_addr = issue_pick ? pick_addr : request_line;
  wire [CPN_W-1:0] send_cpn = issue_pick ? pick_cpn : request_cpn;
  wire [BANK_W-1:0] send_bank = send_cpn[BANK_W-1:0];
  wire send_load = issue_pick || issue_bypass;
  wire [STOP_W-1:0] send_bank_wide = {{(STOP_W - BANK_W) {1'b0}}, send_bank};

  // REQ injection register
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (send_load) begin
      req_valid_reg <= 1'b1;
    end else if (m_ring_req_ready) begin
      req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (send_load) begin
      req_flit_reg <= {
        LANE_REQ,
        bank_ep(send_bank_wide),
        agent_endpoint,
        send_op,
        send_core,
        send_txn,
        send_addr,
        send_cpn,
        {CTRL_AUX_W{1'b0}}
      };
    end
  end

  assign m_ring_req_valid = req_valid_reg;
  assign m_ring_req_flit  = req_flit_reg;

  // Credit counters. The returns of a cycle are counted for both outcomes
  // ahead of the request's bank, which comes late from the remap cache, so
  // the bank only picks one of the two counts.
  reg [CREDIT_W-1:0] credit_kept[0:NUM_BANKS-1];
  reg [CREDIT_W-1:0] credit_taken[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] over_kept;
  reg [NUM_BANKS-1:0] over_taken;
  reg [NUM_BANKS-1:0] credit_take;
  reg credit_over;

  wire bypass_ready = req_free && !(|issue_request) && request_take;
  wire [BANK_W-1:0] pick_bank = pick_cpn[BANK_W-1:0];

  always @(*) begin : p_credit_returns
    integer port;
    integer bank;

    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      credit_kept[bank] = credit_reg[bank];
      credit_taken[bank] = credit_reg[bank] - 1'b1;
      over_kept[bank] = 1'b0;
      over_taken[bank] = 1'b0;
      for (port = 0; port < PORTS; port = port + 1) begin
        if (credit_valid[port] && credit_bank[port*BANK_W+:BANK_W] == bank[BANK_W-1:0]) begin
          if (credit_kept[bank] == CREDITS_FULL) begin
            over_kept[bank] = 1'b1;
          end
          if (credit_taken[bank] == CREDITS_FULL) begin
            over_taken[bank] = 1'b1;
          end
          credit_kept[bank]  = credit_kept[bank] + 1'b1;
          credit_taken[bank] = credit_taken[bank] + 1'b1;
        end
      end
    end
  end

  always @(*) begin : p_credit_next
    integer bank;

    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      credit_take[bank] = (issue_pick && pick_bank == bank[BANK_W-1:0]) ||
          (bypass_ready && request_bank == bank[BANK_W-1:0] && credit_ok[bank]);
      credit_next[bank] = credit_take[bank] ? credit_taken[bank] : credit_kept[bank];
    end
    credit_over = |((credit_take & over_taken) | (~credit_take & over_kept));
  end

  assign credit_overflow = credit_over;

  always @(posedge clk) begin : p_credit_count
    integer bank;

    if (!rst_n) begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        credit_reg[bank] <= CREDITS_FULL;
      end
    end else begin
      for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
        credit_reg[bank] <= credit_next[bank];
      end
    end
  end

  // Retries look the page up again
  reg  [ENTRIES-1:0] relookup_request;
  wire [ENTRIES-1:0] relookup_grant;
  reg  [ENTRIES-1:0] rsp_request;
  wire [ENTRIES-1:0] rsp_grant;
  reg  [ENTRIES-1:0] ack_request;
  wire [ENTRIES-1:0] ack_grant;

  always @(*) begin : p_entry_requests
    integer entry;

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      relookup_request[entry] = state_reg[entry] == ST_RELOOKUP;
      rsp_request[entry] = state_reg[entry] == ST_RSP;
      ack_request[entry] = state_reg[entry] == ST_ACK;
    end
  end

  // A new lookup is granted once the last one has had the probe port
  wire relookup_take = !relookup_valid_reg || relookup_ready;
  wire relookup_accept = relookup_take && |relookup_request;

  zl2_rr_arb #(
      .N(ENTRIES)
  ) u_relookup_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(relookup_request),
      .accept(relookup_accept),
      .grant(relookup_grant)
  );

  reg [ENTRY_W-1:0] relookup_entry;
  reg [ENTRY_W-1:0] rsp_entry;
  reg [ENTRY_W-1:0] ack_entry;

  always @(*) begin : p_grant_index
    integer entry;

    relookup_entry = {ENTRY_W{1'b0}};
    rsp_entry = {ENTRY_W{1'b0}};
    ack_entry = {ENTRY_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (relookup_grant[entry]) begin
        relookup_entry = relookup_entry | entry[ENTRY_W-1:0];
      end
      if (rsp_grant[entry]) begin
        rsp_entry = rsp_entry | entry[ENTRY_W-1:0];
      end
      if (ack_grant[entry]) begin
        ack_entry = ack_entry | entry[ENTRY_W-1:0];
      end
    end
  end

  // The granted entry looks its page up in the next cycle, to keep the
  // arbiter out of the remap-cache path, and again while a request of its
  // core has the probe port. The entry is already in ST_ISSUE then, but
  // stays out of the pick until its CPN is written.
  always @(posedge clk) begin
    if (!rst_n) begin
      relookup_valid_reg <= 1'b0;
    end else if (relookup_take) begin
      relookup_valid_reg <= relookup_accept;
    end
    if (relookup_take) begin
      relookup_entry_reg <= relookup_entry;
    end
  end

  wire relookup_done = relookup_valid_reg && relookup_ready;

  assign relookup_valid = relookup_valid_reg;
  assign relookup_core  = relookup_entry_reg[ENTRY_W-1];
  assign relookup_page  = addr_reg[relookup_entry_reg][LINE_ADDR_W-1:LINE_IN_PAGE_W];

  // Cluster response register
  reg rsp_valid_reg;
  reg [ENTRY_W-1:0] rsp_entry_reg;
  reg [1:0] rsp_op_out_reg;
  reg rsp_err_out_reg;
  wire rsp_taken = rsp_valid_reg && m_rsp_ready;
  wire rsp_load = (!rsp_valid_reg || m_rsp_ready) && |rsp_request;

  zl2_rr_arb #(
      .N(ENTRIES)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(rsp_request),
      .accept(rsp_load),
      .grant(rsp_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else if (rsp_load) begin
      rsp_valid_reg <= 1'b1;
    end else if (m_rsp_ready) begin
      rsp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rsp_load) begin
      rsp_entry_reg   <= rsp_entry;
      rsp_op_out_reg  <= rsp_op_reg[rsp_entry];
      rsp_err_out_reg <= rsp_err_reg[rsp_entry];
    end
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_core = rsp_entry_reg[ENTRY_W-1];
  assign m_rsp_id = rsp_entry_reg[ID_W-1:0];
  assign m_rsp_op = rsp_op_out_reg;
  assign m_rsp_err = rsp_err_out_reg;

  // Completion acks
  zl2_rr_arb #(
      .N(ENTRIES)
  ) u_ack_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(ack_request),
      .accept(ack_take),
      .grant(ack_grant)
  );

  assign ack_valid = |ack_request;
  assign ack_flit = {
    LANE_RSP,
    responder_reg[ack_entry],
    agent_endpoint,
    OP_COMP_ACK,
    core_base | {{(CORE_W - 1) {1'b0}}, ack_entry[ENTRY_W-1]},
    {4'd0, ack_entry[ID_W-1:0]},
    addr_reg[ack_entry],
    cpn_reg[ack_entry],
    {CTRL_AUX_W{1'b0}}
  };

  // Writeback data fields
  assign writeback_dst = responder_reg[writeback_entry];
  assign writeback_addr = addr_reg[writeback_entry];
  assign writeback_cpn = cpn_reg[writeback_entry];

  // Entry state
  reg [PORTS-1:0] event_bad;
  reg [PORTS-1:0] data_bad;
  reg writeback_bad;
  reg [ENTRY_W-1:0] port_entry;
  reg [OP_W-1:0] port_op;
  reg [ST_W-1:0] port_state;
  reg [1:0] port_request_op;

  always @(*) begin : p_entry_next
    integer entry;
    integer port;
    // The index is read only in one branch, so give it a value on every path
    port = 0;

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      state_next[entry] = state_reg[entry];
      case (state_reg[entry])
        ST_ISSUE: begin
          if (issue_pick && issue_grant[entry]) begin
            state_next[entry] = ST_SENT;
          end
        end
        ST_BACKOFF: begin
          if (backoff_reg[entry] == {BACKOFF_W{1'b0}}) begin
            state_next[entry] = ST_RELOOKUP;
          end
        end
        ST_RELOOKUP: begin
          if (relookup_take && relookup_grant[entry]) begin
            state_next[entry] = ST_ISSUE;
          end
        end
        ST_RSP: begin
          if (rsp_load && rsp_grant[entry]) begin
            state_next[entry] = ST_RSP_OUT;
          end
        end
        ST_RSP_OUT: begin
          if (rsp_taken && rsp_entry_reg == entry[ENTRY_W-1:0]) begin
            case (rsp_op_reg[entry])
              RSP_GRANT: state_next[entry] = ST_ACK;
              RSP_WB_GO: state_next[entry] = ST_WB_DATA;
              default:   state_next[entry] = ST_IDLE;
            endcase
          end
        end
        ST_WB_DATA: begin
          if (writeback_done && writeback_entry == entry[ENTRY_W-1:0]) begin
            state_next[entry] = ST_IDLE;
          end
        end
        ST_ACK: begin
          if (ack_take && ack_grant[entry]) begin
            state_next[entry] = ST_IDLE;
          end
        end
        ST_SENT: begin
          if (data_done && data_done_entry == entry[ENTRY_W-1:0]) begin
            state_next[entry] = ST_ACK;
          end
          for (port = 0; port < PORTS; port = port + 1) begin
            if (event_valid[port] && event_entry[port*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0]) begin
              case (event_op[port*OP_W+:OP_W])
                OP_GRANT, OP_WB_GO, OP_WB_ACK: state_next[entry] = ST_RSP;
                OP_RETRY: state_next[entry] = ST_BACKOFF;
                default: state_next[entry] = state_reg[entry];
              endcase
            end
          end
        end
        default: state_next[entry] = state_reg[entry];
      endcase
      if (request_take && request_entry == entry[ENTRY_W-1:0]) begin
        state_next[entry] = issue_bypass ? ST_SENT : ST_ISSUE;
      end
    end
  end

  // Answers that match no waiting entry
  always @(*) begin : p_unexpected
    integer port;

    for (port = 0; port < PORTS; port = port + 1) begin
      port_entry = event_entry[port*ENTRY_W+:ENTRY_W];
      port_op = event_op[port*OP_W+:OP_W];
      port_state = state_reg[port_entry];
      port_request_op = op_reg[port_entry];
      event_bad[port] = 1'b0;
      if (event_valid[port]) begin
        case (port_op)
          OP_GRANT: event_bad[port] = port_state != ST_SENT || port_request_op != REQ_OP_UPGRADE;
          OP_WB_GO, OP_WB_ACK:
          event_bad[port] = port_state != ST_SENT || port_request_op != REQ_OP_WRITEBACK;
          default: event_bad[port] = port_state != ST_SENT;
        endcase
      end
      port_entry = data_entry[port*ENTRY_W+:ENTRY_W];
      data_bad[port] = data_valid[port] &&
          (state_reg[port_entry] != ST_SENT || op_reg[port_entry] == REQ_OP_WRITEBACK);
    end
    writeback_bad = writeback_done && state_reg[writeback_entry] != ST_WB_DATA;
  end

  assign event_unexpected = event_bad;
  assign data_unexpected = data_bad;
  assign writeback_unexpected = writeback_bad;

  always @(posedge clk) begin : p_entry_state
    integer entry;
    integer port;

    if (!rst_n) begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        state_reg[entry]   <= ST_IDLE;
        backoff_reg[entry] <= {BACKOFF_W{1'b0}};
        level_reg[entry]   <= {LEVEL_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        state_reg[entry] <= state_next[entry];
        if (state_reg[entry] == ST_BACKOFF && backoff_reg[entry] != {BACKOFF_W{1'b0}}) begin
          backoff_reg[entry] <= backoff_reg[entry] - 1'b1;
        end
        if (request_take && request_entry == entry[ENTRY_W-1:0]) begin
          level_reg[entry] <= {LEVEL_W{1'b0}};
        end
        for (port = 0; port < PORTS; port = port + 1) begin
          if (event_valid[port] && event_entry[port*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0] &&
              event_op[port*OP_W+:OP_W] == OP_RETRY && state_reg[entry] == ST_SENT) begin
            backoff_reg[entry] <= BACKOFF_BASE << level_reg[entry];
            if (level_reg[entry] != LEVEL_MAX) begin
              level_reg[entry] <= level_reg[entry] + 1'b1;
            end
          end
        end
      end
    end
  end

  // Entry payload
  always @(posedge clk) begin : p_entry_payload
    integer entry;
    integer port;

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (request_take && request_entry == entry[ENTRY_W-1:0]) begin
        op_reg[entry]   <= s_req_op;
        addr_reg[entry] <= request_line;
        cpn_reg[entry]  <= request_cpn;
      end
      if (relookup_done && relookup_entry_reg == entry[ENTRY_W-1:0]) begin
        cpn_reg[entry] <= relookup_cpn;
      end
      for (port = 0; port < PORTS; port = port + 1) begin
        if (event_valid[port] && event_entry[port*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0]) begin
          responder_reg[entry] <= event_src[port*EP_W+:EP_W];
          rsp_err_reg[entry]   <= event_err[port];
          case (event_op[port*OP_W+:OP_W])
            OP_WB_GO:  rsp_op_reg[entry] <= RSP_WB_GO;
            OP_WB_ACK: rsp_op_reg[entry] <= RSP_WB_ACK;
            default:   rsp_op_reg[entry] <= RSP_GRANT;
          endcase
        end
        if (data_valid[port] && data_entry[port*ENTRY_W+:ENTRY_W] == entry[ENTRY_W-1:0]) begin
          responder_reg[entry] <= data_src[port*EP_W+:EP_W];
        end
      end
    end
  end

endmodule
