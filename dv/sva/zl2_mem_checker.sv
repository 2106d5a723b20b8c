// Handshake, credit and reset checks for zl2_mem.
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
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [3:0] m_axi_arid,
    input logic [43:0] m_axi_araddr,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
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
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .rq_count_reg(rq_count_reg)
);
