// Assertions for zl2_bank
module zl2_bank_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic [1:0] req_valid,
    input logic [1:0] slot_placed,
    input logic [4:0] inject_valid,
    input logic [4:0] inject_ready,
    input logic [CF_W-1:0] req_flit,
    input logic [CF_W-1:0] snp_flit,
    input logic [CF_W-1:0] rsp_flit,
    input logic [DF_W-1:0] dat_flit,
    input logic s_sb_valid,
    input logic m_sb_valid
);

  `include "zl2_defs.vh"

  // Requests arrive only under credits, so every one finds a free slot
  a_request_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid & ~slot_placed) == 2'b00);

  // Agents hold their requests until every bank has finished its sweep
  a_no_request_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid != 2'b00 |-> init_done);

  // Nothing is offered while the bank is in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> inject_valid == 5'b00000);

  // Injection flits hold until taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_valid[0] && !inject_ready[0] |=> inject_valid[0] && $stable(req_flit));

  a_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_valid[1] && !inject_ready[1] |=> inject_valid[1] && $stable(snp_flit));

  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_valid[2] && !inject_ready[2] |=> inject_valid[2] && $stable(rsp_flit));

  a_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_valid[3] && !inject_ready[3] |=> inject_valid[3] && $stable(dat_flit));

  a_mig_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !inject_valid[4]);

  // The side-band answers every access exactly once, one cycle later
  a_sideband_answer :
  assert property (@(posedge clk) disable iff (!rst_n) m_sb_valid == $past(s_sb_valid));

endmodule

bind zl2_bank zl2_bank_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_bank_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .req_valid(req_valid),
    .slot_placed(u_ingress.placed),
    .inject_valid({m_ring_mig_valid, m_ring_dat_valid, m_ring_rsp_valid, m_ring_snp_valid,
                   m_ring_req_valid}),
    .inject_ready({m_ring_mig_ready, m_ring_dat_ready, m_ring_rsp_ready, m_ring_snp_ready,
                   m_ring_req_ready}),
    .req_flit(m_ring_req_flit),
    .snp_flit(m_ring_snp_flit),
    .rsp_flit(m_ring_rsp_flit),
    .dat_flit(m_ring_dat_flit),
    .s_sb_valid(s_sb_valid),
    .m_sb_valid(m_sb_valid)
);
