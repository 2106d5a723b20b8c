// Checks on the swap engine's receive queues.
module zl2_mig_receive_checker (
    input logic clk,
    input logic rst_n,
    input logic [1:0] ctrl_in,
    input logic [1:0] queue_ready
);

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Every MIG control flit finds room in its queue
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (ctrl_in & ~queue_ready) == '0);

endmodule

bind zl2_mig_receive zl2_mig_receive_checker u_mig_receive_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ctrl_in(ctrl_in),
    .queue_ready(queue_ready)
);
