// Injection pick for one ring stop arbiter.
// Flits that have waited their age limit go first, in round-robin order over
// all lane and endpoint pairs, so every aged flit is served within one round.
// Otherwise the most urgent lane wins and its endpoints take turns.

module zl2_ring_pick #(
    parameter LANES = 3,
    parameter ENDPOINTS = 3
) (
    input  wire [LANES*ENDPOINTS-1:0] request,
    input  wire [LANES*ENDPOINTS-1:0] aged,
    input  wire [                1:0] pointer,
    input  wire [                3:0] aged_pointer,
    output reg  [LANES*ENDPOINTS-1:0] grant
);

  localparam CANDIDATES = LANES * ENDPOINTS;

  integer lane;
  integer offset;
  integer endpoint;
  integer candidate;
  reg     found;

  always @* begin
    grant = {CANDIDATES{1'b0}};
    found = 1'b0;

    // Aged requests
    for (offset = 0; offset < CANDIDATES; offset = offset + 1) begin
      candidate = offset + {28'd0, aged_pointer};
      if (candidate >= CANDIDATES) begin
        candidate = candidate - CANDIDATES;
      end
      if (!found && request[candidate] && aged[candidate]) begin
        grant[candidate] = 1'b1;
        found = 1'b1;
      end
    end

    // Lane order, endpoints from the pointer
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (offset = 0; offset < ENDPOINTS; offset = offset + 1) begin
        endpoint = offset + {30'd0, pointer};
        if (endpoint >= ENDPOINTS) begin
          endpoint = endpoint - ENDPOINTS;
        end
        if (!found && request[lane*ENDPOINTS+endpoint]) begin
          grant[lane*ENDPOINTS+endpoint] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

endmodule
