// Assertions for zl2_place
module zl2_place_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [BANK_W-1:0] bank_id,
    input logic trig_valid,
    input logic take,
    input logic busy_reg,
    input logic prox_req_valid,
    input logic [NUM_CLUSTERS-1:0] prox_req_sharers,
    input logic prox_rsp_valid,
    input logic mv_valid,
    input logic mv_ready,
    input logic [CPN_W-1:0] mv_frame,
    input logic [BANK_W-1:0] mv_dest,
    input logic cancel_valid,
    input logic cancel_reg,
    input logic drop,
    input logic drop_reg,
    input logic drop_held_reg
);

  `include "zl2_defs.vh"

  // Checks start at the first reset
  logic armed = 1'b0;
  logic off;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  assign off = !rst_n || !armed;

  // The request holds until taken
  a_mv_hold :
  assert property (@(posedge clk) disable iff (off) mv_valid && !mv_ready |=> mv_valid && $stable(
      mv_frame
  ) && $stable(
      mv_dest
  ));

  // A page never moves to the bank that holds it, and the frame is this bank's
  a_mv_elsewhere :
  assert property (@(posedge clk) disable iff (off)
      mv_valid |-> mv_dest != bank_id && mv_frame[BANK_W-1:0] == bank_id);

  // The proximity request holds until answered
  a_prox_hold :
  assert property (@(posedge clk) disable iff (off)
      prox_req_valid && !prox_rsp_valid |=> prox_req_valid && $stable(
      prox_req_sharers
  ));

  // A taken trigger is answered by one request or one cancellation, within
  // two cycles for a solo page and a turn of the proximity table's arbiter
  // for a shared one
  localparam integer ANSWER_LIMIT = NUM_BANKS + 5;

  logic mv_valid_last;
  logic answer;
  int   age;

  assign answer = cancel_reg || (mv_valid && !mv_valid_last);

  always_ff @(posedge clk) begin
    mv_valid_last <= rst_n && mv_valid;
    if (!rst_n || answer) age <= 0;
    else if (busy_reg && !mv_valid) age <= age + 1;
  end

  a_cancel_alone :
  assert property (@(posedge clk) disable iff (off) cancel_reg |-> !$rose(mv_valid));

  a_answer_has_trigger :
  assert property (@(posedge clk) disable iff (off) answer |-> busy_reg);

  a_answer_bound :
  assert property (@(posedge clk) disable iff (off) age <= ANSWER_LIMIT);

  a_take_when_idle :
  assert property (@(posedge clk) disable iff (off) take |=> busy_reg && !prox_rsp_valid);

  // Every dropped trigger is counted, one pulse each, within two cycles
  a_drop_no_overflow :
  assert property (@(posedge clk) disable iff (off) !(cancel_reg && drop_reg && drop_held_reg));

  a_drop_counted :
  assert property (@(posedge clk) disable iff (off) drop |-> ##[1:2] cancel_valid);

  a_no_drop_after_cancel :
  assert property (@(posedge clk) disable iff (off) cancel_reg |=> !drop);

endmodule

bind zl2_place zl2_place_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_place_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bank_id(bank_id),
    .trig_valid(trig_valid),
    .take(take),
    .busy_reg(busy_reg),
    .prox_req_valid(prox_req_valid),
    .prox_req_sharers(prox_req_sharers),
    .prox_rsp_valid(prox_rsp_valid),
    .mv_valid(mv_valid),
    .mv_ready(mv_ready),
    .mv_frame(mv_frame),
    .mv_dest(mv_dest),
    .cancel_valid(cancel_valid),
    .cancel_reg(cancel_reg),
    .drop(drop),
    .drop_reg(drop_reg),
    .drop_held_reg(drop_held_reg)
);
