// Assertions for zl2_bank_landing
module zl2_bank_landing_checker #(
    parameter INDEX_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic [INDEX_W-1:0] rd_index,
    input logic [1:0] stage_valid_reg,
    input logic [2*INDEX_W-1:0] stage_index_reg
);

  // A write reaches the RAMs one cycle after its port, where a read of the
  // same entry would still return the old word
  a_no_read_behind_write_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_valid && stage_valid_reg[0] && rd_index == stage_index_reg[0+:INDEX_W]));

  a_no_read_behind_write_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rd_valid && stage_valid_reg[1] && rd_index == stage_index_reg[INDEX_W+:INDEX_W]));

endmodule

bind zl2_bank_landing zl2_bank_landing_checker #(
    .INDEX_W(INDEX_W)
) u_landing_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_index(rd_index),
    .stage_valid_reg(stage_valid_reg),
    .stage_index_reg(stage_index_reg)
);
