// AXI4 memory bridge at one memory stop.
// MEM_RD requests from the banks wait in a queue sized by their credits and
// go out as two-beat INCR reads on up to 16 IDs. The credit goes back to the
// bank once AR has taken the read, and the line returns as MEM_DATA. Each
// bank owns two write-buffer slots, so a MEM_WR is acknowledged as soon as it
// is complete while the bank's previous line may still be draining to AW and
// W, except a maintenance write, whose WR_ACK waits for its B response. A read
// whose line is in the write buffer, or written and not yet answered on B, is
// set aside in a one-entry park, so reads of other lines pass it.
module zl2_mem #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter BRIDGE_ID = 0,
    // Narrowed only by the formal harness
    parameter AXI_ID_W = 4
) (
    clk,
    rst_n,
    m_ring_rsp_valid,
    m_ring_rsp_ready,
    m_ring_rsp_flit,
    m_ring_dat_valid,
    m_ring_dat_ready,
    m_ring_dat_flit,
    s_ring_ctrl_valid,
    s_ring_ctrl_flit,
    s_ring_data_valid,
    s_ring_data_flit,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    m_err_valid,
    m_err_cause,
    m_err_addr,
    m_err_causes,
    m_err_count
);

  `include "zl2_defs.vh"

  // AXI geometry
  localparam AXI_IDS = 1 << AXI_ID_W;
  localparam AXI_DATA_W = 256;
  localparam AXI_STRB_W = AXI_DATA_W / 8;
  localparam AXI_LEN_W = 8;
  localparam AXI_SIZE_W = 3;
  localparam AXI_BURST_W = 2;
  localparam AXI_CACHE_W = 4;
  localparam AXI_PROT_W = 3;
  localparam AXI_QOS_W = 4;
  localparam AXI_RESP_W = 2;
  localparam AXI_BEATS = LINE_BITS / AXI_DATA_W;
  localparam integer LINE_AXLEN_I = AXI_BEATS - 1;
  localparam [AXI_LEN_W-1:0] LINE_AXLEN = LINE_AXLEN_I[AXI_LEN_W-1:0];
  localparam [AXI_SIZE_W-1:0] LINE_AXSIZE = 3'd5;
  localparam [AXI_BURST_W-1:0] BURST_INCR = 2'b01;
  localparam [AXI_CACHE_W-1:0] LINE_AXCACHE = 4'b0011;
  localparam [AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam WR_ACK_ERROR_BIT = 2;

  // Error causes, the IRQ_STATUS bit numbers
  localparam ERR_CAUSE_W = 4;
  localparam [ERR_CAUSE_W-1:0] CAUSE_AXI_READ = 4'd3;
  localparam [ERR_CAUSE_W-1:0] CAUSE_AXI_WRITE = 4'd4;

  // Read queue, one entry per credit the banks hold
  localparam READ_QUEUE_DEPTH = NUM_BANKS * CREDITS_BANK_BRIDGE;
  localparam RQ_PTR_W = $clog2(READ_QUEUE_DEPTH);
  localparam RQ_COUNT_W = $clog2(READ_QUEUE_DEPTH + 1);
  localparam RQ_ENTRY_W = EP_W + TXN_W + CORE_W + LINE_ADDR_W;
  localparam RQ_ADDR_LSB = 0;
  localparam RQ_CORE_LSB = RQ_ADDR_LSB + LINE_ADDR_W;
  localparam RQ_TXN_LSB = RQ_CORE_LSB + CORE_W;
  localparam RQ_EP_LSB = RQ_TXN_LSB + TXN_W;
  localparam CREDIT_COUNT_W = $clog2(CREDITS_BANK_BRIDGE + 1);


  input clk;
  input rst_n;

  // Ring
  output m_ring_rsp_valid;
  input m_ring_rsp_ready;
  output [CF_W-1:0] m_ring_rsp_flit;
  output m_ring_dat_valid;
  input m_ring_dat_ready;
  output [DF_W-1:0] m_ring_dat_flit;
  input [1:0] s_ring_ctrl_valid;
  input [2*CF_W-1:0] s_ring_ctrl_flit;
  input [1:0] s_ring_data_valid;
  input [2*DF_W-1:0] s_ring_data_flit;

  // AXI4 master
  output [AXI_ID_W-1:0] m_axi_awid;
  output [PA_W-1:0] m_axi_awaddr;
  output [AXI_LEN_W-1:0] m_axi_awlen;
  output [AXI_SIZE_W-1:0] m_axi_awsize;
  output [AXI_BURST_W-1:0] m_axi_awburst;
  output m_axi_awlock;
  output [AXI_CACHE_W-1:0] m_axi_awcache;
  output [AXI_PROT_W-1:0] m_axi_awprot;
  output [AXI_QOS_W-1:0] m_axi_awqos;
  output m_axi_awvalid;
  input m_axi_awready;
  output [AXI_DATA_W-1:0] m_axi_wdata;
  output [AXI_STRB_W-1:0] m_axi_wstrb;
  output m_axi_wlast;
  output m_axi_wvalid;
  input m_axi_wready;
  input [AXI_ID_W-1:0] m_axi_bid;
  input [AXI_RESP_W-1:0] m_axi_bresp;
  input m_axi_bvalid;
  output m_axi_bready;
  output [AXI_ID_W-1:0] m_axi_arid;
  output [PA_W-1:0] m_axi_araddr;
  output [AXI_LEN_W-1:0] m_axi_arlen;
  output [AXI_SIZE_W-1:0] m_axi_arsize;
  output [AXI_BURST_W-1:0] m_axi_arburst;
  output m_axi_arlock;
  output [AXI_CACHE_W-1:0] m_axi_arcache;
  output [AXI_PROT_W-1:0] m_axi_arprot;
  output [AXI_QOS_W-1:0] m_axi_arqos;
  output m_axi_arvalid;
  input m_axi_arready;
  input [AXI_ID_W-1:0] m_axi_rid;
  input [AXI_DATA_W-1:0] m_axi_rdata;
  input [AXI_RESP_W-1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output m_axi_rready;

  // Error events, the first one of a cycle with its address
  output m_err_valid;
  output [ERR_CAUSE_W-1:0] m_err_cause;
  output [LINE_ADDR_W-1:0] m_err_addr;
  // Every event of that cycle, the first one included
  output [ERR_CAUSES-1:0] m_err_causes;
  output [ERR_COUNT_W-1:0] m_err_count;

  // Bank number of a bank endpoint
  function automatic [BANK_W-1:0] ep_bank;
    input [EP_W-1:0] endpoint;
    reg [STOP_W-1:0] stop;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [STOP_W-1:0] cluster;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      stop = endpoint[EP_W-1:PORT_W];
      if (stop < HALF_STOP) cluster = stop - 4'd1;
      else cluster = stop - 4'd2;
      ep_bank = {cluster[BANK_W-2:0], endpoint[PORT_W-1:0] == PORT_BANK_ODD};
    end
  endfunction

  // Readies and valids stay low until the first cycle out of reset
  reg active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else begin
      active_reg <= 1'b1;
    end
  end

  // Ejected flits
  wire [CF_W-1:0] ctrl_flit[0:1];
  wire [DF_W-1:0] data_flit[0:1];
  wire [DH_W-1:0] data_header[0:1];
  wire [1:0] read_arrive;
  wire [1:0] write_arrive;
  wire [BANK_W-1:0] arrive_bank[0:1];

  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_eject
      assign ctrl_flit[port] = s_ring_ctrl_flit[port*CF_W+:CF_W];
      assign data_flit[port] = s_ring_data_flit[port*DF_W+:DF_W];
      assign data_header[port] = data_flit[port][RING_DATA_W+:DH_W];
      assign read_arrive[port] = s_ring_ctrl_valid[port]
          && ctrl_flit[port][CF_OP_LSB+:OP_W] == OP_MEM_RD;
      assign write_arrive[port] = s_ring_data_valid[port]
          && data_header[port][DH_OP_LSB+:OP_W] == OP_MEM_WR;
      assign arrive_bank[port] = ep_bank(data_header[port][DH_SRC_LSB+:EP_W]);
    end
  endgenerate

  // Read queue

  reg [RQ_ENTRY_W-1:0] read_queue[0:READ_QUEUE_DEPTH-1];
  reg [RQ_PTR_W-1:0] rq_head_reg;
  reg [RQ_PTR_W-1:0] rq_tail_reg;
  reg [RQ_COUNT_W-1:0] rq_count_reg;

  wire [RQ_ENTRY_W-1:0] arrive_entry[0:1];
  assign arrive_entry[0] = {
    ctrl_flit[0][CF_SRC_LSB+:EP_W],
    ctrl_flit[0][CF_TXN_LSB+:TXN_W],
    ctrl_flit[0][CF_CORE_LSB+:CORE_W],
    ctrl_flit[0][CF_ADDR_LSB+:LINE_ADDR_W]
  };
  assign arrive_entry[1] = {
    ctrl_flit[1][CF_SRC_LSB+:EP_W],
    ctrl_flit[1][CF_TXN_LSB+:TXN_W],
    ctrl_flit[1][CF_CORE_LSB+:CORE_W],
    ctrl_flit[1][CF_ADDR_LSB+:LINE_ADDR_W]
  };

  wire [RQ_ENTRY_W-1:0] rq_head_entry = read_queue[rq_head_reg];
  wire [LINE_ADDR_W-1:0] rq_head_addr = rq_head_entry[RQ_ADDR_LSB+:LINE_ADDR_W];
  wire rq_head_valid = rq_count_reg != {RQ_COUNT_W{1'b0}};
  wire rq_pop;
  wire [1:0] read_push_count = {1'b0, read_arrive[0]} + {1'b0, read_arrive[1]};

  always @(posedge clk) begin
    if (read_arrive[0]) begin
      read_queue[rq_tail_reg] <= arrive_entry[0];
    end
    if (read_arrive[1]) begin
      read_queue[rq_tail_reg+{{(RQ_PTR_W-1) {1'b0}}, read_arrive[0]}] <= arrive_entry[1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_head_reg  <= {RQ_PTR_W{1'b0}};
      rq_tail_reg  <= {RQ_PTR_W{1'b0}};
      rq_count_reg <= {RQ_COUNT_W{1'b0}};
    end else begin
      rq_tail_reg <= rq_tail_reg + {{(RQ_PTR_W - 2) {1'b0}}, read_push_count};
      rq_head_reg <= rq_head_reg + {{(RQ_PTR_W - 1) {1'b0}}, rq_pop};
      rq_count_reg <= rq_count_reg + {{(RQ_COUNT_W - 2) {1'b0}}, read_push_count}
          - {{(RQ_COUNT_W - 1) {1'b0}}, rq_pop};
    end
  end

  // Held read park
  reg park_valid_reg;
  reg park_turn_reg;
  reg [RQ_ENTRY_W-1:0] park_entry_reg;

  wire [LINE_ADDR_W-1:0] park_addr = park_entry_reg[RQ_ADDR_LSB+:LINE_ADDR_W];
  // The write side has one hold compare, so the parked read and the queue
  // head take turns on it. The turn comes from registers only, which puts
  // a single mux between the queue and the compare.
  wire check_park = park_valid_reg && (park_turn_reg || !rq_head_valid);
  wire [RQ_ENTRY_W-1:0] check_entry = check_park ? park_entry_reg : rq_head_entry;
  wire [LINE_ADDR_W-1:0] check_addr = check_entry[RQ_ADDR_LSB+:LINE_ADDR_W];
  wire [EP_W-1:0] check_ep = check_entry[RQ_EP_LSB+:EP_W];
  wire [BANK_W-1:0] check_bank = ep_bank(check_ep);
  wire head_behind_park = park_valid_reg && park_addr == rq_head_addr;
  wire read_issue;
  wire head_park;

  // Write side results used by the read side and the responses
  wire raw_hold;
  wire [NUM_BANKS-1:0] ack_ready;
  wire [NUM_BANKS*TXN_W-1:0] ack_txn;
  wire [NUM_BANKS*CORE_W-1:0] ack_core;
  wire [NUM_BANKS*LINE_ADDR_W-1:0] ack_addr;
  wire [NUM_BANKS-1:0] ack_error;
  wire [NUM_BANKS-1:0] ack_taken;
  wire write_error;
  wire [LINE_ADDR_W-1:0] write_error_addr;

  // AR issue

  reg [AXI_IDS-1:0] read_busy_reg;
  reg [EP_W-1:0] read_ep_reg[0:AXI_IDS-1];
  reg [TXN_W-1:0] read_txn_reg[0:AXI_IDS-1];
  reg [CORE_W-1:0] read_core_reg[0:AXI_IDS-1];
  reg [LINE_ADDR_W-1:0] read_addr_reg[0:AXI_IDS-1];
  reg [AXI_IDS-1:0] read_error_reg;
  reg [AXI_IDS-1:0] read_beat_reg;

  reg ar_valid_reg;
  reg [AXI_ID_W-1:0] ar_id_reg;
  reg [LINE_ADDR_W-1:0] ar_addr_reg;
  reg [BANK_W-1:0] ar_bank_reg;

  reg read_id_found;
  reg [AXI_ID_W-1:0] read_id_free;

  always @(*) begin : read_id_pick
    integer index;

    read_id_found = 1'b0;
    read_id_free  = {AXI_ID_W{1'b0}};
    for (index = AXI_IDS - 1; index >= 0; index = index - 1) begin
      if (!read_busy_reg[index]) begin
        read_id_found = 1'b1;
        read_id_free  = index[AXI_ID_W-1:0];
      end
    end
  end

  wire ar_slot_free = !ar_valid_reg || m_axi_arready;
  wire ar_fire = ar_valid_reg && m_axi_arready;
  wire issue_free = active_reg && !raw_hold && read_id_found && ar_slot_free;
  wire park_issue = check_park && issue_free;

  // Reads of one line keep their order
  wire head_issue = !check_park && rq_head_valid && issue_free && !head_behind_park;
  assign read_issue = park_issue || head_issue;
  assign head_park = active_reg && !check_park && rq_head_valid && raw_hold && !park_valid_reg;
  assign rq_pop = head_issue || head_park;

  always @(posedge clk) begin
    if (!rst_n) begin
      park_valid_reg <= 1'b0;
      park_turn_reg  <= 1'b0;
    end else begin
      if (head_park) begin
        park_valid_reg <= 1'b1;
      end else if (park_issue) begin
        park_valid_reg <= 1'b0;
      end
      park_turn_reg <= park_valid_reg && !check_park;
    end
  end

  always @(posedge clk) begin
    if (head_park) begin
      park_entry_reg <= rq_head_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (read_issue) begin
      ar_valid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      ar_id_reg   <= read_id_free;
      ar_addr_reg <= check_addr;
      ar_bank_reg <= check_bank;
    end
  end

  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = {ar_addr_reg, {LINE_OFFSET_W{1'b0}}};
  assign m_axi_arlen = LINE_AXLEN;
  assign m_axi_arsize = LINE_AXSIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = LINE_AXCACHE;
  assign m_axi_arprot = {AXI_PROT_W{1'b0}};
  assign m_axi_arqos = {AXI_QOS_W{1'b0}};

  // R channel and MEM_DATA

  reg dat_valid_reg;
  reg [DF_W-1:0] dat_flit_reg;

  wire dat_slot_free = !dat_valid_reg || m_ring_dat_ready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_error = m_axi_rresp != RESP_OKAY;
  wire r_line_error = r_error || read_error_reg[m_axi_rid];

  // A MEM_DATA flit leaves on every beat at 256 bits, on the last beat at 512
  wire r_sends = r_fire && (m_axi_rlast || BEATS_PER_LINE == AXI_BEATS);

  assign m_axi_rready = active_reg && dat_slot_free;

  wire [RING_DATA_W-1:0] r_payload;
  generate
    if (BEATS_PER_LINE == 1) begin : g_line_flit
      reg [AXI_DATA_W-1:0] first_beat_reg[0:AXI_IDS-1];

      always @(posedge clk) begin
        if (r_fire && !m_axi_rlast) begin
          first_beat_reg[m_axi_rid] <= m_axi_rdata;
        end
      end

      assign r_payload = {m_axi_rdata, first_beat_reg[m_axi_rid]};
    end else begin : g_beat_flit
      assign r_payload = m_axi_rdata;
    end
  endgenerate

  reg [DH_W-1:0] r_header;

  always @(*) begin
    r_header = {DH_W{1'b0}};
    r_header[DH_LANE_LSB] = LANE_DAT;
    r_header[DH_DST_LSB+:EP_W] = read_ep_reg[m_axi_rid];
    r_header[DH_SRC_LSB+:EP_W] = bridge_ep(BRIDGE_ID[0]);
    r_header[DH_OP_LSB+:OP_W] = OP_MEM_DATA;
    r_header[DH_CORE_LSB+:CORE_W] = read_core_reg[m_axi_rid];
    r_header[DH_TXN_LSB+:TXN_W] = read_txn_reg[m_axi_rid];
    r_header[DH_ADDR_LSB+:LINE_ADDR_W] = read_addr_reg[m_axi_rid];
    r_header[DH_BEAT_LSB] = (BEATS_PER_LINE == 1) ? 1'b0 : read_beat_reg[m_axi_rid];
    r_header[DH_AUX_LSB] = r_line_error;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_valid_reg <= 1'b0;
    end else if (r_sends) begin
      dat_valid_reg <= 1'b1;
    end else if (m_ring_dat_ready) begin
      dat_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (r_sends) begin
      dat_flit_reg <= {r_header, r_payload};
    end
  end

  assign m_ring_dat_valid = dat_valid_reg;
  assign m_ring_dat_flit  = dat_flit_reg;

  // Read ID table
  always @(posedge clk) begin : read_id_table
    integer index;

    if (!rst_n) begin
      read_busy_reg <= {AXI_IDS{1'b0}};
    end else begin
      for (index = 0; index < AXI_IDS; index = index + 1) begin
        if (read_issue && read_id_free == index[AXI_ID_W-1:0]) begin
          read_busy_reg[index] <= 1'b1;
        end else if (r_fire && m_axi_rlast && m_axi_rid == index[AXI_ID_W-1:0]) begin
          read_busy_reg[index] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      read_ep_reg[read_id_free]   <= check_ep;
      read_txn_reg[read_id_free]  <= check_entry[RQ_TXN_LSB+:TXN_W];
      read_core_reg[read_id_free] <= check_entry[RQ_CORE_LSB+:CORE_W];
      read_addr_reg[read_id_free] <= check_addr;
    end
  end

  // Beat count and error per ID, restarted with every issue
  always @(posedge clk) begin : read_id_state
    integer index;

    if (!rst_n) begin
      read_error_reg <= {AXI_IDS{1'b0}};
      read_beat_reg  <= {AXI_IDS{1'b0}};
    end else begin
      for (index = 0; index < AXI_IDS; index = index + 1) begin
        if (read_issue && read_id_free == index[AXI_ID_W-1:0]) begin
          read_error_reg[index] <= 1'b0;
          read_beat_reg[index]  <= 1'b0;
        end else if (r_fire && m_axi_rid == index[AXI_ID_W-1:0]) begin
          read_error_reg[index] <= r_line_error;
          read_beat_reg[index]  <= 1'b1;
        end
      end
    end
  end

  // Write side
  wire [AXI_IDS*LINE_ADDR_W-1:0] read_addr_flat;

  genvar read_id;
  generate
    for (read_id = 0; read_id < AXI_IDS; read_id = read_id + 1) begin : g_read_addr
      assign read_addr_flat[read_id*LINE_ADDR_W+:LINE_ADDR_W] = read_addr_reg[read_id];
    end
  endgenerate

  zl2_mem_write #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .AXI_ID_W(AXI_ID_W)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .active(active_reg),
      .s_write_arrive(write_arrive),
      .s_arrive_bank({arrive_bank[1], arrive_bank[0]}),
      .s_data_flit(s_ring_data_flit),
      .s_read_line(check_addr),
      .m_read_hold(raw_hold),
      .s_read_busy(read_busy_reg),
      .s_read_addr(read_addr_flat),
      .m_ack_ready(ack_ready),
      .m_ack_txn(ack_txn),
      .m_ack_core(ack_core),
      .m_ack_addr(ack_addr),
      .m_ack_error(ack_error),
      .s_ack_taken(ack_taken),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_write_error(write_error),
      .m_write_error_addr(write_error_addr)
  );

  assign m_axi_awlen   = LINE_AXLEN;
  assign m_axi_awsize  = LINE_AXSIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = LINE_AXCACHE;
  assign m_axi_awprot  = {AXI_PROT_W{1'b0}};
  assign m_axi_awqos   = {AXI_QOS_W{1'b0}};
  assign m_axi_wstrb   = {AXI_STRB_W{1'b1}};

  // Responses: WR_ACK for a complete line, CREDIT once a read is taken on AR

  reg [CREDIT_COUNT_W-1:0] credit_count_reg[0:NUM_BANKS-1];
  wire [NUM_BANKS-1:0] credit_pending;

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_credit_pending
      assign credit_pending[bank] = credit_count_reg[bank] != {CREDIT_COUNT_W{1'b0}};
    end
  endgenerate

  reg rsp_valid_reg;
  reg [CF_W-1:0] rsp_flit_reg;
  wire rsp_slot_free = !rsp_valid_reg || m_ring_rsp_ready;
  wire [2*NUM_BANKS-1:0] rsp_request = {credit_pending, ack_ready};
  wire [2*NUM_BANKS-1:0] rsp_grant;
  wire rsp_send = active_reg && rsp_slot_free && |rsp_request;

  zl2_rr_arb #(
      .N(2 * NUM_BANKS)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(rsp_request),
      .accept(rsp_send),
      .grant(rsp_grant)
  );

  wire [NUM_BANKS-1:0] ack_grant = rsp_grant[NUM_BANKS-1:0];

  assign ack_taken = rsp_send ? ack_grant : {NUM_BANKS{1'b0}};
  wire [NUM_BANKS-1:0] credit_grant = rsp_grant[2*NUM_BANKS-1:NUM_BANKS];
  reg [BANK_W-1:0] rsp_bank;
  reg [STOP_W-1:0] rsp_bank_wide;

  always @(*) begin : rsp_bank_pick
    integer index;

    rsp_bank = {BANK_W{1'b0}};
    for (index = 0; index < NUM_BANKS; index = index + 1) begin
      if (ack_grant[index] || credit_grant[index]) begin
        rsp_bank = index[BANK_W-1:0];
      end
    end
    rsp_bank_wide = {STOP_W{1'b0}};
    rsp_bank_wide[BANK_W-1:0] = rsp_bank;
  end

  reg [CF_W-1:0] rsp_flit;

  always @(*) begin
    rsp_flit = {CF_W{1'b0}};
    rsp_flit[CF_LANE_LSB+:CTRL_LANE_W] = LANE_RSP;
    rsp_flit[CF_DST_LSB+:EP_W] = bank_ep(rsp_bank_wide);
    rsp_flit[CF_SRC_LSB+:EP_W] = bridge_ep(BRIDGE_ID[0]);
    if (|ack_grant) begin
      rsp_flit[CF_OP_LSB+:OP_W] = OP_WR_ACK;
      rsp_flit[CF_CORE_LSB+:CORE_W] = ack_core[rsp_bank*CORE_W+:CORE_W];
      rsp_flit[CF_TXN_LSB+:TXN_W] = ack_txn[rsp_bank*TXN_W+:TXN_W];
      rsp_flit[CF_ADDR_LSB+:LINE_ADDR_W] = ack_addr[rsp_bank*LINE_ADDR_W+:LINE_ADDR_W];
      rsp_flit[CF_AUX_LSB+WR_ACK_ERROR_BIT] = ack_error[rsp_bank];
    end else begin
      rsp_flit[CF_OP_LSB+:OP_W] = OP_CREDIT;
      rsp_flit[CF_AUX_LSB+:CREDIT_CLASS_W] = CREDIT_MEM_RD;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else if (rsp_send) begin
      rsp_valid_reg <= 1'b1;
    end else if (m_ring_rsp_ready) begin
      rsp_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rsp_send) begin
      rsp_flit_reg <= rsp_flit;
    end
  end

  assign m_ring_rsp_valid = rsp_valid_reg;
  assign m_ring_rsp_flit  = rsp_flit_reg;

  always @(posedge clk) begin : response_state
    integer index;

    if (!rst_n) begin
      for (index = 0; index < NUM_BANKS; index = index + 1) begin
        credit_count_reg[index] <= {CREDIT_COUNT_W{1'b0}};
      end
    end else begin
      for (index = 0; index < NUM_BANKS; index = index + 1) begin
        if (ar_fire && ar_bank_reg == index[BANK_W-1:0]) begin
          if (!(rsp_send && credit_grant[index])) begin
            credit_count_reg[index] <= credit_count_reg[index] + 1'b1;
          end
        end else if (rsp_send && credit_grant[index]) begin
          credit_count_reg[index] <= credit_count_reg[index] - 1'b1;
        end
      end
    end
  end

  // Error events

  // A read error and a write error of the same cycle leave together, and the
  // read error is the first one, whose address goes with the event.
  reg read_err_reg;
  reg write_err_reg;
  reg [LINE_ADDR_W-1:0] err_addr_reg;

  wire read_err_event = r_fire && m_axi_rlast && r_line_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_err_reg  <= 1'b0;
      write_err_reg <= 1'b0;
    end else begin
      read_err_reg  <= read_err_event;
      write_err_reg <= write_error;
    end
  end

  always @(posedge clk) begin
    if (read_err_event || write_error) begin
      err_addr_reg <= read_err_event ? read_addr_reg[m_axi_rid] : write_error_addr;
    end
  end

  wire [ERR_CAUSES-1:0] read_err_bit = {{(ERR_CAUSES - 1) {1'b0}}, read_err_reg} << CAUSE_AXI_READ;
  wire [ERR_CAUSES-1:0] write_err_bit = {{(ERR_CAUSES - 1) {1'b0}}, write_err_reg} << CAUSE_AXI_WRITE;

  assign m_err_valid = read_err_reg || write_err_reg;
  assign m_err_cause = read_err_reg ? CAUSE_AXI_READ : CAUSE_AXI_WRITE;
  assign m_err_addr = err_addr_reg;
  assign m_err_causes = read_err_bit | write_err_bit;
  assign m_err_count = {{(ERR_COUNT_W - 1) {1'b0}}, read_err_reg}
      + {{(ERR_COUNT_W - 1) {1'b0}}, write_err_reg};

endmodule
