// Assertions for zl2_maint: held handshakes and one command at a time
module zl2_maint_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic s_maint_valid,
    input logic m_maint_done_valid,
    input logic m_slot_valid,
    input logic m_slot_ready,
    input logic [CF_W-1:0] m_slot_flit,
    input logic m_done_valid,
    input logic m_done_ready,
    input logic [CF_W-1:0] m_done_flit,
    input logic m_err_valid,
    input logic m_err_ready,
    input logic res_valid,
    input logic [1:0] res_code,
    input logic ev_valid,
    input logic ev_wait_reg,
    input logic [1:0] probe_state_reg,
    input logic unlock_wait_reg
);

  `include "zl2_defs.vh"

  localparam logic [1:0] MC_EVICT = 2'd1;
  localparam logic [1:0] MC_PROBE = 2'd2;
  localparam logic [1:0] P_IDLE = 2'd0;

  // Offers hold until taken
  a_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_slot_valid && !m_slot_ready |=> m_slot_valid && $stable(m_slot_flit));

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_done_valid && !m_done_ready |=> m_done_valid && $stable(m_done_flit));

  a_err_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_err_valid && !m_err_ready |=> m_err_valid);

  // A new command never meets one still starting here
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_maint_valid |-> !m_slot_valid && probe_state_reg == P_IDLE && !ev_wait_reg);

  // Each command reports once
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_maint_done_valid |=> !m_maint_done_valid);

  // An eviction report always has its command waiting, and at most one waits
  a_eviction_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> ev_wait_reg);

  a_one_eviction :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_code == MC_EVICT |-> !ev_wait_reg);

  // A probe that waits for an unlock stays out of the slot
  a_unlock_wait_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlock_wait_reg |-> !m_slot_valid && probe_state_reg != P_IDLE);

  // Probe answers come only for a probe this bank started
  a_probe_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_code == MC_PROBE |-> probe_state_reg != P_IDLE);

endmodule

bind zl2_maint zl2_maint_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_maint_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_maint_valid(s_maint_valid),
    .m_maint_done_valid(m_maint_done_valid),
    .m_slot_valid(m_slot_valid),
    .m_slot_ready(m_slot_ready),
    .m_slot_flit(m_slot_flit),
    .m_done_valid(m_done_valid),
    .m_done_ready(m_done_ready),
    .m_done_flit(m_done_flit),
    .m_err_valid(m_err_valid),
    .m_err_ready(m_err_ready),
    .res_valid(res_valid),
    .res_code(res_code),
    .ev_valid(ev_valid),
    .ev_wait_reg(ev_wait_reg),
    .probe_state_reg(probe_state_reg),
    .unlock_wait_reg(unlock_wait_reg)
);
