// Proof harness of zl2_mem: AXI ID use and the per-line read and write holds
module zl2_mem_formal #(
    parameter NUM_BANKS = 4,
    parameter BANK_BYTES = 65536,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 128,
    parameter AXI_ID_W = 2,
    parameter LINE_FREE_W = 1
) (
    input clk,
    input rst_n,
    input [1:0] s_ring_ctrl_valid,
    input [1:0] s_ring_data_valid,
    input [1:0] arrive_bank_pick,
    input [1:0] write_bank_pick,
    input [1:0] write_answered,
    input m_ring_rsp_ready,
    input m_ring_dat_ready,
    input m_axi_awready,
    input m_axi_wready,
    input [AXI_ID_W-1:0] m_axi_bid,
    input [1:0] m_axi_bresp,
    input m_axi_bvalid,
    input m_axi_arready,
    input [AXI_ID_W-1:0] m_axi_rid,
    input [1:0] m_axi_rresp,
    input m_axi_rlast,
    input m_axi_rvalid
);

  `include "zl2_defs.vh"

  localparam AXI_IDS = 1 << AXI_ID_W;

  // The bridge only compares line addresses, so lines that differ in their
  // low LINE_FREE_W bits stand for all lines. The other bits are tied to zero
  // so that the tools drop them.
  (* anyseq *) reg [LINE_FREE_W-1:0] read_free_0;
  (* anyseq *) reg [LINE_FREE_W-1:0] read_free_1;
  (* anyseq *) reg [LINE_FREE_W-1:0] write_free_0;
  (* anyseq *) reg [LINE_FREE_W-1:0] write_free_1;
  (* anyconst *) reg [LINE_FREE_W-1:0] watch_free;

  wire [LINE_ADDR_W-1:0] read_line_0 = {{(LINE_ADDR_W - LINE_FREE_W) {1'b0}}, read_free_0};
  wire [LINE_ADDR_W-1:0] read_line_1 = {{(LINE_ADDR_W - LINE_FREE_W) {1'b0}}, read_free_1};
  wire [LINE_ADDR_W-1:0] write_line_0 = {{(LINE_ADDR_W - LINE_FREE_W) {1'b0}}, write_free_0};
  wire [LINE_ADDR_W-1:0] write_line_1 = {{(LINE_ADDR_W - LINE_FREE_W) {1'b0}}, write_free_1};

  // Watched line, fixed for the whole trace
  wire [LINE_ADDR_W-1:0] watch_line = {{(LINE_ADDR_W - LINE_FREE_W) {1'b0}}, watch_free};

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) first_reg <= 1'b0;

  always @(*) begin
    if (first_reg)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Ring flits from two of the banks
  wire [1:0] read_bank = arrive_bank_pick;
  wire [1:0] write_bank = write_bank_pick;
  reg [CF_W-1:0] ctrl_flit[0:1];
  reg [DH_W-1:0] data_header[0:1];

  always @(*) begin
    ctrl_flit[0] = {CF_W{1'b0}};
    ctrl_flit[1] = {CF_W{1'b0}};
    data_header[0] = {DH_W{1'b0}};
    data_header[1] = {DH_W{1'b0}};
    ctrl_flit[0][CF_OP_LSB+:OP_W] = OP_MEM_RD;
    ctrl_flit[1][CF_OP_LSB+:OP_W] = OP_MEM_RD;
    ctrl_flit[0][CF_SRC_LSB+:EP_W] = bank_ep({3'd0, read_bank[0]});
    ctrl_flit[1][CF_SRC_LSB+:EP_W] = bank_ep({3'd0, read_bank[1]});
    ctrl_flit[0][CF_ADDR_LSB+:LINE_ADDR_W] = read_line_0;
    ctrl_flit[1][CF_ADDR_LSB+:LINE_ADDR_W] = read_line_1;
    data_header[0][DH_OP_LSB+:OP_W] = OP_MEM_WR;
    data_header[1][DH_OP_LSB+:OP_W] = OP_MEM_WR;
    data_header[0][DH_SRC_LSB+:EP_W] = bank_ep({3'd0, write_bank[0]});
    data_header[1][DH_SRC_LSB+:EP_W] = bank_ep({3'd0, write_bank[1]});
    data_header[0][DH_ADDR_LSB+:LINE_ADDR_W] = write_line_0;
    data_header[1][DH_ADDR_LSB+:LINE_ADDR_W] = write_line_1;
    data_header[0][DH_AUX_LSB] = write_answered[0];
    data_header[1][DH_AUX_LSB] = write_answered[1];
  end

  wire [2*CF_W-1:0] s_ring_ctrl_flit = {ctrl_flit[1], ctrl_flit[0]};
  wire [2*DF_W-1:0] s_ring_data_flit = {
    data_header[1], {RING_DATA_W{1'b0}}, data_header[0], {RING_DATA_W{1'b0}}
  };

  wire m_ring_rsp_valid;
  wire [CF_W-1:0] m_ring_rsp_flit;
  wire m_ring_dat_valid;
  wire [DF_W-1:0] m_ring_dat_flit;
  wire [AXI_ID_W-1:0] m_axi_awid;
  wire [PA_W-1:0] m_axi_awaddr;
  wire m_axi_awvalid;
  wire [255:0] m_axi_wdata;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [AXI_ID_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire m_axi_arvalid;
  wire m_axi_rready;

  zl2_mem #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .BRIDGE_ID(0),
      .AXI_ID_W(AXI_ID_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_ring_rsp_valid(m_ring_rsp_valid),
      .m_ring_rsp_ready(m_ring_rsp_ready),
      .m_ring_rsp_flit(m_ring_rsp_flit),
      .m_ring_dat_valid(m_ring_dat_valid),
      .m_ring_dat_ready(m_ring_dat_ready),
      .m_ring_dat_flit(m_ring_dat_flit),
      .s_ring_ctrl_valid(s_ring_ctrl_valid),
      .s_ring_ctrl_flit(s_ring_ctrl_flit),
      .s_ring_data_valid(s_ring_data_valid),
      .s_ring_data_flit(s_ring_data_flit),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awlock(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awqos(),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arlock(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arqos(),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(256'd0),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_err_valid(),
      .m_err_cause(),
      .m_err_addr(),
      .m_err_causes(),
      .m_err_count()
  );

  // Handshakes
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire rsp_fire = m_ring_rsp_valid && m_ring_rsp_ready;
  wire [LINE_ADDR_W-1:0] ar_line = m_axi_araddr[PA_W-1:LINE_OFFSET_W];
  wire [LINE_ADDR_W-1:0] aw_line = m_axi_awaddr[PA_W-1:LINE_OFFSET_W];

  // Credits the banks hold: four reads and one line of write-back each
  reg [2:0] reads_held_reg[0:NUM_BANKS-1];
  reg [NUM_BANKS-1:0] write_held_reg;
  reg [NUM_BANKS-1:0] read_arrive_bank[0:1];
  reg [NUM_BANKS-1:0] write_arrive_bank[0:1];
  reg [NUM_BANKS-1:0] credit_back;
  reg [NUM_BANKS-1:0] ack_back;
  integer arrive_bank;
  integer held_bank;
  integer credit_bank;

  always @(*) begin
    for (arrive_bank = 0; arrive_bank < NUM_BANKS; arrive_bank = arrive_bank + 1) begin
      read_arrive_bank[0][arrive_bank] = s_ring_ctrl_valid[0] && read_bank[0] == arrive_bank;
      read_arrive_bank[1][arrive_bank] = s_ring_ctrl_valid[1] && read_bank[1] == arrive_bank;
      write_arrive_bank[0][arrive_bank] = s_ring_data_valid[0] && write_bank[0] == arrive_bank;
      write_arrive_bank[1][arrive_bank] = s_ring_data_valid[1] && write_bank[1] == arrive_bank;
      credit_back[arrive_bank] = rsp_fire && m_ring_rsp_flit[CF_OP_LSB+:OP_W] == OP_CREDIT
          && m_ring_rsp_flit[CF_DST_LSB+:EP_W] == bank_ep(arrive_bank);
      ack_back[arrive_bank] = rsp_fire && m_ring_rsp_flit[CF_OP_LSB+:OP_W] == OP_WR_ACK
          && m_ring_rsp_flit[CF_DST_LSB+:EP_W] == bank_ep(arrive_bank);
    end
  end

  always @(posedge clk) begin
    for (held_bank = 0; held_bank < NUM_BANKS; held_bank = held_bank + 1) begin
      if (!rst_n) begin
        reads_held_reg[held_bank] <= 3'd0;
        write_held_reg[held_bank] <= 1'b0;
      end else begin
        reads_held_reg[held_bank] <= reads_held_reg[held_bank] + read_arrive_bank[0][held_bank]
            + read_arrive_bank[1][held_bank] - credit_back[held_bank];
        if (write_arrive_bank[0][held_bank] || write_arrive_bank[1][held_bank]) begin
          write_held_reg[held_bank] <= 1'b1;
        end else if (ack_back[held_bank]) begin
          write_held_reg[held_bank] <= 1'b0;
        end
      end
    end
  end

  always @(*) begin
    for (credit_bank = 0; credit_bank < NUM_BANKS; credit_bank = credit_bank + 1) begin
      assume (reads_held_reg[credit_bank] + read_arrive_bank[0][credit_bank] + read_arrive_bank[1][credit_bank]
              <= CREDITS_BANK_BRIDGE);
      assume (!(write_held_reg[credit_bank] && (write_arrive_bank[0][credit_bank] || write_arrive_bank[1][credit_bank])));
      assume (!(write_arrive_bank[0][credit_bank] && write_arrive_bank[1][credit_bank]));
    end
  end

  // AXI IDs in use, and which of them carry the watched line
  reg [AXI_IDS-1:0] read_busy_reg;
  reg [AXI_IDS-1:0] read_beat_reg;
  reg [AXI_IDS-1:0] read_watch_reg;
  reg [AXI_IDS-1:0] write_busy_reg;
  reg [AXI_IDS-1:0] write_watch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg  <= {AXI_IDS{1'b0}};
      read_beat_reg  <= {AXI_IDS{1'b0}};
      write_busy_reg <= {AXI_IDS{1'b0}};
    end else begin
      if (r_fire) begin
        read_beat_reg[m_axi_rid] <= !m_axi_rlast;
        if (m_axi_rlast) read_busy_reg[m_axi_rid] <= 1'b0;
      end
      if (ar_fire) begin
        read_busy_reg[m_axi_arid]  <= 1'b1;
        read_watch_reg[m_axi_arid] <= ar_line == watch_line;
      end
      if (b_fire) write_busy_reg[m_axi_bid] <= 1'b0;
      if (aw_fire) begin
        write_busy_reg[m_axi_awid]  <= 1'b1;
        write_watch_reg[m_axi_awid] <= aw_line == watch_line;
      end
    end
  end

  // The memory answers only IDs in use, with two beats per read
  always @(*) begin
    if (m_axi_rvalid) begin
      assume (read_busy_reg[m_axi_rid]);
      assume (m_axi_rlast == read_beat_reg[m_axi_rid]);
    end
    if (m_axi_bvalid) assume (write_busy_reg[m_axi_bid]);
  end

  // A write of the watched line that arrived two or more cycles ago, before
  // any read issued now could see it, until the next B of that line. A write
  // is at least four cycles from its arrival to its B.
  wire [1:0] watch_arrive = {
    s_ring_data_valid[1] && write_line_1 == watch_line,
    s_ring_data_valid[0] && write_line_0 == watch_line
  };
  wire watch_b = b_fire && write_busy_reg[m_axi_bid] && write_watch_reg[m_axi_bid];
  reg watch_arrive_reg;
  reg old_write_reg;
  reg ar_waiting_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_arrive_reg <= 1'b0;
      old_write_reg <= 1'b0;
      ar_waiting_reg <= 1'b0;
    end else begin
      watch_arrive_reg <= |watch_arrive;
      if (watch_arrive_reg) old_write_reg <= 1'b1;
      else if (watch_b) old_write_reg <= 1'b0;
      ar_waiting_reg <= m_axi_arvalid && !m_axi_arready;
    end
  end

  wire ar_new = m_axi_arvalid && !ar_waiting_reg;

  reg  watch_b_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_b_seen_reg <= 1'b0;
    end else if (watch_b) begin
      watch_b_seen_reg <= 1'b1;
    end
  end
  // Reads in the bridge and not yet taken on AR, and of those the ones that
  // arrived before a read of the watched line that met a held write
  wire [1:0] read_arrive_count = {1'b0, s_ring_ctrl_valid[0]} + {1'b0, s_ring_ctrl_valid[1]};
  reg [5:0] reads_inside_reg;
  reg [5:0] reads_ahead_reg;
  reg held_read_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_inside_reg <= 6'd0;
      held_read_reg <= 1'b0;
    end else begin
      reads_inside_reg <= reads_inside_reg + {4'd0, read_arrive_count} - {5'd0, ar_fire};
      if (!held_read_reg && s_ring_ctrl_valid[0] && read_line_0 == watch_line && old_write_reg) begin
        held_read_reg   <= 1'b1;
        reads_ahead_reg <= reads_inside_reg - {5'd0, ar_fire};
      end else if (held_read_reg && ar_fire) begin
        if (ar_line == watch_line) held_read_reg <= 1'b0;
        if (reads_ahead_reg != 6'd0) reads_ahead_reg <= reads_ahead_reg - 6'd1;
      end
    end
  end

  wire read_watch_axi = |(read_busy_reg & read_watch_reg);
  wire write_watch_axi = |(write_busy_reg & write_watch_reg);

  // Bridge state for the order proof. Yosys reads no hierarchical names, and
  // the order task connects these wires to the flattened registers instead.
  localparam WB_SLOTS = 2 * NUM_BANKS;
  localparam SLOT_W = BANK_W + 1;

  wire [WB_SLOTS-1:0] slot_valid_probe;
  wire [WB_SLOTS-1:0] slot_issued_probe;
  wire [WB_SLOTS-1:0] slot_beats_probe;
  wire [WB_SLOTS*LINE_ADDR_W-1:0] slot_addr_probe;
  wire [NUM_BANKS-1:0] fill_half_probe;
  wire [NUM_BANKS-1:0] ack_owed_probe;
  wire [NUM_BANKS-1:0] ack_half_probe;
  wire [AXI_IDS-1:0] write_id_busy_probe;
  wire [AXI_IDS*LINE_ADDR_W-1:0] write_id_addr_probe;
  wire [AXI_IDS-1:0] read_id_busy_probe;
  wire [AXI_IDS*LINE_ADDR_W-1:0] read_id_addr_probe;
  wire candidate_valid_probe;
  wire [SLOT_W-1:0] candidate_slot_probe;
  wire [LINE_ADDR_W-1:0] candidate_addr_probe;
  wire [WB_SLOTS*SLOT_W-1:0] drain_slot_probe;
  wire [SLOT_W-1:0] drain_read_probe;
  wire [SLOT_W-1:0] drain_write_probe;
  wire [SLOT_W:0] drain_count_probe;

`ifdef ZL2_MEM_ORDER
  // A slot's write has no AXI ID until its AW is issued. From then on the
  // slot waits in the drain order, once.
  reg [WB_SLOTS-1:0] slot_unissued;
  reg [WB_SLOTS-1:0] slot_in_drain;
  reg [WB_SLOTS-1:0] drain_once;
  reg [WB_SLOTS-1:0] slot_watch;
  reg [AXI_IDS-1:0] id_watch;
  reg [AXI_IDS-1:0] read_id_watch;
  reg [NUM_BANKS-1:0] slot_free_for_bank;
  reg [NUM_BANKS-1:0] ack_in_flight;
  reg [3:0] drain_hits;
  reg [SLOT_W-1:0] drain_pos;
  integer slot_index;
  integer entry;
  integer id_index;
  integer bank_index;

  always @(*) begin
    for (slot_index = 0; slot_index < WB_SLOTS; slot_index = slot_index + 1) begin
      slot_unissued[slot_index] = !slot_issued_probe[slot_index]
          || (candidate_valid_probe && candidate_slot_probe == slot_index);
      slot_in_drain[slot_index] = slot_valid_probe[slot_index] && !slot_unissued[slot_index];
      slot_watch[slot_index] = slot_valid_probe[slot_index] && slot_unissued[slot_index]
          && slot_addr_probe[slot_index*LINE_ADDR_W+:LINE_ADDR_W] == watch_line;
      drain_hits = 4'd0;
      for (entry = 0; entry < WB_SLOTS; entry = entry + 1) begin
        drain_pos = drain_read_probe + entry[SLOT_W-1:0];
        if (entry < drain_count_probe
            && drain_slot_probe[drain_pos*SLOT_W+:SLOT_W] == slot_index) begin
          drain_hits = drain_hits + 4'd1;
        end
      end
      drain_once[slot_index] = drain_hits == {3'd0, slot_in_drain[slot_index]};
    end
    for (id_index = 0; id_index < AXI_IDS; id_index = id_index + 1) begin
      id_watch[id_index] = write_id_busy_probe[id_index]
          && write_id_addr_probe[id_index*LINE_ADDR_W+:LINE_ADDR_W] == watch_line;
      read_id_watch[id_index] = read_id_busy_probe[id_index]
          && read_id_addr_probe[id_index*LINE_ADDR_W+:LINE_ADDR_W] == watch_line;
    end
    for (bank_index = 0; bank_index < NUM_BANKS; bank_index = bank_index + 1) begin
      slot_free_for_bank[bank_index] = !slot_valid_probe[2*bank_index+fill_half_probe[bank_index]];
      ack_in_flight[bank_index] = m_ring_rsp_valid
          && m_ring_rsp_flit[CF_OP_LSB+:OP_W] == OP_WR_ACK
          && m_ring_rsp_flit[CF_DST_LSB+:EP_W] == bank_ep(bank_index);
    end
  end

  // Strengthening invariants of the order proof
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      inv_slot_flags : assert ((slot_issued_probe & ~slot_valid_probe) == 0
                                && slot_beats_probe == slot_valid_probe);
      inv_candidate : assert (!candidate_valid_probe
          || (slot_valid_probe[candidate_slot_probe] && slot_issued_probe[candidate_slot_probe]
              && candidate_addr_probe
                 == slot_addr_probe[candidate_slot_probe*LINE_ADDR_W+:LINE_ADDR_W]));
      inv_drain_count : assert (drain_count_probe <= WB_SLOTS
          && drain_write_probe == drain_read_probe + drain_count_probe[SLOT_W-1:0]);
      inv_drain_once : assert (&drain_once);
      inv_next_slot_free : assert ((slot_free_for_bank | ack_owed_probe) == {NUM_BANKS{1'b1}});
      inv_ack_half : assert (((ack_half_probe ^ fill_half_probe) | ~ack_owed_probe)
                              == {NUM_BANKS{1'b1}});
      inv_ack_held : assert ((ack_owed_probe & ~write_held_reg) == 0);
      inv_ack_once : assert ((ack_in_flight & ~write_held_reg) == 0
                              && (ack_in_flight & ack_owed_probe) == 0);
      inv_write_ids_seen : assert ((write_busy_reg & ~write_id_busy_probe) == 0);
      inv_write_id_pending : assert ((write_id_busy_probe & ~write_busy_reg) == 0
          || (m_axi_awvalid && (write_id_busy_probe & ~write_busy_reg) == 1 << m_axi_awid));
      inv_aw : assert (!m_axi_awvalid
          || (write_id_busy_probe[m_axi_awid] && !write_busy_reg[m_axi_awid]
              && aw_line == write_id_addr_probe[m_axi_awid*LINE_ADDR_W+:LINE_ADDR_W]));
      inv_read_ids_seen : assert ((read_busy_reg & ~read_id_busy_probe) == 0);
      inv_read_id_pending : assert ((read_id_busy_probe & ~read_busy_reg) == 0
          || (m_axi_arvalid && (read_id_busy_probe & ~read_busy_reg) == 1 << m_axi_arid));
      inv_ar : assert (!m_axi_arvalid
          || (read_id_busy_probe[m_axi_arid] && !read_busy_reg[m_axi_arid]
              && ar_line == read_id_addr_probe[m_axi_arid*LINE_ADDR_W+:LINE_ADDR_W]));
      inv_read_watch_flags : assert (((read_watch_reg ^ read_id_watch) & read_busy_reg) == 0);
      inv_write_watch_flags : assert (((write_watch_reg ^ id_watch) & write_busy_reg) == 0);
      inv_write_pending : assert (!old_write_reg || slot_watch != 0 || id_watch != 0);
    end
  end
`endif

  // Properties
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      ar_id_unique : assert (!(ar_fire && read_busy_reg[m_axi_arid]));
      aw_id_unique : assert (!(aw_fire && write_busy_reg[m_axi_awid]));
`ifndef ZL2_FORMAL_IDS
      read_not_over_write : assert (!(m_axi_arvalid && ar_line == watch_line && write_watch_axi));
      write_not_over_read :
      assert (!(m_axi_awvalid && aw_line == watch_line
                && (read_watch_axi || (m_axi_arvalid && ar_line == watch_line))));
      read_after_write_hold : assert (!(ar_new && ar_line == watch_line && old_write_reg));
`endif
    end
  end

  // Reachability: a read of the watched line arrives behind its write and
  // goes out after the write's B, a write waits behind a read, and a read of
  // another line goes out while the held read waits with no read ahead of it
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      read_behind_write :
      cover (s_ring_ctrl_valid[0] && read_line_0 == watch_line && old_write_reg);
      read_after_b : cover (ar_new && ar_line == watch_line && watch_b_seen_reg);
      write_behind_read :
      cover (s_ring_data_valid[0] && write_line_0 == watch_line && read_watch_axi);
      read_passes_held :
      cover (ar_fire && ar_line != watch_line && held_read_reg && reads_ahead_reg == 6'd0);
    end
  end

endmodule
