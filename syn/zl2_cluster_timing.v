// Timing wrapper: cluster stop 1 of the full build with its agent and banks.
// It is synthesized with the units as black boxes and linked in OpenSTA to
// their own netlists, so paths through the stop are timed between the real
// registers on both sides. Cluster, ring link and side-band ports are ports
// of the wrapper.
module zl2_cluster_timing #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    init_done,
    s_req_valid,
    s_req_ready,
    s_req_core,
    s_req_op,
    s_req_id,
    s_req_addr,
    m_rsp_valid,
    m_rsp_ready,
    m_rsp_core,
    m_rsp_id,
    m_rsp_op,
    m_rsp_err,
    m_rdat_valid,
    m_rdat_ready,
    m_rdat_core,
    m_rdat_id,
    m_rdat_state,
    m_rdat_beat,
    m_rdat_last,
    m_rdat_err,
    m_rdat_data,
    m_snp_valid,
    m_snp_ready,
    m_snp_core,
    m_snp_op,
    m_snp_id,
    m_snp_addr,
    s_srsp_valid,
    s_srsp_ready,
    s_srsp_core,
    s_srsp_id,
    s_wdat_valid,
    s_wdat_ready,
    s_wdat_core,
    s_wdat_kind,
    s_wdat_id,
    s_wdat_beat,
    s_wdat_last,
    s_wdat_data,
    s_hint_valid,
    s_hint_ready,
    s_hint_core,
    s_hint_page,
    s_cw_ctrl_slot,
    m_cw_ctrl_slot,
    s_ccw_ctrl_slot,
    m_ccw_ctrl_slot,
    s_cw_data_slot,
    m_cw_data_slot,
    s_ccw_data_slot,
    m_ccw_data_slot,
    s_sb_valid,
    s_sb_write,
    s_sb_addr,
    s_sb_wdata,
    m_sb_valid,
    m_sb_rdata,
    cfg_ctrl,
    cfg_thresh,
    cfg_rate_cap,
    m_err_valid,
    m_err_cause,
    m_err_addr,
    bank_init_done
);

  `include "zl2_defs.vh"

  localparam STOP = 1;
  localparam BANKS = 2;
  localparam ID_W = 4;
  localparam SNP_ID_W = 8;
  localparam BEAT_W = 256;
  localparam SB_ADDR_W = 6;
  localparam SB_DATA_W = 32;
  localparam ERR_CAUSE_W = 4;
  localparam RATE_CAP_W = 16;

  input clk;
  input rst_n;
  input init_done;

  // Cluster
  input s_req_valid;
  output s_req_ready;
  input s_req_core;
  input [1:0] s_req_op;
  input [ID_W-1:0] s_req_id;
  input [PA_W-1:0] s_req_addr;
  output m_rsp_valid;
  input m_rsp_ready;
  output m_rsp_core;
  output [ID_W-1:0] m_rsp_id;
  output [1:0] m_rsp_op;
  output m_rsp_err;
  output m_rdat_valid;
  input m_rdat_ready;
  output m_rdat_core;
  output [ID_W-1:0] m_rdat_id;
  output [STATE_W-1:0] m_rdat_state;
  output m_rdat_beat;
  output m_rdat_last;
  output m_rdat_err;
  output [BEAT_W-1:0] m_rdat_data;
  output m_snp_valid;
  input m_snp_ready;
  output m_snp_core;
  output m_snp_op;
  output [SNP_ID_W-1:0] m_snp_id;
  output [PA_W-1:0] m_snp_addr;
  input s_srsp_valid;
  output s_srsp_ready;
  input s_srsp_core;
  input [SNP_ID_W-1:0] s_srsp_id;
  input s_wdat_valid;
  output s_wdat_ready;
  input s_wdat_core;
  input s_wdat_kind;
  input [SNP_ID_W-1:0] s_wdat_id;
  input s_wdat_beat;
  input s_wdat_last;
  input [BEAT_W-1:0] s_wdat_data;
  input s_hint_valid;
  output s_hint_ready;
  input s_hint_core;
  input [PAGE_W-1:0] s_hint_page;

  // Ring links
  input [CTRL_SLOT_W-1:0] s_cw_ctrl_slot;
  output [CTRL_SLOT_W-1:0] m_cw_ctrl_slot;
  input [CTRL_SLOT_W-1:0] s_ccw_ctrl_slot;
  output [CTRL_SLOT_W-1:0] m_ccw_ctrl_slot;
  input [DATA_SLOT_W-1:0] s_cw_data_slot;
  output [DATA_SLOT_W-1:0] m_cw_data_slot;
  input [DATA_SLOT_W-1:0] s_ccw_data_slot;
  output [DATA_SLOT_W-1:0] m_ccw_data_slot;

  // Bank side-band and configuration
  input [BANKS-1:0] s_sb_valid;
  input [BANKS-1:0] s_sb_write;
  input [BANKS*SB_ADDR_W-1:0] s_sb_addr;
  input [BANKS*SB_DATA_W-1:0] s_sb_wdata;
  output [BANKS-1:0] m_sb_valid;
  output [BANKS*SB_DATA_W-1:0] m_sb_rdata;
  input [31:0] cfg_ctrl;
  input [31:0] cfg_thresh;
  input [RATE_CAP_W-1:0] cfg_rate_cap;
  output [BANKS-1:0] m_err_valid;
  output [BANKS*ERR_CAUSE_W-1:0] m_err_cause;
  output [BANKS*LINE_ADDR_W-1:0] m_err_addr;
  output [BANKS-1:0] bank_init_done;

  // Stop ports, agent at 0 and banks at 1 and 2
  wire [EP_PER_STOP-1:0] req_valid;
  wire [EP_PER_STOP-1:0] req_ready;
  wire [EP_PER_STOP*CF_W-1:0] req_flit;
  wire [EP_PER_STOP-1:0] snp_valid;
  wire [EP_PER_STOP-1:0] snp_ready;
  wire [EP_PER_STOP*CF_W-1:0] snp_flit;
  wire [EP_PER_STOP-1:0] rsp_valid;
  wire [EP_PER_STOP-1:0] rsp_ready;
  wire [EP_PER_STOP*CF_W-1:0] rsp_flit;
  wire [EP_PER_STOP-1:0] dat_valid;
  wire [EP_PER_STOP-1:0] dat_ready;
  wire [EP_PER_STOP*DF_W-1:0] dat_flit;
  wire [EP_PER_STOP-1:0] mig_valid;
  wire [EP_PER_STOP-1:0] mig_ready;
  wire [EP_PER_STOP*DF_W-1:0] mig_flit;
  wire [2*EP_PER_STOP-1:0] ctrl_valid;
  wire [2*EP_PER_STOP*CF_W-1:0] ctrl_flit;
  wire [2*EP_PER_STOP-1:0] data_valid;
  wire [2*EP_PER_STOP*DF_W-1:0] data_flit;

  assign snp_valid[0] = 1'b0;
  assign snp_flit[0+:CF_W] = {CF_W{1'b0}};

  zl2_ring #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .stop_id(STOP[STOP_W-1:0]),
      .s_req_valid(req_valid),
      .s_req_ready(req_ready),
      .s_req_flit(req_flit),
      .s_snp_valid(snp_valid),
      .s_snp_ready(snp_ready),
      .s_snp_flit(snp_flit),
      .s_rsp_valid(rsp_valid),
      .s_rsp_ready(rsp_ready),
      .s_rsp_flit(rsp_flit),
      .s_dat_valid(dat_valid),
      .s_dat_ready(dat_ready),
      .s_dat_flit(dat_flit),
      .s_mig_valid(mig_valid),
      .s_mig_ready(mig_ready),
      .s_mig_flit(mig_flit),
      .m_ctrl_valid(ctrl_valid),
      .m_ctrl_flit(ctrl_flit),
      .m_data_valid(data_valid),
      .m_data_flit(data_flit),
      .s_cw_ctrl_slot(s_cw_ctrl_slot),
      .m_cw_ctrl_slot(m_cw_ctrl_slot),
      .s_ccw_ctrl_slot(s_ccw_ctrl_slot),
      .m_ccw_ctrl_slot(m_ccw_ctrl_slot),
      .s_cw_data_slot(s_cw_data_slot),
      .m_cw_data_slot(m_cw_data_slot),
      .s_ccw_data_slot(s_ccw_data_slot),
      .m_ccw_data_slot(m_ccw_data_slot)
  );

  zl2_agent #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_agent (
      .clk(clk),
      .rst_n(rst_n),
      .cluster_id({CLUSTER_W{1'b0}}),
      .init_done(init_done),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_core(s_req_core),
      .s_req_op(s_req_op),
      .s_req_id(s_req_id),
      .s_req_addr(s_req_addr),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_core(m_rsp_core),
      .m_rsp_id(m_rsp_id),
      .m_rsp_op(m_rsp_op),
      .m_rsp_err(m_rsp_err),
      .m_rdat_valid(m_rdat_valid),
      .m_rdat_ready(m_rdat_ready),
      .m_rdat_core(m_rdat_core),
      .m_rdat_id(m_rdat_id),
      .m_rdat_state(m_rdat_state),
      .m_rdat_beat(m_rdat_beat),
      .m_rdat_last(m_rdat_last),
      .m_rdat_err(m_rdat_err),
      .m_rdat_data(m_rdat_data),
      .m_snp_valid(m_snp_valid),
      .m_snp_ready(m_snp_ready),
      .m_snp_core(m_snp_core),
      .m_snp_op(m_snp_op),
      .m_snp_id(m_snp_id),
      .m_snp_addr(m_snp_addr),
      .s_srsp_valid(s_srsp_valid),
      .s_srsp_ready(s_srsp_ready),
      .s_srsp_core(s_srsp_core),
      .s_srsp_id(s_srsp_id),
      .s_wdat_valid(s_wdat_valid),
      .s_wdat_ready(s_wdat_ready),
      .s_wdat_core(s_wdat_core),
      .s_wdat_kind(s_wdat_kind),
      .s_wdat_id(s_wdat_id),
      .s_wdat_beat(s_wdat_beat),
      .s_wdat_last(s_wdat_last),
      .s_wdat_data(s_wdat_data),
      .s_hint_valid(s_hint_valid),
      .s_hint_ready(s_hint_ready),
      .s_hint_core(s_hint_core),
      .s_hint_page(s_hint_page),
      .m_ring_req_valid(req_valid[0]),
      .m_ring_req_ready(req_ready[0]),
      .m_ring_req_flit(req_flit[0+:CF_W]),
      .m_ring_rsp_valid(rsp_valid[0]),
      .m_ring_rsp_ready(rsp_ready[0]),
      .m_ring_rsp_flit(rsp_flit[0+:CF_W]),
      .m_ring_dat_valid(dat_valid[0]),
      .m_ring_dat_ready(dat_ready[0]),
      .m_ring_dat_flit(dat_flit[0+:DF_W]),
      .m_ring_mig_valid(mig_valid[0]),
      .m_ring_mig_ready(mig_ready[0]),
      .m_ring_mig_flit(mig_flit[0+:DF_W]),
      .s_ring_ctrl_valid(ctrl_valid[0+:2]),
      .s_ring_ctrl_flit(ctrl_flit[0+:2*CF_W]),
      .s_ring_data_valid(data_valid[0+:2]),
      .s_ring_data_flit(data_flit[0+:2*DF_W])
  );

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam integer EP = 1 + bank;

      localparam integer BANK_NUM_I = bank;
      localparam [BANK_W-1:0] BANK_NUM = BANK_NUM_I[BANK_W-1:0];

      zl2_bank #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .bank_id(BANK_NUM),
          .m_ring_req_valid(req_valid[EP]),
          .m_ring_req_ready(req_ready[EP]),
          .m_ring_req_flit(req_flit[EP*CF_W+:CF_W]),
          .m_ring_snp_valid(snp_valid[EP]),
          .m_ring_snp_ready(snp_ready[EP]),
          .m_ring_snp_flit(snp_flit[EP*CF_W+:CF_W]),
          .m_ring_rsp_valid(rsp_valid[EP]),
          .m_ring_rsp_ready(rsp_ready[EP]),
          .m_ring_rsp_flit(rsp_flit[EP*CF_W+:CF_W]),
          .m_ring_dat_valid(dat_valid[EP]),
          .m_ring_dat_ready(dat_ready[EP]),
          .m_ring_dat_flit(dat_flit[EP*DF_W+:DF_W]),
          .m_ring_mig_valid(mig_valid[EP]),
          .m_ring_mig_ready(mig_ready[EP]),
          .m_ring_mig_flit(mig_flit[EP*DF_W+:DF_W]),
          .s_ring_ctrl_valid(ctrl_valid[EP*2+:2]),
          .s_ring_ctrl_flit(ctrl_flit[EP*2*CF_W+:2*CF_W]),
          .s_ring_data_valid(data_valid[EP*2+:2]),
          .s_ring_data_flit(data_flit[EP*2*DF_W+:2*DF_W]),
          .s_sb_valid(s_sb_valid[bank]),
          .s_sb_write(s_sb_write[bank]),
          .s_sb_addr(s_sb_addr[bank*SB_ADDR_W+:SB_ADDR_W]),
          .s_sb_wdata(s_sb_wdata[bank*SB_DATA_W+:SB_DATA_W]),
          .m_sb_valid(m_sb_valid[bank]),
          .m_sb_rdata(m_sb_rdata[bank*SB_DATA_W+:SB_DATA_W]),
          .cfg_ctrl(cfg_ctrl),
          .cfg_thresh(cfg_thresh),
          .cfg_rate_cap(cfg_rate_cap),
          .m_err_valid(m_err_valid[bank]),
          .m_err_cause(m_err_cause[bank*ERR_CAUSE_W+:ERR_CAUSE_W]),
          .m_err_addr(m_err_addr[bank*LINE_ADDR_W+:LINE_ADDR_W]),
          .init_done(bank_init_done[bank])
      );
    end
  endgenerate

endmodule
