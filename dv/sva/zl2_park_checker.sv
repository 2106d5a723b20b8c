// Assertions for zl2_park: no overflow, and every request leaves exactly once
module zl2_park_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic s_ready,
    input logic back_valid,
    input logic done,
    input logic pass,
    input logic m_valid,
    input logic m_ready,
    input logic [$clog2(DEPTH+1)-1:0] count_reg,
    input logic [$clog2(DEPTH+1)-1:0] inflight_reg
);

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Requests taken in, and requests gone for good
  int unsigned entered;
  int unsigned left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entered <= 0;
      left <= 0;
    end else begin
      entered <= entered + (s_valid && s_ready);
      left <= left + done + (m_valid && m_ready && pass);
    end
  end

  // Occupancy
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      count_reg + inflight_reg <= DEPTH);

  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      s_valid && s_ready |-> count_reg + inflight_reg < DEPTH);

  // A replay is answered or returned only while one is in the pipeline
  a_answer_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (done || back_valid) |-> inflight_reg != 0);

  a_single_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(done && back_valid));

  // Exactly once: what came in has left or is still held
  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      entered == left + count_reg + inflight_reg);

endmodule

bind zl2_park zl2_park_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_park_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .back_valid(back_valid),
    .done(done),
    .pass(pass),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .count_reg(count_reg),
    .inflight_reg(inflight_reg)
);
