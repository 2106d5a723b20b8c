// Bypass pick for one ring stop endpoint, the first and second choice.
// Flits that have waited their age limit go first, in round-robin order over
// all lane and endpoint pairs, so every aged flit is served within one round.
// Otherwise the most urgent lane wins and its endpoints take turns. We rank
// the requests by counting, for each, the requests ahead of it, so the second
// choice is found beside the first rather than after it.

module zl2_ring_bypass_pick #(
    parameter LANES = 3,
    parameter ENDPOINTS = 3
) (
    input  wire [LANES*ENDPOINTS-1:0] request,
    input  wire [LANES*ENDPOINTS-1:0] aged,
    input  wire [                1:0] pointer,
    input  wire [                3:0] aged_pointer,
    output reg  [LANES*ENDPOINTS-1:0] grant,
    output reg  [LANES*ENDPOINTS-1:0] second
);

  localparam CANDIDATES = LANES * ENDPOINTS;

  // Order of two candidates, true when other is served before mine
  function automatic ahead_of;
    input integer other;
    input integer mine;
    input other_aged;
    input mine_aged;
    input [1:0] pointer_value;
    input [3:0] aged_pointer_value;
    integer other_rank;
    integer mine_rank;
    begin
      if (other_aged != mine_aged) begin
        ahead_of = other_aged;
      end else if (other_aged) begin
        other_rank = other - {28'd0, aged_pointer_value};
        mine_rank  = mine - {28'd0, aged_pointer_value};
        if (other_rank < 0) begin
          other_rank = other_rank + CANDIDATES;
        end
        if (mine_rank < 0) begin
          mine_rank = mine_rank + CANDIDATES;
        end
        ahead_of = other_rank < mine_rank;
      end else if (other / ENDPOINTS != mine / ENDPOINTS) begin
        ahead_of = other / ENDPOINTS < mine / ENDPOINTS;
      end else begin
        other_rank = other % ENDPOINTS - {30'd0, pointer_value};
        mine_rank  = mine % ENDPOINTS - {30'd0, pointer_value};
        if (other_rank < 0) begin
          other_rank = other_rank + ENDPOINTS;
        end
        if (mine_rank < 0) begin
          mine_rank = mine_rank + ENDPOINTS;
        end
        ahead_of = other_rank < mine_rank;
      end
    end
  endfunction

  integer mine;
  integer other;
  integer later;
  reg [CANDIDATES-1:0] ahead;
  reg any_ahead;
  reg two_ahead;

  always @* begin
    grant  = {CANDIDATES{1'b0}};
    second = {CANDIDATES{1'b0}};
    for (mine = 0; mine < CANDIDATES; mine = mine + 1) begin
      for (other = 0; other < CANDIDATES; other = other + 1) begin
        ahead[other] = (other != mine) && request[other] &&
            ahead_of(other, mine, aged[other], aged[mine], pointer, aged_pointer);
      end

      // Requests ahead, none or exactly one
      any_ahead = |ahead;
      two_ahead = 1'b0;
      for (other = 0; other < CANDIDATES; other = other + 1) begin
        for (later = other + 1; later < CANDIDATES; later = later + 1) begin
          two_ahead = two_ahead | (ahead[other] & ahead[later]);
        end
      end
      grant[mine]  = request[mine] && !any_ahead;
      second[mine] = request[mine] && any_ahead && !two_ahead;
    end
  end

endmodule
