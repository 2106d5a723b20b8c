// Handshake and occupancy checks for zl2_fifo.
module zl2_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic s_ready,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  // Checks start at the first reset, because state is random before it
  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  logic push;
  logic pop;
  logic [$clog2(DEPTH+1)-1:0] count_expected;
  logic output_stalled;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign count_expected = count + push - pop;
  assign output_stalled = m_valid && !m_ready;

  // Occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) count <= DEPTH);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) 1'b1 |=> count == $past(count_expected));

  // Input side
  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s_ready == (count != DEPTH));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) push |-> count < DEPTH);

  // Output side
  a_valid_when_data :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) m_valid == (count != 0));

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) pop |-> count != 0);

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) output_stalled |=> m_valid && $stable(
      m_data
  ));

endmodule

bind zl2_fifo zl2_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);
