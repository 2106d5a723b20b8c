// Round-robin arbiter. The grant is the first request at or above the
// priority mask, wrapping to the lowest request when none is above it. An
// accept moves the mask to the bits above the granted requester.
module zl2_rr_arb #(
    parameter N = 4
) (
    input clk,
    input rst_n,
    input [N-1:0] request,
    input accept,
    output [N-1:0] grant
);

  reg  [N-1:0] mask_reg;
  reg  [N-1:0] mask_next;

  wire [N-1:0] masked_request = request & mask_reg;
  wire [N-1:0] masked_first = masked_request & (~masked_request + 1'b1);
  wire [N-1:0] request_first = request & (~request + 1'b1);

  // Lowest set bit of both, so the choice between them comes last
  assign grant = |masked_request ? masked_first : request_first;

  always @(*) begin
    mask_next = mask_reg;
    if (accept && |grant) begin
      mask_next = ~(grant | (grant - 1'b1));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
