// Multi-stage synchronizer, reset low.
module zl2_sync #(
    parameter WIDTH  = 1,
    parameter STAGES = 2
) (
    input clk,
    input rst_n,
    input [WIDTH-1:0] d,
    output [WIDTH-1:0] q
);

  reg [WIDTH-1:0] stage_reg[0:STAGES-1];

  integer stage;

  assign q = stage_reg[STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        stage_reg[stage] <= {WIDTH{1'b0}};
      end
    end else begin
      stage_reg[0] <= d;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        stage_reg[stage] <= stage_reg[stage-1];
      end
    end
  end

endmodule
