// Assertions for zl2_mshr
module zl2_mshr_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic s_miss_valid,
    input logic s_miss_ready,
    input logic [CF_W-1:0] s_miss_flit,
    input logic miss_valid,
    input logic [CF_W-1:0] miss_flit,
    input logic [1:0] s_rsp_valid,
    input logic [2*CF_W-1:0] s_rsp_flit,
    input logic m_req_valid,
    input logic m_req_ready,
    input logic [CF_W-1:0] m_req_flit,
    input logic m_rsp_valid,
    input logic m_rsp_ready,
    input logic [CF_W-1:0] m_rsp_flit,
    input logic m_dat_valid,
    input logic m_dat_ready,
    input logic [DF_W-1:0] m_dat_flit,
    input logic fwd_valid,
    input logic fwd_ready,
    input logic [PAGE_W-1:0] fwd_page,
    input logic fwd_rsp_valid,
    input logic lookup_pending,
    input logic lookup_ready_in,
    input logic lookup_issue,
    input logic stage_valid_reg,
    input logic dat_ready_in,
    input logic [2:0] mem_credit_reg[0:1],
    input logic [2:0] state_reg[0:15],
    input logic [LINE_ADDR_W-1:0] line_reg[0:15],
    input logic [15:0] line_match,
    input logic [15:0] fill_sent_reg
);

  `include "zl2_defs.vh"

  // Valid and payload hold until taken
  a_miss_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_miss_valid && !s_miss_ready |=> s_miss_valid && $stable(s_miss_flit));

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(m_req_flit));

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid && !m_rsp_ready |=> m_rsp_valid && $stable(m_rsp_flit));

  a_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_valid && !m_dat_ready |=> m_dat_valid && $stable(m_dat_flit));

  a_fwd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_valid && !fwd_ready |=> fwd_valid && $stable(fwd_page));

  // Internal queues never overflow
  a_lookup_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_rsp_valid |-> lookup_pending);

  a_lookup_room :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_issue |-> lookup_ready_in);

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_reg |-> dat_ready_in);

  // A MISS at the head of the input queue only ever meets an entry whose
  // fill is on its way, because the pending-miss record at the live bank
  // stays open until the fill is acked
  a_miss_meets_sent_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_valid && miss_flit[CF_OP_LSB+:OP_W] == OP_MISS |-> (line_match & ~fill_sent_reg) == '0);

  // Memory read credits
  for (genvar b = 0; b < 2; b++) begin : g_bridge
    a_mem_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) mem_credit_reg[b] <= 3'd4);
  end

  // At most one entry per OS line
  for (genvar i = 0; i < 16; i++) begin : g_entry_a
    for (genvar j = i + 1; j < 16; j++) begin : g_entry_b
      a_one_entry_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(state_reg[i] != 3'd0 && state_reg[j] != 3'd0 && line_reg[i] == line_reg[j]));
    end
  end

  // One memory read per OS line in flight, from its MEM_RD to the FILL_ACK
  // of its entry, and the entry's fill carries that line. Also proved in
  // dv/formal/zl2_mshr_formal.sv.
  logic [15:0] read_open_reg;
  logic [LINE_ADDR_W-1:0] read_line_reg[16];
  logic [15:0] fill_acked;
  logic read_fire;
  logic fill_fire;
  logic [LINE_ADDR_W-1:0] read_line;
  logic [3:0] read_index;
  logic [3:0] fill_index;
  logic read_line_open;

  always_comb begin
    read_fire = m_req_valid && m_req_ready && m_req_flit[CF_OP_LSB+:OP_W] == OP_MEM_RD;
    read_line = m_req_flit[CF_ADDR_LSB+:LINE_ADDR_W];
    read_index = m_req_flit[CF_TXN_LSB+:4];
    fill_fire = m_dat_valid && m_dat_ready;
    fill_index = m_dat_flit[RING_DATA_W+DH_AUX_LSB+FILL_MSHR_LSB+:4];
    fill_acked = '0;
    for (int port = 0; port < 2; port++) begin
      if (s_rsp_valid[port] && s_rsp_flit[port*CF_W+CF_OP_LSB+:OP_W] == OP_FILL_ACK) begin
        fill_acked[s_rsp_flit[port*CF_W+CF_TXN_LSB+:4]] = 1'b1;
      end
    end
    read_line_open = 1'b0;
    for (int index = 0; index < 16; index++) begin
      if (read_open_reg[index] && read_line_reg[index] == read_line) read_line_open = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_reg <= '0;
    end else begin
      read_open_reg <= read_open_reg & ~fill_acked;
      if (read_fire) read_open_reg[read_index] <= 1'b1;
    end
    if (read_fire) read_line_reg[read_index] <= read_line;
  end

  a_one_read_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> !read_line_open);

  a_fill_of_read_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_fire && read_open_reg[fill_index]
      |-> m_dat_flit[RING_DATA_W+DH_ADDR_LSB+:LINE_ADDR_W] == read_line_reg[fill_index]);

endmodule

bind zl2_mshr zl2_mshr_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_mshr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_miss_valid(s_miss_valid),
    .s_miss_ready(s_miss_ready),
    .s_miss_flit(s_miss_flit),
    .miss_valid(miss_valid),
    .miss_flit(miss_flit),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_flit(s_rsp_flit),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_flit(m_req_flit),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_flit(m_rsp_flit),
    .m_dat_valid(m_dat_valid),
    .m_dat_ready(m_dat_ready),
    .m_dat_flit(m_dat_flit),
    .fwd_valid(fwd_valid),
    .fwd_ready(fwd_ready),
    .fwd_page(fwd_page),
    .fwd_rsp_valid(fwd_rsp_valid),
    .lookup_pending(lookup_pending),
    .lookup_ready_in(lookup_ready_in),
    .lookup_issue(lookup_issue),
    .stage_valid_reg(stage_valid_reg),
    .dat_ready_in(dat_ready_in),
    .mem_credit_reg(mem_credit_reg),
    .state_reg(state_reg),
    .line_reg(line_reg),
    .line_match(line_match),
    .fill_sent_reg(fill_sent_reg)
);
