// Assertions for zl2_prox
module zl2_prox_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_BANKS-1:0] s_req_valid,
    input logic [NUM_BANKS-1:0] m_rsp_valid
);

  `include "zl2_defs.vh"

  // A request waits at most one turn of every other bank, plus the input,
  // grant and table registers
  localparam integer WAIT_LIMIT = NUM_BANKS + 3;

  // Checks start at the first reset
  logic armed = 1'b0;
  logic off;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  assign off = !rst_n || !armed;

  // One answer per cycle, to a bank that asks
  a_one_answer :
  assert property (@(posedge clk) disable iff (off) $onehot0(m_rsp_valid));

  a_answer_asked :
  assert property (@(posedge clk) disable iff (off) (m_rsp_valid & ~s_req_valid) == '0);

  // Exactly one answer per request, within the wait limit
  logic [NUM_BANKS-1:0] answered;
  int wait_cycles[NUM_BANKS];

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!rst_n || !s_req_valid[bank]) begin
        answered[bank] <= 1'b0;
        wait_cycles[bank] <= 0;
      end else begin
        if (m_rsp_valid[bank]) answered[bank] <= 1'b1;
        if (!answered[bank] && !m_rsp_valid[bank]) wait_cycles[bank] <= wait_cycles[bank] + 1;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_answer_once :
    assert property (@(posedge clk) disable iff (off) !(m_rsp_valid[bank] && answered[bank]));

    a_answer_bound :
    assert property (@(posedge clk) disable iff (off) wait_cycles[bank] <= WAIT_LIMIT);
  end

endmodule

bind zl2_prox zl2_prox_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_prox_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_valid(s_req_valid),
    .m_rsp_valid(m_rsp_valid)
);
