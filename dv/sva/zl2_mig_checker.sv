// Checks on one bank's swap engine.
module zl2_mig_checker #(
    parameter FLIT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic m_ring_valid,
    input logic m_ring_ready,
    input logic [FLIT_W-1:0] m_ring_flit,
    input logic xf_cmd_valid,
    input logic source_xf_valid,
    input logic dest_xf_valid,
    input logic tbl_valid,
    input logic tbl_ready,
    input logic tbl_rsp_valid,
    input logic tbl_free,
    input logic arb_req_valid,
    input logic arb_rsp_valid,
    input logic arb_release,
    input logic m_pin_done_valid
);

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // One side of the bank drives the line mover at a time
  a_one_mover_user :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(source_xf_valid && dest_xf_valid));

  // One table operation in flight, and only its answer arrives
  a_table_one :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) tbl_valid |-> tbl_free);

  a_table_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) tbl_rsp_valid |-> !tbl_free);

  // The permit request stays up until answered, and a release follows a grant
  a_permit_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      arb_req_valid && !arb_rsp_valid |=> arb_req_valid);

  a_release_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) arb_release |-> !arb_req_valid);

  // The injection register holds its flit until taken
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      m_ring_valid && !m_ring_ready |=> m_ring_valid && $stable(m_ring_flit));

endmodule

bind zl2_mig zl2_mig_checker #(
    .FLIT_W(DF_W)
) u_mig_checker (
    .clk(clk),
    .rst_n(rst_n),
    .m_ring_valid(m_ring_valid),
    .m_ring_ready(m_ring_ready),
    .m_ring_flit(m_ring_flit),
    .xf_cmd_valid(xf_cmd_valid),
    .source_xf_valid(source_xf_valid),
    .dest_xf_valid(dest_xf_valid),
    .tbl_valid(tbl_valid),
    .tbl_ready(tbl_ready),
    .tbl_rsp_valid(tbl_rsp_valid),
    .tbl_free(tbl_free),
    .arb_req_valid(arb_req_valid),
    .arb_rsp_valid(arb_rsp_valid),
    .arb_release(arb_release),
    .m_pin_done_valid(m_pin_done_valid)
);
