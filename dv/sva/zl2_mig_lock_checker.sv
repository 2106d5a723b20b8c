// Swap locks and reservations as seen by the tag pipeline
module zl2_mig_lock_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic c_valid_reg,
    input logic [2:0] c_kind_reg,
    input logic lock_hit,
    input logic tag_wr_valid,
    input logic trk_cmd_valid,
    input logic rd_valid,
    input logic ev_alloc_valid,
    input logic land_rd_valid,
    input logic park_valid,
    input logic [WAYS-1:0] rsv_ways,
    input logic [SET_W-1:0] rsv_set,
    input logic [SET_W-1:0] c_set,
    input logic eop_rsp_valid,
    input logic [3:0] eop_rsp_kind,
    input logic eop_rsp_retry,
    input logic eop_rsp_ok,
    input logic eop_rsp_quarantined,
    input logic [WAY_W-1:0] eop_rsp_way,
    input logic [SET_W-1:0] eop_rsp_set,
    input logic dec_entry_write,
    input logic [WAY_W-1:0] dec_entry_way
);

  `include "zl2_defs.vh"

  localparam logic [2:0] K_REQ = 3'd0;
  localparam logic [2:0] K_INSTALL = 3'd1;

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  wire demand = c_valid_reg && (c_kind_reg == K_REQ || c_kind_reg == K_INSTALL);

  // A request or fill for a locked frame touches none of its lines
  a_locked_untouched :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      demand && lock_hit |-> !tag_wr_valid && !trk_cmd_valid && !rd_valid && !ev_alloc_valid
      && !land_rd_valid);

  // Only a request to a locked frame parks
  a_park_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      park_valid |-> c_valid_reg && c_kind_reg == K_REQ && lock_hit);

  // The mover's reserved ways of the set at C: its lookup of the set at B
  // and the way its table took from an answer in the same cycle
  logic [WAYS-1:0] table_ways;
  logic [SET_W-1:0] table_set;

  wire table_gain = eop_rsp_valid && !eop_rsp_retry && eop_rsp_ok
      && (eop_rsp_kind == EOP_RESERVE || (eop_rsp_kind == EOP_EXTRACT && !eop_rsp_quarantined))
      && eop_rsp_set == rsv_set;

  always_ff @(posedge clk) begin
    table_ways <= rsv_ways | (table_gain ? WAYS'(1) << eop_rsp_way : '0);
    table_set <= rsv_set;
  end

  // A fill never lands in a way reserved for a swap
  a_fill_skips_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      c_valid_reg && c_kind_reg == K_INSTALL && tag_wr_valid && dec_entry_write
      |-> table_set == c_set && !table_ways[dec_entry_way]);

endmodule

bind zl2_tagdir_pipe zl2_mig_lock_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_mig_lock_checker (
    .clk(clk),
    .rst_n(rst_n),
    .c_valid_reg(c_valid_reg),
    .c_kind_reg(c_kind_reg),
    .lock_hit(lock_hit),
    .tag_wr_valid(c_wr_valid),
    .trk_cmd_valid(trk_cmd_valid),
    .rd_valid(rd_valid),
    .ev_alloc_valid(ev_alloc_valid),
    .land_rd_valid(land_rd_valid),
    .park_valid(park_valid),
    .rsv_ways(rsv_ways),
    .rsv_set(rsv_set),
    .c_set(c_set),
    .eop_rsp_valid(eop_rsp_valid),
    .eop_rsp_kind(eop_rsp_kind),
    .eop_rsp_retry(eop_rsp_retry),
    .eop_rsp_ok(eop_rsp_ok),
    .eop_rsp_quarantined(eop_rsp_quarantined),
    .eop_rsp_way(eop_rsp_way),
    .eop_rsp_set(u_engine.u_answer.f_set_reg),
    .dec_entry_write(dec_entry_write),
    .dec_entry_way(dec_entry_way)
);
