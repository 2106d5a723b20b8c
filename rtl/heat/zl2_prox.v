// Proximity table of the chip, shared by the placement units of every bank.
// The table is a registered ROM built by a constant function from ring
// distance: for each cluster sharer vector it lists the four banks with the
// lowest summed distance to the sharers. Requests are registered on arrival,
// one is granted per cycle in round-robin order, and the answer goes back
// registered two cycles after the grant. A bank holds its request until the
// answer, so a granted bank is masked until its request has dropped.
module zl2_prox #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    s_req_valid,
    s_req_sharers,
    m_rsp_valid,
    m_rsp_entry
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input [NUM_BANKS-1:0] s_req_valid;
  input [NUM_BANKS*NUM_CLUSTERS-1:0] s_req_sharers;
  output [NUM_BANKS-1:0] m_rsp_valid;
  output [PROX_ENTRY_W-1:0] m_rsp_entry;

  localparam SUM_W = 8;

  // Ring distance between two stops, the shorter way round
  function automatic integer stop_distance;
    input integer from_stop;
    input integer to_stop;
    integer forward;
    begin
      forward = (to_stop >= from_stop) ? to_stop - from_stop : from_stop - to_stop;
      stop_distance = (forward <= NUM_STOPS - forward) ? forward : NUM_STOPS - forward;
    end
  endfunction

  function automatic integer stop_of_cluster;
    input integer cluster;
    begin
      stop_of_cluster = (cluster < NUM_CLUSTERS / 2) ? cluster + 1 : cluster + 2;
    end
  endfunction

  // For every sharer vector, the four banks with the lowest summed distance
  // to the sharers, nearest first and the lower bank first on a tie
  function automatic [PROX_ENTRIES*PROX_ENTRY_W-1:0] proximity_table;
    input integer unused;
    integer sharers;
    integer bank;
    integer cluster;
    integer rank;
    integer best;
    integer total;
    reg [NUM_BANKS*SUM_W-1:0] sums;
    reg [NUM_BANKS-1:0] taken;
    reg [PROX_ENTRY_W-1:0] entry;
    begin
      proximity_table = {PROX_ENTRIES * PROX_ENTRY_W{1'b0}};
      for (sharers = 0; sharers < PROX_ENTRIES; sharers = sharers + 1) begin
        for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
          total = 0;
          for (cluster = 0; cluster < NUM_CLUSTERS; cluster = cluster + 1) begin
            if (((sharers >> cluster) & 1) == 1) begin
              total = total + stop_distance(stop_of_cluster(bank / 2), stop_of_cluster(cluster));
            end
          end
          sums[bank*SUM_W+:SUM_W] = total[SUM_W-1:0];
        end
        taken = {NUM_BANKS{1'b0}};
        entry = {PROX_ENTRY_W{1'b0}};
        for (rank = 0; rank < PROX_CANDIDATES; rank = rank + 1) begin
          best = -1;
          for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
            if (!taken[bank] && (best < 0 || sums[bank*SUM_W+:SUM_W] < sums[best*SUM_W+:SUM_W])) begin
              best = bank;
            end
          end
          taken[best] = 1'b1;
          entry[rank*BANK_W+:BANK_W] = best[BANK_W-1:0];
        end
        proximity_table[sharers*PROX_ENTRY_W+:PROX_ENTRY_W] = entry;
      end
    end
  endfunction

  localparam [PROX_ENTRIES*PROX_ENTRY_W-1:0] PROXIMITY = proximity_table(0);

  // Input registers
  reg [NUM_BANKS-1:0] in_valid_reg;
  reg [NUM_BANKS*NUM_CLUSTERS-1:0] in_sharers_reg;
  reg [NUM_BANKS-1:0] pending_reg;

  wire [NUM_BANKS-1:0] grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= {NUM_BANKS{1'b0}};
      pending_reg  <= {NUM_BANKS{1'b0}};
    end else begin
      in_valid_reg <= s_req_valid;
      pending_reg  <= s_req_valid & (pending_reg | grant);
    end
    in_sharers_reg <= s_req_sharers;
  end

  // Grant, one request per cycle
  wire [NUM_BANKS-1:0] waiting = in_valid_reg & ~pending_reg;

  zl2_rr_arb #(
      .N(NUM_BANKS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(waiting),
      .accept(|waiting),
      .grant(grant)
  );

  reg [NUM_CLUSTERS-1:0] grant_sharers;
  integer bank;

  always @(*) begin
    grant_sharers = {NUM_CLUSTERS{1'b0}};
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin
      grant_sharers = grant_sharers
          | (in_sharers_reg[bank*NUM_CLUSTERS+:NUM_CLUSTERS] & {NUM_CLUSTERS{grant[bank]}});
    end
  end

  // Table read
  reg [NUM_BANKS-1:0] look_bank_reg;
  reg [NUM_CLUSTERS-1:0] look_sharers_reg;
  reg [NUM_BANKS-1:0] rsp_valid_reg;
  reg [PROX_ENTRY_W-1:0] rsp_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      look_bank_reg <= {NUM_BANKS{1'b0}};
      rsp_valid_reg <= {NUM_BANKS{1'b0}};
    end else begin
      look_bank_reg <= grant;
      rsp_valid_reg <= look_bank_reg;
    end
    look_sharers_reg <= grant_sharers;
    rsp_entry_reg <= PROXIMITY[look_sharers_reg*PROX_ENTRY_W+:PROX_ENTRY_W];
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_entry = rsp_entry_reg;

endmodule
