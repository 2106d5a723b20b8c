// Assertions for the replay pick of zl2_tagdir_sched
module zl2_replay_checker (
    input logic clk,
    input logic rst_n,
    input logic eng_take,
    input logic slot_ready
);

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Cycles since a replay last went ahead of a ready slot
  logic forced;
  logic [2:0] since_forced;

  assign forced = eng_take && slot_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) since_forced <= 3'd4;
    else if (forced) since_forced <= 3'd0;
    else if (since_forced != 3'd4) since_forced <= since_forced + 3'd1;
  end

  // A burst of replays takes at most one cycle in five from the slots
  a_replay_forced_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) forced |-> since_forced == 3'd4);

  c_replay_forced :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) forced);

endmodule

bind zl2_tagdir_sched zl2_replay_checker u_replay_checker (
    .clk(clk),
    .rst_n(rst_n),
    .eng_take(eng_take),
    .slot_ready(slot_ready)
);
