// Assertions for zl2_data
module zl2_data_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter BANK_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic [SET_W-1:0] rd_set,
    input logic rd_rsp_valid,
    input logic rd_rsp_corrected,
    input logic rd_rsp_uncorrectable,
    input logic wr_valid,
    input logic [SET_W-1:0] wr_set,
    input logic scrub_pending,
    input logic [1:0] scrub_valid_reg
);

  `include "zl2_defs.vh"

  // A testbench sets same_half_expected while it provokes a same-half
  // conflict on purpose, so the violation is counted instead of stopping
  // the simulation.
  logic same_half_expected;
  int unsigned same_half_violations;

  initial begin
    same_half_expected = 1'b0;
    same_half_violations = 0;
  end

  // Scheduler rule
  property p_halves_differ;
    @(posedge clk) disable iff (!rst_n) rd_valid && wr_valid |-> rd_set[0] != wr_set[0];
  endproperty

  a_halves_differ :
  assert property (p_halves_differ)
  else begin
    same_half_violations++;
    if (!same_half_expected) $error("zl2_data: read and write to the same half");
  end

  // Fixed read latency
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> ##3 rd_rsp_valid);

  a_no_spurious_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid |-> $past(rd_valid, 3));

  // Response flags
  a_flags_with_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_rsp_corrected || rd_rsp_uncorrectable) |-> rd_rsp_valid);

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_rsp_corrected && rd_rsp_uncorrectable));

  // Scrub queue
  a_scrub_compact :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid_reg[1] |-> scrub_valid_reg[0]);

  a_scrub_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_pending == (scrub_valid_reg != 2'b00));

endmodule

bind zl2_data zl2_data_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES),
    .BANK_ID(BANK_ID)
) u_data_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_set(rd_set),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_rsp_corrected(rd_rsp_corrected),
    .rd_rsp_uncorrectable(rd_rsp_uncorrectable),
    .wr_valid(wr_valid),
    .wr_set(wr_set),
    .scrub_pending(scrub_pending),
    .scrub_valid_reg(scrub_valid_reg)
);
