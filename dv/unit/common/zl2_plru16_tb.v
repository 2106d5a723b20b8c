// Pseudo-LRU tree with a bench clock.
module zl2_plru16_tb (
    input clk,
    input [14:0] state,
    input touch_valid,
    input [3:0] touch_way,
    output [14:0] state_next,
    input [15:0] allowed,
    output victim_valid,
    output [3:0] victim_way
);

  zl2_plru16 u_plru (
      .state(state),
      .touch_valid(touch_valid),
      .touch_way(touch_way),
      .state_next(state_next),
      .allowed(allowed),
      .victim_valid(victim_valid),
      .victim_way(victim_way)
  );

endmodule
