// Permit checks for zl2_mig_arb.
module zl2_mig_arb_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_W = 4,
    parameter LINKS = 20
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_BANKS-1:0] s_req_valid,
    input logic [NUM_BANKS-1:0] m_rsp_valid,
    input logic [NUM_BANKS-1:0] m_rsp_ok,
    input logic [NUM_BANKS-1:0] s_release,
    input logic [NUM_BANKS-1:0] s_claim,
    input logic [NUM_BANKS-1:0] pick,
    input logic [NUM_BANKS-1:0] active_reg,
    input logic [NUM_BANKS-1:0] busy_banks,
    input logic [LINKS-1:0] busy_links,
    input logic grant,
    input logic [LINKS-1:0] pick_links,
    input logic running
);

  logic armed = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Answers
  a_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $onehot0(m_rsp_valid));

  a_ok_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (m_rsp_ok & ~m_rsp_valid) == '0);

  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (m_rsp_valid & ~$past(s_req_valid)) == '0);

  // Permits
  a_chip_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $countones(active_reg) <= 4);

  a_grant_links_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) grant |-> (busy_links & pick_links) == '0);

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (s_release & ~active_reg) == '0);

  a_grant_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (m_rsp_ok & $past(active_reg & ~s_release)) == '0);

  a_running :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) running == $past(|active_reg));

  // While other banks are claimed, a grant leaves a slot free
  a_claim_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      grant && (s_claim & ~pick) != '0 |-> $countones(active_reg) < 3);

  // Every waiting bank is answered within one round of the picker
  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank++) begin : g_wait
      a_answered :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
          s_req_valid[bank] && !m_rsp_valid[bank] |-> ##[1:NUM_BANKS+1] m_rsp_valid[bank]);

      // A free claimed bank goes into no swap but its own, so a waiting pin
      // or unpin waits at most for the swap that held the bank when it came
      a_claim_kept :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
          s_claim[bank] && !busy_banks[bank] && !(grant && pick[bank]) |=> !busy_banks[bank]);
    end
  endgenerate

endmodule

bind zl2_mig_arb zl2_mig_arb_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_W(BANK_W),
    .LINKS(LINKS)
) u_mig_arb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_req_valid(s_req_valid),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ok(m_rsp_ok),
    .s_release(s_release),
    .s_claim(s_claim),
    .pick(pick),
    .active_reg(active_reg),
    .busy_banks(busy_banks),
    .busy_links(busy_links),
    .grant(grant),
    .pick_links(pick_links),
    .running(running)
);
