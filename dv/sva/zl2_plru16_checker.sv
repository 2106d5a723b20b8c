// Victim checks for zl2_plru16. The tree has no clock, so these are
// immediate assertions evaluated whenever an input settles.
module zl2_plru16_checker (
    input logic [14:0] state,
    input logic touch_valid,
    input logic [3:0] touch_way,
    input logic [14:0] state_next,
    input logic [15:0] allowed,
    input logic victim_valid,
    input logic [3:0] victim_way
);

  logic [3:0] touch_node;
  logic touch_path_ok;

  // Every node on the touched path must point away from the way
  always_comb begin
    touch_node = '0;
    touch_path_ok = 1'b1;
    for (int level = 0; level < 4; level++) begin
      if (state_next[touch_node] != !touch_way[3-level]) begin
        touch_path_ok = 1'b0;
      end
      touch_node = {touch_node[2:0], 1'b1} + touch_way[3-level];
    end
  end

  always_comb begin
    a_touch_path : assert final (!touch_valid || touch_path_ok);
    a_victim_valid : assert final (victim_valid == (allowed != '0));
    a_victim_allowed : assert final (!victim_valid || allowed[victim_way]);
    a_state_hold : assert final (touch_valid || state_next == state);
  end

endmodule

bind zl2_plru16 zl2_plru16_checker u_plru16_checker (
    .state(state),
    .touch_valid(touch_valid),
    .touch_way(touch_way),
    .state_next(state_next),
    .allowed(allowed),
    .victim_valid(victim_valid),
    .victim_way(victim_way)
);
