// Grant and fairness checks for zl2_rr_arb.
module zl2_rr_arb_checker #(
    parameter N = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [N-1:0] request,
    input logic accept,
    input logic [N-1:0] grant
);

  // Checks start at the first reset, because state is random before it
  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  localparam WAIT_W = $clog2(N + 1);

  // Grant shape
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (grant & ~request) == '0);

  a_grant_when_request :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) |request |-> |grant);

  // Accepts lost by each waiting requester. A requester that stays up is
  // passed over by at most N-1 accepts before its own grant is taken.
  genvar requester;
  generate
    for (requester = 0; requester < N; requester++) begin : g_wait
      logic [WAIT_W-1:0] passed_reg;

      always_ff @(posedge clk) begin
        if (!rst_n || !request[requester] || (accept && grant[requester])) begin
          passed_reg <= '0;
        end else if (accept && |grant && passed_reg < N) begin
          passed_reg <= passed_reg + 1'b1;
        end
      end

      a_no_starvation :
      assert property (@(posedge clk) disable iff (!rst_n || !armed) passed_reg <= N - 1);
    end
  endgenerate

endmodule

bind zl2_rr_arb zl2_rr_arb_checker #(
    .N(N)
) u_rr_arb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .accept(accept),
    .grant(grant)
);
