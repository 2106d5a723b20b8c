// Destination choice for the migrations that the bank's counters trigger.
// A solo page goes to the less loaded of the requester's two banks. A shared
// page asks the chip's proximity table (zl2_prox) for the four banks nearest
// to its sharers, is cancelled when it already sits in one of them, and
// otherwise goes to the least loaded of the four. A trigger that arrives
// while a choice is under way or waiting for the swap engine is dropped and
// counted as a cancellation, because the next access retries.
module zl2_place #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    bank_id,
    trig_valid,
    trig_shared,
    trig_frame,
    trig_cluster,
    trig_sharers,
    load,
    prox_req_valid,
    prox_req_sharers,
    prox_rsp_valid,
    prox_rsp_entry,
    mv_valid,
    mv_ready,
    mv_frame,
    mv_dest,
    cancel_valid
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  input trig_valid;
  input trig_shared;
  input [CPN_W-1:0] trig_frame;
  input [CLUSTER_W-1:0] trig_cluster;
  input [NUM_CLUSTERS-1:0] trig_sharers;
  input [NUM_BANKS*LOAD_W-1:0] load;
  output prox_req_valid;
  output [NUM_CLUSTERS-1:0] prox_req_sharers;
  input prox_rsp_valid;
  input [PROX_ENTRY_W-1:0] prox_rsp_entry;
  output mv_valid;
  input mv_ready;
  output [CPN_W-1:0] mv_frame;
  output [BANK_W-1:0] mv_dest;
  output cancel_valid;

  // Trigger held while its destination is chosen
  reg busy_reg;
  reg look_shared_reg;
  reg [CPN_W-1:0] look_frame_reg;
  reg [CLUSTER_W-1:0] look_cluster_reg;
  reg [NUM_CLUSTERS-1:0] look_sharers_reg;
  reg prox_req_valid_reg;
  reg [PROX_ENTRY_W-1:0] look_near_reg;
  reg decide_reg;
  reg mv_valid_reg;
  reg cancel_reg;

  wire take = trig_valid && !busy_reg;
  wire drop = trig_valid && busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      prox_req_valid_reg <= 1'b0;
      decide_reg <= 1'b0;
    end else begin
      if (take) begin
        busy_reg <= 1'b1;
      end else if (cancel_reg || (mv_valid_reg && mv_ready)) begin
        busy_reg <= 1'b0;
      end
      prox_req_valid_reg <= take ? trig_shared : prox_req_valid_reg && !prox_rsp_valid;
      decide_reg <= (take && !trig_shared) || (prox_req_valid_reg && prox_rsp_valid);
    end
    if (take) begin
      look_shared_reg  <= trig_shared;
      look_frame_reg   <= trig_frame;
      look_cluster_reg <= trig_cluster;
      look_sharers_reg <= trig_sharers;
    end
    if (prox_req_valid_reg && prox_rsp_valid) begin
      look_near_reg <= prox_rsp_entry;
    end
  end

  assign prox_req_valid   = prox_req_valid_reg;
  assign prox_req_sharers = look_sharers_reg;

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
      if (look_shared_reg && candidate[rank] == bank_id) begin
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
  reg [ CPN_W-1:0] mv_frame_reg;
  reg [BANK_W-1:0] mv_dest_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mv_valid_reg <= 1'b0;
      cancel_reg   <= 1'b0;
    end else begin
      cancel_reg <= decide_reg && already_near;
      if (decide_reg && !already_near) begin
        mv_valid_reg <= 1'b1;
      end else if (mv_ready) begin
        mv_valid_reg <= 1'b0;
      end
    end
    if (decide_reg) begin
      mv_frame_reg <= look_frame_reg;
      mv_dest_reg  <= pick;
    end
  end

  // Dropped triggers count as cancellations in the next cycle. One that
  // meets the held trigger's cancellation is held back, at most one cycle,
  // because no trigger is dropped in the cycle after a cancellation.
  reg  drop_reg;
  reg  drop_held_reg;
  wire drop_report = drop_reg || drop_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg <= 1'b0;
      drop_held_reg <= 1'b0;
    end else begin
      drop_reg <= drop;
      drop_held_reg <= (cancel_reg && drop_report) || (drop_reg && drop_held_reg);
    end
  end

  assign mv_valid = mv_valid_reg;
  assign mv_frame = mv_frame_reg;
  assign mv_dest = mv_dest_reg;
  assign cancel_valid = cancel_reg || drop_report;

endmodule
