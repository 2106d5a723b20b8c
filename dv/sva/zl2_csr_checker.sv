// APB, handshake and side-band checks for zl2_csr_cross.
module zl2_csr_checker #(
    parameter NUM_BANKS = 16
) (
    input logic pclk,
    input logic presetn,
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic [31:0] s_apb_prdata,
    input logic s_apb_pslverr,
    input logic [NUM_BANKS-1:0] m_sb_valid,
    input logic [NUM_BANKS-1:0] s_sb_valid,
    input logic request_reg,
    input logic request_sync,
    input logic ready_reg,
    input logic ack_reg,
    input logic ack_sync,
    input logic alive_sync,
    input logic alive_steady_sync,
    input logic request_valid,
    input logic notice_reg,
    input logic notice_sync,
    input logic armed_reg,
    input logic handshake_idle,
    input logic ping_sync,
    input logic owed_reg,
    input logic clk_dead
);

  // Checks start with each domain's first reset, because the simulator may
  // evaluate a clock edge on random state before the testbench drives resets
  logic p_armed = 1'b0;
  logic c_armed = 1'b0;
  logic p_off;
  logic c_off;

  always_ff @(posedge pclk) if (!presetn) p_armed <= 1'b1;
  always_ff @(posedge clk) if (!rst_n) c_armed <= 1'b1;

  assign p_off = !presetn || !p_armed;
  assign c_off = !rst_n || !c_armed;

  // APB slave
  a_pready_in_access :
  assert property (@(posedge pclk) disable iff (p_off)
      s_apb_pready |-> s_apb_psel && s_apb_penable);

  a_pready_one_cycle :
  assert property (@(posedge pclk) disable iff (p_off) s_apb_pready |=> !s_apb_pready);

  a_error_reads_zero :
  assert property (@(posedge pclk) disable iff (p_off)
      s_apb_pready && s_apb_pslverr |-> s_apb_prdata == '0);

  a_no_pready_in_reset :
  assert property (@(posedge pclk) p_armed && !presetn && $past(!presetn) |-> !s_apb_pready);

  // Four-phase handshake
  a_request_held :
  assert property (@(posedge pclk) disable iff (p_off)
      $fell(request_reg) && $past(presetn) |-> $past(ack_sync) || $past(!alive_sync) || $past(notice_sync));

  // An access owed pready ends with an error at once when clk is not alive,
  // also while it waits behind the previous handshake
  a_owed_fails_when_dead :
  assert property (@(posedge pclk) disable iff (p_off)
      owed_reg && clk_dead |=> s_apb_pready && s_apb_pslverr);

  // A pclk reset keeps the request of a taken access unless clk is not alive
  a_request_kept_in_reset :
  assert property (@(posedge pclk) p_armed && $past(p_armed) && $past(!presetn) && $fell(request_reg)
      |-> $past(!alive_steady_sync));

  // The APB side drops a request without an acknowledge once clk is no
  // longer alive, so the acknowledge only needs a request seen since the last one
  logic request_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || $fell(ack_reg)) begin
      request_seen_reg <= 1'b0;
    end else if (request_sync) begin
      request_seen_reg <= 1'b1;
    end
  end

  a_ack_answers_request :
  assert property (@(posedge clk) disable iff (c_off)
      $rose(ack_reg) |-> request_sync || request_seen_reg);

  // A reset also drops ack, which is no answer
  a_ack_held :
  assert property (@(posedge clk) disable iff (c_off)
      $fell(ack_reg) && $past(rst_n) |-> $past(!request_sync));

  // After a clk reset nothing is taken, and ready stays low, until the APB
  // side has answered the notice with a ping that fell and rose again while
  // no request was up
  a_ready_after_arming :
  assert property (@(posedge clk) disable iff (c_off) ready_reg |-> $past(request_valid) && $past(armed_reg));

  a_idle_after_reset :
  assert property (@(posedge clk) c_armed && $past(!rst_n) |-> handshake_idle);

  a_ack_after_arming :
  assert property (@(posedge clk) disable iff (c_off) ack_reg |-> armed_reg);

  a_arming_after_ping :
  assert property (@(posedge clk) disable iff (c_off)
      $rose(armed_reg) |-> $past(!notice_reg) && $past(ping_sync) && $past(!request_sync));

  a_notice_until_ping_low :
  assert property (@(posedge clk) disable iff (c_off) $fell(notice_reg) |-> $past(!ping_sync));

  // Side-band: one access at a time, exactly one answer each
  logic [NUM_BANKS-1:0] outstanding_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= '0;
    end else begin
      outstanding_reg <= (outstanding_reg | m_sb_valid) & ~s_sb_valid;
    end
  end

  a_single_access :
  assert property (@(posedge clk) disable iff (c_off)
      $onehot0(m_sb_valid) && (m_sb_valid == '0 || outstanding_reg == '0));

  a_answer_expected :
  assert property (@(posedge clk) disable iff (c_off) (s_sb_valid & ~outstanding_reg) == '0);

endmodule

bind zl2_csr_cross zl2_csr_checker #(
    .NUM_BANKS(NUM_BANKS)
) u_csr_checker (
    .pclk(pclk),
    .presetn(presetn),
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .m_sb_valid(m_sb_valid),
    .s_sb_valid(s_sb_valid),
    .request_reg(request_reg),
    .request_sync(request_sync),
    .ready_reg(ready_reg),
    .ack_reg(ack_reg),
    .ack_sync(ack_sync),
    .alive_sync(alive_sync),
    .alive_steady_sync(alive_steady_sync),
    .request_valid(request_valid),
    .notice_reg(notice_reg),
    .notice_sync(notice_sync),
    .armed_reg(armed_reg),
    .handshake_idle(c_state_reg == C_IDLE),
    .ping_sync(ping_sync),
    .owed_reg(owed_reg),
    .clk_dead(clk_dead)
);
