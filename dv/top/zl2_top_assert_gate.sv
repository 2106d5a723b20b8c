// Checker enable for the top-level models
module zl2_top_assert_gate (
    input logic clk,
    input logic rst_n
);

  // Every flop and rst_n itself start at random values, so the checkers
  // would judge garbage at the first edges. We hold every assertion off
  // until the second edge of the first clk reset, when $past sees it too.
  logic [1:0] reset_edges = 2'd0;

  initial $assertoff;

  always @(posedge clk) begin
    if (!rst_n && reset_edges != 2'd2) begin
      reset_edges <= reset_edges + 2'd1;
      if (reset_edges == 2'd1) $asserton;
    end
  end

endmodule

bind zl2_top zl2_top_assert_gate u_assert_gate (
    .clk(clk),
    .rst_n(rst_n)
);
