// Ring stop with three endpoint positions on the control and data rings.
// Each ring runs both directions slotted with one register per hop, and a
// slot is {valid, reserved, reserving stop, flit} from the top bit down. The
// control ring serves RSP ahead of SNP ahead of REQ and the data ring DAT
// ahead of MIG, with any flit that has waited its age limit served first.

module zl2_ring #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    stop_id,
    s_req_valid,
    s_req_ready,
    s_req_flit,
    s_snp_valid,
    s_snp_ready,
    s_snp_flit,
    s_rsp_valid,
    s_rsp_ready,
    s_rsp_flit,
    s_dat_valid,
    s_dat_ready,
    s_dat_flit,
    s_mig_valid,
    s_mig_ready,
    s_mig_flit,
    m_ctrl_valid,
    m_ctrl_flit,
    m_data_valid,
    m_data_flit,
    s_cw_ctrl_slot,
    m_cw_ctrl_slot,
    s_ccw_ctrl_slot,
    m_ccw_ctrl_slot,
    s_cw_data_slot,
    m_cw_data_slot,
    s_ccw_data_slot,
    m_ccw_data_slot
);

  `include "zl2_defs.vh"

  localparam EJECT_SLOTS = EP_PER_STOP * 2;

  // MIG ages after MIG_AGE_CYCLES. The other lanes age after STARVE_CYCLES,
  // so a steady stream on a more urgent lane cannot hold them back for good.
  localparam AGE_W = 8;
  localparam [AGE_W-1:0] CTRL_AGE = STARVE_CYCLES;
  localparam [AGE_W-1:0] DAT_AGE = STARVE_CYCLES;
  localparam [AGE_W-1:0] MIG_AGE = MIG_AGE_CYCLES;

  input wire clk;
  input wire rst_n;
  input wire [STOP_W-1:0] stop_id;

  // Injection
  input wire [EP_PER_STOP-1:0] s_req_valid;
  output wire [EP_PER_STOP-1:0] s_req_ready;
  input wire [EP_PER_STOP*CF_W-1:0] s_req_flit;
  input wire [EP_PER_STOP-1:0] s_snp_valid;
  output wire [EP_PER_STOP-1:0] s_snp_ready;
  input wire [EP_PER_STOP*CF_W-1:0] s_snp_flit;
  input wire [EP_PER_STOP-1:0] s_rsp_valid;
  output wire [EP_PER_STOP-1:0] s_rsp_ready;
  input wire [EP_PER_STOP*CF_W-1:0] s_rsp_flit;
  input wire [EP_PER_STOP-1:0] s_dat_valid;
  output wire [EP_PER_STOP-1:0] s_dat_ready;
  input wire [EP_PER_STOP*DF_W-1:0] s_dat_flit;
  input wire [EP_PER_STOP-1:0] s_mig_valid;
  output wire [EP_PER_STOP-1:0] s_mig_ready;
  input wire [EP_PER_STOP*DF_W-1:0] s_mig_flit;

  // Ejection
  output wire [EJECT_SLOTS-1:0] m_ctrl_valid;
  output wire [EJECT_SLOTS*CF_W-1:0] m_ctrl_flit;
  output wire [EJECT_SLOTS-1:0] m_data_valid;
  output wire [EJECT_SLOTS*DF_W-1:0] m_data_flit;

  // Ring links
  input wire [CTRL_SLOT_W-1:0] s_cw_ctrl_slot;
  output wire [CTRL_SLOT_W-1:0] m_cw_ctrl_slot;
  input wire [CTRL_SLOT_W-1:0] s_ccw_ctrl_slot;
  output wire [CTRL_SLOT_W-1:0] m_ccw_ctrl_slot;
  input wire [DATA_SLOT_W-1:0] s_cw_data_slot;
  output wire [DATA_SLOT_W-1:0] m_cw_data_slot;
  input wire [DATA_SLOT_W-1:0] s_ccw_data_slot;
  output wire [DATA_SLOT_W-1:0] m_ccw_data_slot;

  // Control ring, lanes in order RSP, SNP, REQ
  wire [3*EP_PER_STOP-1:0] ctrl_ready;

  zl2_ring_channel #(
      .FLIT_W(CF_W),
      .LANES(3),
      .ENDPOINTS(EP_PER_STOP),
      .DST_LSB(CF_DST_LSB),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .NUM_STOPS(NUM_STOPS),
      .STARVE_CYCLES(STARVE_CYCLES),
      .AGE_W(AGE_W),
      .AGE_CYCLES({CTRL_AGE, CTRL_AGE, CTRL_AGE})
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .stop_id(stop_id),
      .s_valid({s_req_valid, s_snp_valid, s_rsp_valid}),
      .s_ready(ctrl_ready),
      .s_flit({s_req_flit, s_snp_flit, s_rsp_flit}),
      .m_valid(m_ctrl_valid),
      .m_flit(m_ctrl_flit),
      .s_cw_slot(s_cw_ctrl_slot),
      .m_cw_slot(m_cw_ctrl_slot),
      .s_ccw_slot(s_ccw_ctrl_slot),
      .m_ccw_slot(m_ccw_ctrl_slot)
  );

  assign s_rsp_ready = ctrl_ready[0+:EP_PER_STOP];
  assign s_snp_ready = ctrl_ready[EP_PER_STOP+:EP_PER_STOP];
  assign s_req_ready = ctrl_ready[2*EP_PER_STOP+:EP_PER_STOP];

  // Data ring, lanes in order DAT, MIG
  wire [2*EP_PER_STOP-1:0] data_ready;

  zl2_ring_channel #(
      .FLIT_W(DF_W),
      .LANES(2),
      .ENDPOINTS(EP_PER_STOP),
      .DST_LSB(RING_DATA_W + DH_DST_LSB),
      .STOP_W(STOP_W),
      .PORT_W(PORT_W),
      .NUM_STOPS(NUM_STOPS),
      .STARVE_CYCLES(STARVE_CYCLES),
      .AGE_W(AGE_W),
      .AGE_CYCLES({MIG_AGE, DAT_AGE})
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .stop_id(stop_id),
      .s_valid({s_mig_valid, s_dat_valid}),
      .s_ready(data_ready),
      .s_flit({s_mig_flit, s_dat_flit}),
      .m_valid(m_data_valid),
      .m_flit(m_data_flit),
      .s_cw_slot(s_cw_data_slot),
      .m_cw_slot(m_cw_data_slot),
      .s_ccw_slot(s_ccw_data_slot),
      .m_ccw_slot(m_ccw_data_slot)
  );

  assign s_dat_ready = data_ready[0+:EP_PER_STOP];
  assign s_mig_ready = data_ready[EP_PER_STOP+:EP_PER_STOP];

endmodule
