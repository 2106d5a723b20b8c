// Assertions for zl2_data
module zl2_data_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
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
    input logic le_rd_valid,
    input logic [SET_W-1:0] le_rd_set,
    input logic le_rd_rsp_valid,
    input logic le_rd_rsp_corrected,
    input logic le_rd_rsp_uncorrectable,
    input logic le_wr_valid,
    input logic [SET_W-1:0] le_wr_set,
    input logic scrub_pending,
    input logic [1:0] scrub_valid_reg,
    input logic [1:0] head_store,
    input logic [1:0] second_store
);

  `include "zl2_defs.vh"

  // A testbench sets same_sub_expected while it provokes a sub-bank conflict
  // on purpose, so the violation is counted instead of stopping the
  // simulation.
  logic same_sub_expected;
  int unsigned same_sub_violations;

  initial begin
    same_sub_expected = 1'b0;
    same_sub_violations = 0;
  end

  // Scheduler rule: the lanes' reads and writes of one cycle use four
  // different sub-banks
  logic [3:0] access_valid;
  logic [1:0] access_sub[4];
  logic sub_clash;

  always_comb begin
    access_valid = {le_wr_valid, le_rd_valid, wr_valid, rd_valid};
    access_sub[0] = rd_set[1:0];
    access_sub[1] = wr_set[1:0];
    access_sub[2] = le_rd_set[1:0];
    access_sub[3] = le_wr_set[1:0];
    sub_clash = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        if (access_valid[i] && access_valid[j] && access_sub[i] == access_sub[j]) begin
          sub_clash = 1'b1;
        end
      end
    end
  end

  a_sub_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n) !sub_clash)
  else begin
    same_sub_violations++;
    if (!same_sub_expected) $error("zl2_data: two accesses to one sub-bank");
  end

  // Fixed read latency of each lane
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> ##3 rd_rsp_valid);

  a_no_spurious_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_rsp_valid |-> $past(rd_valid, 3));

  a_le_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      le_rd_valid |-> ##3 le_rd_rsp_valid);

  a_le_no_spurious_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      le_rd_rsp_valid |-> $past(le_rd_valid, 3));

  // Response flags
  a_flags_with_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_rsp_corrected || rd_rsp_uncorrectable) |-> rd_rsp_valid);

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_rsp_corrected && rd_rsp_uncorrectable));

  a_le_flags_with_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      (le_rd_rsp_corrected || le_rd_rsp_uncorrectable) |-> le_rd_rsp_valid);

  a_le_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(le_rd_rsp_corrected && le_rd_rsp_uncorrectable));

  // Scrub queue
  a_scrub_compact :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid_reg[1] |-> scrub_valid_reg[0]);

  a_scrub_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_pending == (scrub_valid_reg != 2'b00));

  // The two slots name different stores, and store 3 does not exist
  a_scrub_stores_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_valid_reg[1] |-> head_store != second_store);

  a_scrub_store_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_store != 2'd3 && second_store != 2'd3);

endmodule

bind zl2_data zl2_data_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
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
    .le_rd_valid(le_rd_valid),
    .le_rd_set(le_rd_set),
    .le_rd_rsp_valid(le_rd_rsp_valid),
    .le_rd_rsp_corrected(le_rd_rsp_corrected),
    .le_rd_rsp_uncorrectable(le_rd_rsp_uncorrectable),
    .le_wr_valid(le_wr_valid),
    .le_wr_set(le_wr_set),
    .scrub_pending(scrub_pending),
    .scrub_valid_reg(scrub_valid_reg),
    .head_store(head_store),
    .second_store(second_store)
);
