// Handshake, credit, order, error and reset checks for zl2_mem.
module zl2_mem_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter BRIDGE_ID = 0,
    parameter CF_BITS = 118,
    parameter DF_BITS = 678,
    parameter QUEUE_COUNT_BITS = 7
) (
    input logic clk,
    input logic rst_n,
    input logic m_ring_rsp_valid,
    input logic m_ring_rsp_ready,
    input logic [CF_BITS-1:0] m_ring_rsp_flit,
    input logic m_ring_dat_valid,
    input logic m_ring_dat_ready,
    input logic [DF_BITS-1:0] m_ring_dat_flit,
    input logic [1:0] s_ring_ctrl_valid,
    input logic [2*CF_BITS-1:0] s_ring_ctrl_flit,
    input logic [1:0] s_ring_data_valid,
    input logic [2*DF_BITS-1:0] s_ring_data_flit,
    input logic [3:0] m_axi_awid,
    input logic [43:0] m_axi_awaddr,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [255:0] m_axi_wdata,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [3:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [3:0] m_axi_arid,
    input logic [43:0] m_axi_araddr,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [3:0] m_axi_rid,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_err_valid,
    input logic [3:0] m_err_cause,
    input logic [37:0] m_err_addr,
    input logic [7:0] m_err_causes,
    input logic [2:0] m_err_count,
    input logic [QUEUE_COUNT_BITS-1:0] rq_count_reg
);

  `include "zl2_defs.vh"

  localparam READ_QUEUE_DEPTH = NUM_BANKS * CREDITS_BANK_BRIDGE;
  localparam COUNT_W = 4;

  // Checks start with the first reset, because the simulator may evaluate
  // a clock edge on random state before the testbench drives rst_n
  logic armed = 1'b0;
  logic off;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  assign off = !rst_n || !armed;

  // Valid held with a stable payload until ready
  a_aw_stable :
  assert property (@(posedge clk) disable iff (off)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable({m_axi_awid, m_axi_awaddr}));

  a_w_stable :
  assert property (@(posedge clk) disable iff (off)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wlast}));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (off)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable({m_axi_arid, m_axi_araddr}));

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (off)
      m_ring_rsp_valid && !m_ring_rsp_ready |=> m_ring_rsp_valid && $stable(m_ring_rsp_flit));

  a_dat_stable :
  assert property (@(posedge clk) disable iff (off)
      m_ring_dat_valid && !m_ring_dat_ready |=> m_ring_dat_valid && $stable(m_ring_dat_flit));

  // Nothing offered or taken while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) armed && !rst_n && $past(!rst_n) |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_rready && !m_axi_bready
      && !m_ring_rsp_valid && !m_ring_dat_valid);

  // Every write burst is two beats, the second one last
  logic w_second_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_second_reg <= 1'b0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      w_second_reg <= !w_second_reg;
    end
  end

  a_wlast_second :
  assert property (@(posedge clk) disable iff (off)
      m_axi_wvalid |-> m_axi_wlast == w_second_reg);

  // The read queue never overflows
  a_queue_bound :
  assert property (@(posedge clk) disable iff (off) rq_count_reg <= READ_QUEUE_DEPTH);

  // Credits per bank: reads arrived less credits returned, and write beats
  // arrived less WR_ACKs, never pass what the bank was granted
  function automatic int ep_bank_index(input logic [EP_W-1:0] endpoint);
    int stop;
    int cluster;
    stop = endpoint[EP_W-1:PORT_W];
    cluster = (stop < HALF_STOP_I) ? stop - 1 : stop - 2;
    return cluster * 2 + ((endpoint[PORT_W-1:0] == PORT_BANK_ODD) ? 1 : 0);
  endfunction

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      logic [COUNT_W-1:0] reads_held_reg;
      logic [COUNT_W-1:0] beats_held_reg;
      logic [1:0] read_arrivals;
      logic [1:0] beat_arrivals;
      logic credit_back;
      logic ack_back;

      always_comb begin
        read_arrivals = '0;
        beat_arrivals = '0;
        for (int port = 0; port < 2; port++) begin
          if (s_ring_ctrl_valid[port]
              && s_ring_ctrl_flit[port*CF_W+CF_OP_LSB+:OP_W] == OP_MEM_RD
              && ep_bank_index(s_ring_ctrl_flit[port*CF_W+CF_SRC_LSB+:EP_W]) == bank) begin
            read_arrivals = read_arrivals + 1'b1;
          end
          if (s_ring_data_valid[port]
              && s_ring_data_flit[port*DF_W+RING_DATA_W+DH_OP_LSB+:OP_W] == OP_MEM_WR
              && ep_bank_index(s_ring_data_flit[port*DF_W+RING_DATA_W+DH_SRC_LSB+:EP_W]) == bank)
          begin
            beat_arrivals = beat_arrivals + 1'b1;
          end
        end
        credit_back = m_ring_rsp_valid && m_ring_rsp_ready
            && m_ring_rsp_flit[CF_OP_LSB+:OP_W] == OP_CREDIT
            && m_ring_rsp_flit[CF_DST_LSB+:EP_W] == bank_ep(bank);
        ack_back = m_ring_rsp_valid && m_ring_rsp_ready
            && m_ring_rsp_flit[CF_OP_LSB+:OP_W] == OP_WR_ACK
            && m_ring_rsp_flit[CF_DST_LSB+:EP_W] == bank_ep(bank);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          reads_held_reg <= '0;
          beats_held_reg <= '0;
        end else begin
          reads_held_reg <= reads_held_reg + read_arrivals - credit_back;
          beats_held_reg <= beats_held_reg + beat_arrivals - (ack_back ? BEATS_PER_LINE : 0);
        end
      end

      a_read_credits :
      assert property (@(posedge clk) disable iff (off)
          reads_held_reg <= CREDITS_BANK_BRIDGE);

      a_write_credits :
      assert property (@(posedge clk) disable iff (off)
          beats_held_reg <= CREDITS_WRITEBACK * BEATS_PER_LINE);

      a_credit_owed :
      assert property (@(posedge clk) disable iff (off)
          credit_back |-> reads_held_reg != 0);

      a_ack_owed :
      assert property (@(posedge clk) disable iff (off)
          ack_back |-> beats_held_reg == BEATS_PER_LINE);
    end
  endgenerate

  // AXI ordering, also proved in dv/formal/zl2_mem_formal.sv. Every ID is
  // used by one read and one write at a time, a line is never read and
  // written on AXI at once, and a read never issues while a write of its line
  // that came in two or more cycles earlier waits for its B.
  localparam AXI_IDS = 16;

  logic [AXI_IDS-1:0] axi_read_busy_reg;
  logic [AXI_IDS-1:0] axi_write_busy_reg;
  logic [LINE_ADDR_W-1:0] axi_read_line_reg[AXI_IDS];
  logic [LINE_ADDR_W-1:0] axi_write_line_reg[AXI_IDS];
  logic [LINE_ADDR_W-1:0] ar_line;
  logic [LINE_ADDR_W-1:0] aw_line;
  logic ar_fire;
  logic aw_fire;

  assign ar_line = m_axi_araddr[PA_W-1:LINE_OFFSET_W];
  assign aw_line = m_axi_awaddr[PA_W-1:LINE_OFFSET_W];
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_read_busy_reg  <= '0;
      axi_write_busy_reg <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) axi_read_busy_reg[m_axi_rid] <= 1'b0;
      if (ar_fire) begin
        axi_read_busy_reg[m_axi_arid] <= 1'b1;
        axi_read_line_reg[m_axi_arid] <= ar_line;
      end
      if (m_axi_bvalid && m_axi_bready) axi_write_busy_reg[m_axi_bid] <= 1'b0;
      if (aw_fire) begin
        axi_write_busy_reg[m_axi_awid] <= 1'b1;
        axi_write_line_reg[m_axi_awid] <= aw_line;
      end
    end
  end

  function automatic logic line_on_axi(input logic [AXI_IDS-1:0] busy,
                                       input logic [LINE_ADDR_W-1:0] lines[AXI_IDS],
                                       input logic [LINE_ADDR_W-1:0] line);
    line_on_axi = 1'b0;
    for (int id = 0; id < AXI_IDS; id++) begin
      if (busy[id] && lines[id] == line) line_on_axi = 1'b1;
    end
  endfunction

  a_ar_id_unique :
  assert property (@(posedge clk) disable iff (off) ar_fire |-> !axi_read_busy_reg[m_axi_arid]);

  a_aw_id_unique :
  assert property (@(posedge clk) disable iff (off) aw_fire |-> !axi_write_busy_reg[m_axi_awid]);

  a_read_not_over_write :
  assert property (@(posedge clk) disable iff (off)
      m_axi_arvalid |-> !line_on_axi(axi_write_busy_reg, axi_write_line_reg, ar_line));

  a_write_not_over_read :
  assert property (@(posedge clk) disable iff (off)
      m_axi_awvalid |-> !line_on_axi(axi_read_busy_reg, axi_read_line_reg, aw_line)
      && !(m_axi_arvalid && ar_line == aw_line));

  // The read-after-write hold watches one line at a time, taken from a
  // MEM_WR that arrives while no write of the last watched line is held
  logic [LINE_ADDR_W-1:0] watch_line_reg;
  logic watch_arrive_reg;
  logic old_write_reg;
  logic ar_waiting_reg;
  logic [1:0] watch_arrive;
  logic [1:0] write_arrive;
  logic watch_b;
  logic watch_idle;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      write_arrive[port] = s_ring_data_valid[port]
          && s_ring_data_flit[port*DF_W+RING_DATA_W+DH_OP_LSB+:OP_W] == OP_MEM_WR;
      watch_arrive[port] = write_arrive[port]
          && s_ring_data_flit[port*DF_W+RING_DATA_W+DH_ADDR_LSB+:LINE_ADDR_W] == watch_line_reg;
    end
    watch_b = m_axi_bvalid && m_axi_bready && axi_write_busy_reg[m_axi_bid]
        && axi_write_line_reg[m_axi_bid] == watch_line_reg;
    watch_idle = !old_write_reg && !watch_arrive_reg && !(|watch_arrive);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_arrive_reg <= 1'b0;
      old_write_reg <= 1'b0;
      ar_waiting_reg <= 1'b0;
    end else begin
      watch_arrive_reg <= |watch_arrive || (watch_idle && write_arrive[0]);
      if (watch_arrive_reg) old_write_reg <= 1'b1;
      else if (watch_b) old_write_reg <= 1'b0;
      ar_waiting_reg <= m_axi_arvalid && !m_axi_arready;
    end
    if (watch_idle && write_arrive[0]) begin
      watch_line_reg <= s_ring_data_flit[RING_DATA_W+DH_ADDR_LSB+:LINE_ADDR_W];
    end
  end

  a_read_after_write_hold :
  assert property (@(posedge clk) disable iff (off)
      m_axi_arvalid && !ar_waiting_reg && ar_line == watch_line_reg |-> !old_write_reg);

  // Every AXI error is one error event in the next cycle. A read burst fails
  // if any of its beats does, and of a read and a write error in one cycle the
  // read error comes first and carries its line.
  localparam CAUSE_AXI_READ = 3;
  localparam CAUSE_AXI_WRITE = 4;

  logic [AXI_IDS-1:0] axi_read_failed_reg;
  logic read_failed_reg;
  logic write_failed_reg;
  logic [LINE_ADDR_W-1:0] failed_line_reg;
  logic r_fire;
  logic read_failed;
  logic write_failed;
  logic [ERR_CAUSES-1:0] failed_causes;

  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign read_failed = r_fire && m_axi_rlast
      && (m_axi_rresp != 2'b00 || axi_read_failed_reg[m_axi_rid]);
  assign write_failed = m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi_read_failed_reg <= '0;
      read_failed_reg <= 1'b0;
      write_failed_reg <= 1'b0;
    end else begin
      if (r_fire) begin
        axi_read_failed_reg[m_axi_rid] <= !m_axi_rlast
            && (m_axi_rresp != 2'b00 || axi_read_failed_reg[m_axi_rid]);
      end
      read_failed_reg  <= read_failed;
      write_failed_reg <= write_failed;
    end
    failed_line_reg <= read_failed ? axi_read_line_reg[m_axi_rid] : axi_write_line_reg[m_axi_bid];
  end

  always_comb begin
    failed_causes = '0;
    failed_causes[CAUSE_AXI_READ] = read_failed_reg;
    failed_causes[CAUSE_AXI_WRITE] = write_failed_reg;
  end

  a_error_events :
  assert property (@(posedge clk) disable iff (off)
      m_err_valid == (read_failed_reg || write_failed_reg) && m_err_causes == failed_causes
      && m_err_count == read_failed_reg + write_failed_reg);

  a_error_first :
  assert property (@(posedge clk) disable iff (off)
      m_err_valid |-> m_err_addr == failed_line_reg
      && m_err_cause == (read_failed_reg ? CAUSE_AXI_READ : CAUSE_AXI_WRITE));

endmodule

bind zl2_mem zl2_mem_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES),
    .BRIDGE_ID(BRIDGE_ID),
    .CF_BITS(CF_W),
    .DF_BITS(DF_W),
    .QUEUE_COUNT_BITS(RQ_COUNT_W)
) u_mem_checker (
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
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_err_valid(m_err_valid),
    .m_err_cause(m_err_cause),
    .m_err_addr(m_err_addr),
    .m_err_causes(m_err_causes),
    .m_err_count(m_err_count),
    .rq_count_reg(rq_count_reg)
);

// Write buffer and AW bookkeeping that the order proof relies on
module zl2_mem_write_checker #(
    parameter NUM_BANKS = 16,
    parameter ADDR_BITS = 38
) (
    input logic clk,
    input logic rst_n,
    input logic [2*NUM_BANKS-1:0] slot_valid,
    input logic [2*NUM_BANKS-1:0] slot_issued,
    input logic [2*NUM_BANKS-1:0] slot_full,
    input logic candidate_valid,
    input logic [$clog2(2*NUM_BANKS)-1:0] candidate_slot,
    input logic [ADDR_BITS-1:0] candidate_addr,
    input logic [ADDR_BITS-1:0] candidate_slot_addr,
    input logic [NUM_BANKS-1:0] fill_half,
    input logic [NUM_BANKS-1:0] ack_owed,
    input logic [NUM_BANKS-1:0] ack_half,
    input logic aw_valid,
    input logic aw_entry_busy,
    input logic [ADDR_BITS-1:0] aw_addr,
    input logic [ADDR_BITS-1:0] aw_entry_addr
);

  logic armed = 1'b0;
  logic off;
  logic [NUM_BANKS-1:0] next_slot_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  assign off = !rst_n || !armed;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      next_slot_full[bank] = slot_full[2*bank+fill_half[bank]];
    end
  end

  a_issued_slot_valid :
  assert property (@(posedge clk) disable iff (off) (slot_issued & ~slot_valid) == 0);

  a_full_slot_valid :
  assert property (@(posedge clk) disable iff (off) (slot_full & ~slot_valid) == 0);

  a_candidate_slot :
  assert property (@(posedge clk) disable iff (off)
      candidate_valid |-> slot_valid[candidate_slot] && slot_issued[candidate_slot]
      && candidate_addr == candidate_slot_addr);

  a_ack_half :
  assert property (@(posedge clk) disable iff (off) (ack_owed & ~(ack_half ^ fill_half)) == 0);

  a_next_slot_not_full :
  assert property (@(posedge clk) disable iff (off) (next_slot_full & ~ack_owed) == 0);

  a_aw_entry :
  assert property (@(posedge clk) disable iff (off)
      aw_valid |-> aw_entry_busy && aw_addr == aw_entry_addr);

endmodule

bind zl2_mem_write_control zl2_mem_write_checker #(
    .NUM_BANKS(NUM_BANKS),
    .ADDR_BITS(LINE_ADDR_W)
) u_write_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot_valid(slot_valid_reg),
    .slot_issued(slot_issued_reg),
    .slot_full(slot_full),
    .candidate_valid(candidate_valid_reg),
    .candidate_slot(candidate_slot_reg),
    .candidate_addr(candidate_addr_reg),
    .candidate_slot_addr(slot_addr_reg[candidate_slot_reg]),
    .fill_half(fill_half_reg),
    .ack_owed(ack_owed_reg),
    .ack_half(ack_half_reg),
    .aw_valid(aw_valid_reg),
    .aw_entry_busy(write_busy_reg[aw_id_reg]),
    .aw_addr(aw_addr_reg),
    .aw_entry_addr(write_addr_reg[aw_id_reg])
);

// A pending AR names a busy read ID that holds its line, and a read passes
// the parked read only if its line differs
module zl2_mem_read_checker #(
    parameter ADDR_BITS = 38
) (
    input logic clk,
    input logic rst_n,
    input logic ar_valid,
    input logic ar_entry_busy,
    input logic [ADDR_BITS-1:0] ar_addr,
    input logic [ADDR_BITS-1:0] ar_entry_addr,
    input logic park_valid,
    input logic [ADDR_BITS-1:0] park_addr,
    input logic head_issue,
    input logic [ADDR_BITS-1:0] head_addr
);

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  a_ar_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ar_valid |-> ar_entry_busy && ar_addr == ar_entry_addr);

  a_pass_other_line :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      head_issue && park_valid |-> head_addr != park_addr);

endmodule

bind zl2_mem zl2_mem_read_checker #(
    .ADDR_BITS(LINE_ADDR_W)
) u_read_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ar_valid(ar_valid_reg),
    .ar_entry_busy(read_busy_reg[ar_id_reg]),
    .ar_addr(ar_addr_reg),
    .ar_entry_addr(read_addr_reg[ar_id_reg]),
    .park_valid(park_valid_reg),
    .park_addr(park_addr),
    .head_issue(head_issue),
    .head_addr(rq_head_addr)
);
