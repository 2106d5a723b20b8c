// Destination choice for the migrations that the bank's counters trigger.
// A solo page goes to the less loaded of the requester's two banks. A shared
// page takes the four banks nearest to its sharers from the proximity table,
// is cancelled when it already sits in one of them, and otherwise goes to the
// least loaded of the four. A trigger that arrives while a choice is under way
// or waiting for the swap engine is dropped, because the next access retries.
module zl2_place #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter BANK_ID = 0
) (
    clk,
    rst_n,
    trig_valid,
    trig_shared,
    trig_frame,
    trig_cluster,
    trig_sharers,
    load,
    mv_valid,
    mv_ready,
    mv_frame,
    mv_dest,
    cancel_valid
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input trig_valid;
  input trig_shared;
  input [CPN_W-1:0] trig_frame;
  input [CLUSTER_W-1:0] trig_cluster;
  input [NUM_CLUSTERS-1:0] trig_sharers;
  input [NUM_BANKS*LOAD_W-1:0] load;
  output mv_valid;
  input mv_ready;
  output [CPN_W-1:0] mv_frame;
  output [BANK_W-1:0] mv_dest;
  output cancel_valid;

  localparam SUM_W = 8;
  localparam integer OWN_BANK_I = BANK_ID;
  localparam [BANK_W-1:0] OWN_BANK = OWN_BANK_I[BANK_W-1:0];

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

  // Proximity table: for every sharer vector, the four banks with the lowest
  // summed distance to the sharers, nearest first and the lower bank first on
  // a tie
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

  // Lookup stage
  reg look_valid_reg;
  reg look_shared_reg;
  reg [CPN_W-1:0] look_frame_reg;
  reg [CLUSTER_W-1:0] look_cluster_reg;
  reg [PROX_ENTRY_W-1:0] look_near_reg;
  reg mv_valid_reg;

  wire take = trig_valid && !look_valid_reg && !mv_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      look_valid_reg <= 1'b0;
    end else begin
      look_valid_reg <= take;
    end
    look_shared_reg <= trig_shared;
    look_frame_reg <= trig_frame;
    look_cluster_reg <= trig_cluster;
    look_near_reg <= PROXIMITY[trig_sharers*PROX_ENTRY_W+:PROX_ENTRY_W];
  end

  // Candidates and their loads
  reg [BANK_W-1:0] candidate[0:PROX_CANDIDATES-1];
  reg [LOAD_W-1:0] candidate_load[0:PROX_CANDIDATES-1];
  reg [PROX_CANDIDATES-1:0] candidate_valid;
  reg already_near;
  integer rank;

  always @(*) begin
    already_near = 1'b0;
    for (rank = 0; rank < PROX_CANDIDATES; rank = rank + 1) begin
      if (look_shared_reg) begin
        candidate[rank] = look_near_reg[rank*BANK_W+:BANK_W];
        candidate_valid[rank] = 1'b1;
      end else begin
        candidate[rank] = {look_cluster_reg, rank[0]};
        candidate_valid[rank] = rank < 2;
      end
      candidate_load[rank] = load[candidate[rank]*LOAD_W+:LOAD_W];
      if (look_shared_reg && candidate[rank] == OWN_BANK) begin
        already_near = 1'b1;
      end
    end
  end

  // Least loaded, the earlier candidate on a tie
  reg [BANK_W-1:0] pick;
  reg [LOAD_W-1:0] pick_load;
  integer pick_rank;

  always @(*) begin
    pick = candidate[0];
    pick_load = candidate_load[0];
    for (pick_rank = 1; pick_rank < PROX_CANDIDATES; pick_rank = pick_rank + 1) begin
      if (candidate_valid[pick_rank] && candidate_load[pick_rank] < pick_load) begin
        pick = candidate[pick_rank];
        pick_load = candidate_load[pick_rank];
      end
    end
  end

  // Request to the swap engine, held until taken
  reg [CPN_W-1:0] mv_frame_reg;
  reg [BANK_W-1:0] mv_dest_reg;
  reg cancel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mv_valid_reg <= 1'b0;
      cancel_reg <= 1'b0;
    end else begin
      cancel_reg <= look_valid_reg && already_near;
      if (look_valid_reg && !already_near) begin
        mv_valid_reg <= 1'b1;
      end else if (mv_ready) begin
        mv_valid_reg <= 1'b0;
      end
    end
    if (look_valid_reg) begin
      mv_frame_reg <= look_frame_reg;
      mv_dest_reg <= pick;
    end
  end

  assign mv_valid = mv_valid_reg;
  assign mv_frame = mv_frame_reg;
  assign mv_dest = mv_dest_reg;
  assign cancel_valid = cancel_reg;

endmodule
