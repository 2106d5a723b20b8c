// Assertions for zl2_tracker
module zl2_tracker_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] state[TRACKER_ENTRIES],
    input logic [CPN_W-1:0] cpn[TRACKER_ENTRIES],
    input logic [2*CPN_W-1:0] lock_frame,
    input logic [2*LOCK_RECORDS_W-1:0] lock_records
);

  `include "zl2_defs.vh"

  localparam logic [3:0] T_MISS = 4'd1;

  // Open pending-miss records of each lock frame, counted from the entries
  logic [LOCK_RECORDS_W-1:0] expected[2];

  always_comb begin
    for (int f = 0; f < 2; f++) begin
      expected[f] = '0;
      for (int i = 0; i < TRACKER_ENTRIES; i++) begin
        if (state[i] == T_MISS && cpn[i] == lock_frame[f*CPN_W+:CPN_W]) begin
          expected[f] = expected[f] + 1'b1;
        end
      end
    end
  end

  // The count is exact in every cycle after the lock frame's first
  a_lock_records_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      $stable(lock_frame) |-> lock_records == {expected[1], expected[0]});

endmodule

bind zl2_tracker zl2_tracker_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_tracker_checker (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_reg),
    .cpn(cpn_reg),
    .lock_frame(lock_frame),
    .lock_records(lock_records)
);
