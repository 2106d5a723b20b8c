// Miss status holding registers at the OS home bank.
// A MISS opens one of 16 entries, which reads memory through the bridge of
// its line, keeps the returned line, asks the forward table where the page
// lives now and sends the fill there, carrying up to MERGE_MAX merged
// requests. The entry is held, data included, until the live bank acks the
// fill, and a nack sends it back for a fresh lookup. Only one entry per OS
// line is ever open, so a line is never filled twice. MISS and MERGE enter
// through a two-entry queue, and the entries are checked against its head.
module zl2_mshr #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    // Narrowed only by the formal harness
    parameter ENTRIES = 16
) (
    clk,
    rst_n,
    bank_id,
    s_miss_valid,
    s_miss_ready,
    s_miss_flit,
    s_mem_valid,
    s_mem_flit,
    s_rsp_valid,
    s_rsp_flit,
    m_req_valid,
    m_req_ready,
    m_req_flit,
    m_rsp_valid,
    m_rsp_ready,
    m_rsp_flit,
    m_dat_valid,
    m_dat_ready,
    m_dat_flit,
    fwd_valid,
    fwd_ready,
    fwd_page,
    fwd_rsp_valid,
    fwd_rsp_cpn,
    fwd_rsp_error
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  input s_miss_valid;
  output s_miss_ready;
  // Lane, dst, src and most aux bits of the incoming flits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input [CF_W-1:0] s_miss_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  input [1:0] s_mem_valid;
  input [2*DF_W-1:0] s_mem_flit;
  input [1:0] s_rsp_valid;
  input [2*CF_W-1:0] s_rsp_flit;
  output m_req_valid;
  input m_req_ready;
  output [CF_W-1:0] m_req_flit;
  output m_rsp_valid;
  input m_rsp_ready;
  output [CF_W-1:0] m_rsp_flit;
  output m_dat_valid;
  input m_dat_ready;
  output [DF_W-1:0] m_dat_flit;
  output fwd_valid;
  input fwd_ready;
  output [PAGE_W-1:0] fwd_page;
  input fwd_rsp_valid;
  input [CPN_W-1:0] fwd_rsp_cpn;
  input fwd_rsp_error;

  localparam MSHR_W = 4;
  localparam ID_W = 4;
  localparam MERGE_COUNT_W = 3;
  localparam MERGE_W = MERGE_MAX * FILL_MERGE_ENTRY_W;
  localparam BEAT_W = 1;
  localparam DATA_DEPTH = ENTRIES * BEATS_PER_LINE;
  localparam BEAT_SHIFT = BEATS_PER_LINE - 1;
  localparam DATA_ADDR_W = MSHR_W + BEAT_SHIFT;
  localparam CREDIT_W = 3;
  localparam [CREDIT_W-1:0] MEM_RD_CREDITS = CREDITS_BANK_BRIDGE;
  localparam integer LAST_BEAT_I = BEATS_PER_LINE - 1;
  localparam [BEAT_W-1:0] LAST_BEAT = LAST_BEAT_I[BEAT_W-1:0];
  localparam [MERGE_COUNT_W-1:0] MERGE_FULL = MERGE_MAX;

  // Data RAM address of a beat; a 512-bit ring has one beat per line
  function automatic [DATA_ADDR_W-1:0] data_addr;
    input [MSHR_W-1:0] index;
    input [BEAT_W-1:0] beat;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [MSHR_W+BEAT_W-1:0] full;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      full = {index, beat};
      data_addr = full[BEAT_W-BEAT_SHIFT+:DATA_ADDR_W];
    end
  endfunction

  // Entry states
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_MEMORY = 3'd1;
  localparam [2:0] ST_LOOKUP = 3'd2;
  localparam [2:0] ST_LOOKUP_WAIT = 3'd3;
  localparam [2:0] ST_FILL = 3'd4;
  localparam [2:0] ST_SEND = 3'd5;
  localparam [2:0] ST_ACK = 3'd6;

  // Entries
  wire [STOP_W-1:0] own_bank_wide = widen_bank(bank_id);
  wire [EP_W-1:0] own_ep = bank_ep(own_bank_wide);

  reg [2:0] state_reg[0:ENTRIES-1];
  reg [LINE_ADDR_W-1:0] line_reg[0:ENTRIES-1];
  reg [CPN_W-1:0] live_cpn_reg[0:ENTRIES-1];
  reg [CPN_W-1:0] target_cpn_reg[0:ENTRIES-1];
  reg [REQ_KIND_W-1:0] kind_reg[0:ENTRIES-1];
  reg [CORE_W-1:0] core_reg[0:ENTRIES-1];
  reg [ID_W-1:0] id_reg[0:ENTRIES-1];
  reg [MERGE_COUNT_W-1:0] merge_count_reg[0:ENTRIES-1];
  reg [MERGE_W-1:0] merge_reg[0:ENTRIES-1];
  reg [BEATS_PER_LINE-1:0] beat_have_reg[0:ENTRIES-1];
  reg [BEATS_PER_LINE-1:0] beat_port_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] read_sent_reg;
  reg [ENTRIES-1:0] fill_sent_reg;
  reg [ENTRIES-1:0] error_reg;

  // Incoming MISS and MERGE queue. Its ready comes from its count alone, so
  // no path runs from the ingress slots or the home queue through the entry
  // compares and back to a ready.
  wire miss_in_ready;
  wire miss_valid;
  wire miss_take;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CF_W-1:0] miss_flit;
  wire [1:0] miss_count;
  /* verilator lint_on UNUSEDSIGNAL */

  zl2_fifo #(
      .WIDTH(CF_W),
      .DEPTH(2)
  ) u_miss_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_miss_valid && rst_n),
      .s_ready(miss_in_ready),
      .s_data(s_miss_flit),
      .m_valid(miss_valid),
      .m_ready(miss_take),
      .m_data(miss_flit),
      .count(miss_count)
  );

  assign s_miss_ready = rst_n && miss_in_ready;

  // Queue head
  wire [OP_W-1:0] miss_op = miss_flit[CF_OP_LSB+:OP_W];
  wire [LINE_ADDR_W-1:0] miss_addr = miss_flit[CF_ADDR_LSB+:LINE_ADDR_W];
  wire [CORE_W-1:0] miss_core = miss_flit[CF_CORE_LSB+:CORE_W];
  wire [TXN_W-1:0] miss_txn = miss_flit[CF_TXN_LSB+:TXN_W];
  wire [CPN_W-1:0] miss_cpn = miss_flit[CF_CPN_LSB+:CPN_W];
  wire [REQ_KIND_W-1:0] miss_kind = miss_flit[CF_AUX_LSB+AUX_KIND_LSB+:REQ_KIND_W];
  wire miss_is_merge = miss_op == OP_MERGE;

  reg [ENTRIES-1:0] line_match;
  reg [ENTRIES-1:0] entry_free;
  reg [ENTRIES-1:0] entry_mergeable;
  integer match_entry;
  integer read_entry;
  integer pick_entry;
  integer fill_entry;
  integer lookup_entry;
  integer beat_entry;
  integer state_entry;
  integer credit_entry;
  integer update_entry;

  always @(*) begin
    for (match_entry = 0; match_entry < ENTRIES; match_entry = match_entry + 1) begin
      entry_free[match_entry] = state_reg[match_entry] == ST_FREE;
      line_match[match_entry] = !entry_free[match_entry] && line_reg[match_entry] == miss_addr;
      entry_mergeable[match_entry] = !fill_sent_reg[match_entry] && merge_count_reg[match_entry] != MERGE_FULL;
    end
  end

  wire [ENTRIES-1:0] free_pick = entry_free & (~entry_free + 1'b1);
  wire merge_attach = miss_valid && miss_is_merge && |(line_match & entry_mergeable);

  reg m_rsp_valid_reg;
  reg [CF_W-1:0] m_rsp_flit_reg;
  wire retry_slot_free = !m_rsp_valid_reg || m_rsp_ready;
  wire merge_retry = miss_valid && miss_is_merge && !merge_attach && retry_slot_free;
  wire miss_open = miss_valid && !miss_is_merge && !(|line_match) && |entry_free;

  // A MISS for a line with an open entry waits at the head for it to retire.
  // The live bank's record keeps such a MISS back until the fill is on its way.
  assign miss_take = miss_is_merge ? (merge_attach || retry_slot_free) : miss_open;

  // RETRY to the merging request's agent
  wire [STOP_W-1:0] retry_cluster = {{(STOP_W - CORE_W + 1) {1'b0}}, miss_core[CORE_W-1:1]};
  wire [CF_W-1:0] retry_flit = {
    LANE_RSP,
    agent_ep(retry_cluster),
    own_ep,
    OP_RETRY,
    miss_core,
    miss_txn,
    miss_addr,
    miss_cpn,
    {CTRL_AUX_W{1'b0}}
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rsp_valid_reg <= 1'b0;
    end else if (merge_retry) begin
      m_rsp_valid_reg <= 1'b1;
    end else if (m_rsp_ready) begin
      m_rsp_valid_reg <= 1'b0;
    end
    if (merge_retry) begin
      m_rsp_flit_reg <= retry_flit;
    end
  end

  assign m_rsp_valid = m_rsp_valid_reg;
  assign m_rsp_flit  = m_rsp_flit_reg;

  // Memory reads under CREDITS_BANK_BRIDGE credits per bridge
  reg [CREDIT_W-1:0] mem_credit_reg[0:NUM_BRIDGES-1];
  reg [ENTRIES-1:0] read_request;
  reg [ENTRIES-1:0] entry_bridge;

  always @(*) begin
    for (read_entry = 0; read_entry < ENTRIES; read_entry = read_entry + 1) begin
      entry_bridge[read_entry] = line_bridge(line_reg[read_entry]);
      read_request[read_entry] = state_reg[read_entry] == ST_MEMORY && !read_sent_reg[read_entry]
          && mem_credit_reg[entry_bridge[read_entry]] != {CREDIT_W{1'b0}};
    end
  end

  reg m_req_valid_reg;
  reg [CF_W-1:0] m_req_flit_reg;
  wire req_slot_free = !m_req_valid_reg || m_req_ready;
  wire read_issue = req_slot_free && |read_request;
  wire [ENTRIES-1:0] read_grant;

  zl2_rr_arb #(
      .N(ENTRIES)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(read_request),
      .accept (read_issue),
      .grant  (read_grant)
  );

  reg [MSHR_W-1:0] read_index;
  reg [MSHR_W-1:0] fill_index;
  reg [MSHR_W-1:0] lookup_index;
  reg [ENTRIES-1:0] lookup_request;
  wire [ENTRIES-1:0] lookup_grant;
  reg [ENTRIES-1:0] fill_request;
  wire [ENTRIES-1:0] fill_grant;

  always @(*) begin
    read_index   = {MSHR_W{1'b0}};
    fill_index   = {MSHR_W{1'b0}};
    lookup_index = {MSHR_W{1'b0}};
    for (pick_entry = 0; pick_entry < ENTRIES; pick_entry = pick_entry + 1) begin
      if (read_grant[pick_entry]) read_index = pick_entry[MSHR_W-1:0];
      if (fill_grant[pick_entry]) fill_index = pick_entry[MSHR_W-1:0];
      if (lookup_grant[pick_entry]) lookup_index = pick_entry[MSHR_W-1:0];
    end
  end

  wire [LINE_ADDR_W-1:0] read_line = line_reg[read_index];
  wire read_bridge = |(read_grant & entry_bridge);
  wire [CF_W-1:0] read_flit = {
    LANE_REQ,
    bridge_ep(read_bridge),
    own_ep,
    OP_MEM_RD,
    {CORE_W{1'b0}},
    {{(TXN_W - MSHR_W) {1'b0}}, read_index},
    read_line,
    {CPN_W{1'b0}},
    {CTRL_AUX_W{1'b0}}
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      m_req_valid_reg <= 1'b0;
    end else if (read_issue) begin
      m_req_valid_reg <= 1'b1;
    end else if (m_req_ready) begin
      m_req_valid_reg <= 1'b0;
    end
    if (read_issue) begin
      m_req_flit_reg <= read_flit;
    end
  end

  assign m_req_valid = m_req_valid_reg;
  assign m_req_flit  = m_req_flit_reg;

  // Responses: FILL_ACK, FILL_NACK and CREDIT
  reg [ENTRIES-1:0] fill_acked;
  reg [ENTRIES-1:0] fill_nacked;
  reg [NUM_BRIDGES-1:0] credit_return_0;
  reg [NUM_BRIDGES-1:0] credit_return_1;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CF_W-1:0] rsp_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [OP_W-1:0] rsp_op;
  reg [MSHR_W-1:0] rsp_index;
  reg rsp_bridge;
  integer port;

  always @(*) begin
    fill_acked = {ENTRIES{1'b0}};
    fill_nacked = {ENTRIES{1'b0}};
    credit_return_0 = {NUM_BRIDGES{1'b0}};
    credit_return_1 = {NUM_BRIDGES{1'b0}};
    for (port = 0; port < 2; port = port + 1) begin
      rsp_flit = s_rsp_flit[port*CF_W+:CF_W];
      rsp_op = rsp_flit[CF_OP_LSB+:OP_W];
      rsp_index = rsp_flit[CF_TXN_LSB+:MSHR_W];
      rsp_bridge = rsp_flit[CF_SRC_LSB+:EP_W] == bridge_ep(1'b1);
      if (s_rsp_valid[port] && rsp_op == OP_FILL_ACK) begin
        fill_acked[rsp_index] = 1'b1;
      end
      if (s_rsp_valid[port] && rsp_op == OP_FILL_NACK) begin
        fill_nacked[rsp_index] = 1'b1;
      end
      if (s_rsp_valid[port] && rsp_op == OP_CREDIT
          && rsp_flit[CF_AUX_LSB+AUX_CREDIT_LSB+:CREDIT_CLASS_W] == CREDIT_MEM_RD) begin
        if (port == 0) begin
          credit_return_0[rsp_bridge] = 1'b1;
        end else begin
          credit_return_1[rsp_bridge] = 1'b1;
        end
      end
    end
  end

  integer bridge;

  always @(posedge clk) begin
    for (bridge = 0; bridge < NUM_BRIDGES; bridge = bridge + 1) begin
      if (!rst_n) begin
        mem_credit_reg[bridge] <= MEM_RD_CREDITS;
      end else begin
        mem_credit_reg[bridge] <= mem_credit_reg[bridge]
            - {{(CREDIT_W - 1) {1'b0}}, read_issue && read_bridge == bridge[0]}
            + {{(CREDIT_W - 1) {1'b0}}, credit_return_0[bridge]}
            + {{(CREDIT_W - 1) {1'b0}}, credit_return_1[bridge]};
      end
    end
  end

  // Memory data, kept in one RAM per ejection port so both flits of a cycle
  // can be written
  wire [DF_W-1:0] mem_flit_0 = s_mem_flit[0+:DF_W];
  wire [DF_W-1:0] mem_flit_1 = s_mem_flit[DF_W+:DF_W];
  wire [MSHR_W-1:0] mem_index_0 = mem_flit_0[RING_DATA_W+DH_TXN_LSB+:MSHR_W];
  wire [MSHR_W-1:0] mem_index_1 = mem_flit_1[RING_DATA_W+DH_TXN_LSB+:MSHR_W];
  wire [BEAT_W-1:0] mem_beat_0 = mem_flit_0[RING_DATA_W+DH_BEAT_LSB] & (BEATS_PER_LINE > 1);
  wire [BEAT_W-1:0] mem_beat_1 = mem_flit_1[RING_DATA_W+DH_BEAT_LSB] & (BEATS_PER_LINE > 1);
  wire mem_error_0 = mem_flit_0[RING_DATA_W+DH_AUX_LSB];
  wire mem_error_1 = mem_flit_1[RING_DATA_W+DH_AUX_LSB];

  wire [DATA_ADDR_W-1:0] mem_addr_0 = data_addr(mem_index_0, mem_beat_0);
  wire [DATA_ADDR_W-1:0] mem_addr_1 = data_addr(mem_index_1, mem_beat_1);

  // Fill sender
  reg send_active_reg;
  reg [MSHR_W-1:0] send_index_reg;
  reg [BEAT_W-1:0] send_beat_reg;
  reg stage_valid_reg;
  reg [MSHR_W-1:0] stage_index_reg;
  reg [BEAT_W-1:0] stage_beat_reg;
  reg stage_port_reg;
  wire [1:0] dat_count;
  wire [1:0] dat_used = dat_count + {1'b0, stage_valid_reg};
  wire dat_room = dat_used < 2'd2;
  wire send_read = send_active_reg && dat_room;
  wire send_last = send_read && send_beat_reg == LAST_BEAT;

  wire [DATA_ADDR_W-1:0] send_addr = data_addr(send_index_reg, send_beat_reg);
  wire [RING_DATA_W-1:0] data_rdata_0;
  wire [RING_DATA_W-1:0] data_rdata_1;

  zl2_ram_1r1w #(
      .WIDTH(RING_DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_ram_0 (
      .clk  (clk),
      .re   (send_read),
      .raddr(send_addr),
      .rdata(data_rdata_0),
      .we   (s_mem_valid[0]),
      .waddr(mem_addr_0),
      .wdata(mem_flit_0[0+:RING_DATA_W])
  );

  zl2_ram_1r1w #(
      .WIDTH(RING_DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_ram_1 (
      .clk  (clk),
      .re   (send_read),
      .raddr(send_addr),
      .rdata(data_rdata_1),
      .we   (s_mem_valid[1]),
      .waddr(mem_addr_1),
      .wdata(mem_flit_1[0+:RING_DATA_W])
  );

  // Fill start, one line at a time, under one fill credit per live bank. A
  // MERGE taken in the start cycle still rides along, because the fill aux is
  // built from the entry two cycles later.
  reg [NUM_BANKS-1:0] fill_credit_reg;
  wire start_slot_free = !send_active_reg || send_last;

  always @(*) begin
    for (fill_entry = 0; fill_entry < ENTRIES; fill_entry = fill_entry + 1) begin
      fill_request[fill_entry] = state_reg[fill_entry] == ST_FILL && fill_credit_reg[target_cpn_reg[fill_entry][BANK_W-1:0]];
    end
  end

  wire fill_start = start_slot_free && |fill_request;

  zl2_rr_arb #(
      .N(ENTRIES)
  ) u_fill_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(fill_request),
      .accept (fill_start),
      .grant  (fill_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      send_active_reg <= 1'b0;
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= send_read;
      if (fill_start) begin
        send_active_reg <= 1'b1;
      end else if (send_last) begin
        send_active_reg <= 1'b0;
      end
    end
    if (fill_start) begin
      send_index_reg <= fill_index;
      send_beat_reg  <= {BEAT_W{1'b0}};
    end else if (send_read) begin
      send_beat_reg <= send_beat_reg + 1'b1;
    end
    stage_index_reg <= send_index_reg;
    stage_beat_reg  <= send_beat_reg;
    stage_port_reg  <= beat_port_reg[send_index_reg][send_beat_reg];
  end

  // Fill flit
  wire [MSHR_W-1:0] si = stage_index_reg;
  wire [CPN_W-1:0] fill_cpn = target_cpn_reg[si];
  wire [STOP_W-1:0] fill_bank = {{(STOP_W - BANK_W) {1'b0}}, fill_cpn[BANK_W-1:0]};
  reg [DATA_AUX_W-1:0] fill_aux;

  always @(*) begin
    fill_aux = {DATA_AUX_W{1'b0}};
    fill_aux[FILL_KIND_LSB+:REQ_KIND_W] = kind_reg[si];
    fill_aux[FILL_ERR_BIT] = error_reg[si];
    fill_aux[FILL_MSHR_LSB+:MSHR_W] = si;
    fill_aux[FILL_MERGE_COUNT_LSB+:MERGE_COUNT_W] = merge_count_reg[si];
    fill_aux[FILL_MERGE_LSB+:MERGE_W] = merge_reg[si];
  end

  wire [DF_W-1:0] fill_flit = {
    LANE_DAT,
    bank_ep(fill_bank),
    own_ep,
    OP_FILL,
    core_reg[si],
    {{(TXN_W - ID_W) {1'b0}}, id_reg[si]},
    line_reg[si],
    fill_cpn,
    stage_beat_reg,
    fill_aux,
    stage_port_reg ? data_rdata_1 : data_rdata_0
  };

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire dat_ready_in;
  /* verilator lint_on UNUSEDSIGNAL */

  zl2_fifo #(
      .WIDTH(DF_W),
      .DEPTH(2)
  ) u_dat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage_valid_reg),
      .s_ready(dat_ready_in),
      .s_data (fill_flit),
      .m_valid(m_dat_valid),
      .m_ready(m_dat_ready),
      .m_data (m_dat_flit),
      .count  (dat_count)
  );

  // Forward lookup, one request register and the indices in flight in order.
  // A lookup issues only from an empty request register, at most one in two
  // cycles, so fwd_ready, which comes late from the remap arbitration, reaches
  // only that register. Lookups come once per fill. The answer queue takes
  // the index at issue, which keeps the order, because one lookup at a time
  // waits in the register.
  reg fwd_valid_reg;
  reg [MSHR_W-1:0] fwd_index_reg;

  always @(*) begin
    for (lookup_entry = 0; lookup_entry < ENTRIES; lookup_entry = lookup_entry + 1) begin
      lookup_request[lookup_entry] = state_reg[lookup_entry] == ST_LOOKUP;
    end
  end

  wire lookup_issue = !fwd_valid_reg && |lookup_request;

  zl2_rr_arb #(
      .N(ENTRIES)
  ) u_lookup_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(lookup_request),
      .accept (lookup_issue),
      .grant  (lookup_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid_reg <= 1'b0;
    end else if (lookup_issue) begin
      fwd_valid_reg <= 1'b1;
    end else if (fwd_ready) begin
      fwd_valid_reg <= 1'b0;
    end
    if (lookup_issue) begin
      fwd_index_reg <= lookup_index;
    end
  end

  assign fwd_valid = fwd_valid_reg;
  assign fwd_page  = line_reg[fwd_index_reg][LINE_ADDR_W-1:LINE_IN_PAGE_W];

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire lookup_ready_in;
  wire lookup_pending;
  wire [MSHR_W:0] lookup_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MSHR_W-1:0] lookup_answer_index;

  zl2_fifo #(
      .WIDTH(MSHR_W),
      .DEPTH(ENTRIES)
  ) u_lookup_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(lookup_issue),
      .s_ready(lookup_ready_in),
      .s_data (lookup_index),
      .m_valid(lookup_pending),
      .m_ready(fwd_rsp_valid),
      .m_data (lookup_answer_index),
      .count  (lookup_count)
  );

  // Beats held once this cycle's memory data is in
  reg [BEATS_PER_LINE-1:0] beats_after[0:ENTRIES-1];

  always @(*) begin
    for (beat_entry = 0; beat_entry < ENTRIES; beat_entry = beat_entry + 1) begin
      beats_after[beat_entry] = beat_have_reg[beat_entry];
      if (s_mem_valid[0] && mem_index_0 == beat_entry[MSHR_W-1:0])
        beats_after[beat_entry][mem_beat_0] = 1'b1;
      if (s_mem_valid[1] && mem_index_1 == beat_entry[MSHR_W-1:0])
        beats_after[beat_entry][mem_beat_1] = 1'b1;
    end
  end

  // Entry updates
  wire [ENTRIES-1:0] merge_hit = merge_attach ? line_match : {ENTRIES{1'b0}};
  wire [FILL_MERGE_ENTRY_W-1:0] merge_record = {miss_kind, miss_core, miss_txn[ID_W-1:0]};

  always @(posedge clk) begin
    for (state_entry = 0; state_entry < ENTRIES; state_entry = state_entry + 1) begin
      if (!rst_n) begin
        state_reg[state_entry] <= ST_FREE;
      end else begin
        case (state_reg[state_entry])
          ST_FREE: begin
            if (miss_open && free_pick[state_entry]) begin
              state_reg[state_entry] <= ST_MEMORY;
            end
          end
          ST_MEMORY: begin
            if (beats_after[state_entry] == {BEATS_PER_LINE{1'b1}}) begin
              state_reg[state_entry] <= ST_LOOKUP;
            end
          end
          ST_LOOKUP: begin
            if (lookup_issue && lookup_grant[state_entry]) begin
              state_reg[state_entry] <= ST_LOOKUP_WAIT;
            end
          end
          ST_LOOKUP_WAIT: begin
            if (fwd_rsp_valid && lookup_answer_index == state_entry[MSHR_W-1:0]) begin
              state_reg[state_entry] <= ST_FILL;
            end
          end
          ST_FILL: begin
            if (fill_start && fill_grant[state_entry]) begin
              state_reg[state_entry] <= ST_SEND;
            end
          end
          ST_SEND: begin
            if (send_last && send_index_reg == state_entry[MSHR_W-1:0]) begin
              state_reg[state_entry] <= ST_ACK;
            end
          end
          ST_ACK: begin
            if (fill_acked[state_entry]) begin
              state_reg[state_entry] <= ST_FREE;
            end else if (fill_nacked[state_entry]) begin
              state_reg[state_entry] <= ST_LOOKUP;
            end
          end
          default: begin
            state_reg[state_entry] <= ST_FREE;
          end
        endcase
      end
    end
  end

  // Fill credits, taken at the start of a fill and returned by its ack or nack
  reg [NUM_BANKS-1:0] fill_credit_next;

  always @(*) begin
    fill_credit_next = fill_credit_reg;
    for (credit_entry = 0; credit_entry < ENTRIES; credit_entry = credit_entry + 1) begin
      if (fill_acked[credit_entry] || fill_nacked[credit_entry]) begin
        fill_credit_next[target_cpn_reg[credit_entry][BANK_W-1:0]] = 1'b1;
      end
    end
    for (credit_entry = 0; credit_entry < ENTRIES; credit_entry = credit_entry + 1) begin
      if (fill_start && fill_grant[credit_entry]) begin
        fill_credit_next[target_cpn_reg[credit_entry][BANK_W-1:0]] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_credit_reg <= {NUM_BANKS{1'b1}};
    end else begin
      fill_credit_reg <= fill_credit_next;
    end
  end

  always @(posedge clk) begin
    for (update_entry = 0; update_entry < ENTRIES; update_entry = update_entry + 1) begin
      if (miss_open && free_pick[update_entry]) begin
        line_reg[update_entry] <= miss_addr;
        live_cpn_reg[update_entry] <= miss_cpn;
        kind_reg[update_entry] <= miss_kind;
        core_reg[update_entry] <= miss_core;
        id_reg[update_entry] <= miss_txn[ID_W-1:0];
        merge_count_reg[update_entry] <= {MERGE_COUNT_W{1'b0}};
        beat_have_reg[update_entry] <= {BEATS_PER_LINE{1'b0}};
        read_sent_reg[update_entry] <= 1'b0;
        fill_sent_reg[update_entry] <= 1'b0;
        error_reg[update_entry] <= 1'b0;
      end else begin
        if (merge_hit[update_entry]) begin
          merge_count_reg[update_entry] <= merge_count_reg[update_entry] + 1'b1;
          merge_reg[update_entry][merge_count_reg[update_entry]*FILL_MERGE_ENTRY_W+:FILL_MERGE_ENTRY_W] <= merge_record;
        end
        if (read_issue && read_grant[update_entry]) begin
          read_sent_reg[update_entry] <= 1'b1;
        end
        // A MERGE can attach while no fill is on its way, which includes the
        // time after a nack, since the refused fill is sent again.
        if (fill_start && fill_grant[update_entry]) begin
          fill_sent_reg[update_entry] <= 1'b1;
        end else if (fill_nacked[update_entry]) begin
          fill_sent_reg[update_entry] <= 1'b0;
        end
        if (s_mem_valid[0] && mem_index_0 == update_entry[MSHR_W-1:0]) begin
          beat_have_reg[update_entry][mem_beat_0] <= 1'b1;
          beat_port_reg[update_entry][mem_beat_0] <= 1'b0;
          if (mem_error_0) error_reg[update_entry] <= 1'b1;
        end
        if (s_mem_valid[1] && mem_index_1 == update_entry[MSHR_W-1:0]) begin
          beat_have_reg[update_entry][mem_beat_1] <= 1'b1;
          beat_port_reg[update_entry][mem_beat_1] <= 1'b1;
          if (mem_error_1) error_reg[update_entry] <= 1'b1;
        end
        // A quarantined forward set leaves the page's frame unknown, so
        // the fill goes back to the frame that missed, flagged as failed.
        if (fwd_rsp_valid && lookup_answer_index == update_entry[MSHR_W-1:0]) begin
          target_cpn_reg[update_entry] <= fwd_rsp_error ? live_cpn_reg[update_entry] : fwd_rsp_cpn;
          if (fwd_rsp_error) error_reg[update_entry] <= 1'b1;
        end
      end
    end
  end

endmodule
