// Ring of stops wired as at the top level, with packed test ports

module zl2_ring_tb (
    clk,
    rst_n,
    offer_valid,
    offer_ready,
    offer_dst,
    offer_mark,
    eject_valid,
    eject_info,
    link_info
);
  parameter NUM_BANKS = 16;
  parameter BANK_BYTES = 65536;
  parameter RING_DATA_W = 512;
  parameter REMAP_ENTRIES = 128;

  `include "zl2_defs.vh"

  localparam MARK_W = 24;
  localparam LANES = 5;
  localparam PORTS = LANES * EP_PER_STOP;
  localparam EJECT_SLOTS = 2 * EP_PER_STOP;
  localparam EJECT_PER_STOP = 2 * EJECT_SLOTS;
  localparam INFO_W = 1 + 2 + EP_W + EP_W + MARK_W;
  localparam LINK_W = 1 + 1 + STOP_W + EP_W + MARK_W;
  localparam LINKS_PER_STOP = 4;

  input wire clk;
  input wire rst_n;

  // Offer port index is (stop * LANES + lane) * EP_PER_STOP + endpoint with
  // lanes REQ, SNP, RSP, DAT, MIG
  input wire [NUM_STOPS*PORTS-1:0] offer_valid;
  output wire [NUM_STOPS*PORTS-1:0] offer_ready;
  input wire [NUM_STOPS*PORTS*EP_W-1:0] offer_dst;
  input wire [NUM_STOPS*PORTS*MARK_W-1:0] offer_mark;

  // Ejection index is stop * 12 + ring * 6 + endpoint * 2 + direction, and
  // info is {pattern ok, lane, src, dst, mark}
  output wire [NUM_STOPS*EJECT_PER_STOP-1:0] eject_valid;
  output wire [NUM_STOPS*EJECT_PER_STOP*INFO_W-1:0] eject_info;

  // Output links, index stop * 4 + ring * 2 + direction, each
  // {valid, reserved, reserver, dst, mark}
  output wire [NUM_STOPS*LINKS_PER_STOP*LINK_W-1:0] link_info;

  // Every bit outside lane, dst and src comes from the mark, each 32-bit word
  // being {mark[7:0], mark} salted by its position, so an ejected flit can be
  // checked whole against its own mark.
  localparam WORDS = (DF_W + 31) / 32;

  function [WORDS*32-1:0] salt;
    input integer words;
    integer word;
    begin
      salt = {(WORDS * 32) {1'b0}};
      for (word = 0; word < words; word = word + 1) begin
        salt[word*32+:32] = word * 32'h9e37_79b9;
      end
    end
  endfunction

  localparam [WORDS*32-1:0] SALT = salt(WORDS);

  function [CF_W-1:0] ctrl_flit;
    input [CTRL_LANE_W-1:0] lane;
    input [EP_W-1:0] dst;
    input [EP_W-1:0] src;
    input [MARK_W-1:0] mark;
    reg [WORDS*32-1:0] pattern;
    begin
      pattern = {WORDS{mark[7:0], mark}} ^ SALT;
      ctrl_flit = pattern[CF_W-1:0];
      ctrl_flit[MARK_W-1:0] = mark;
      ctrl_flit[CF_LANE_LSB+:CTRL_LANE_W] = lane;
      ctrl_flit[CF_DST_LSB+:EP_W] = dst;
      ctrl_flit[CF_SRC_LSB+:EP_W] = src;
    end
  endfunction

  function [DF_W-1:0] data_flit;
    input lane;
    input [EP_W-1:0] dst;
    input [EP_W-1:0] src;
    input [MARK_W-1:0] mark;
    reg [WORDS*32-1:0] pattern;
    begin
      pattern = {WORDS{mark[7:0], mark}} ^ SALT;
      data_flit = pattern[DF_W-1:0];
      data_flit[MARK_W-1:0] = mark;
      data_flit[RING_DATA_W+DH_LANE_LSB] = lane;
      data_flit[RING_DATA_W+DH_DST_LSB+:EP_W] = dst;
      data_flit[RING_DATA_W+DH_SRC_LSB+:EP_W] = src;
    end
  endfunction

  wire [CTRL_SLOT_W-1:0] cw_ctrl_link [0:NUM_STOPS-1];
  wire [CTRL_SLOT_W-1:0] ccw_ctrl_link[0:NUM_STOPS-1];
  wire [DATA_SLOT_W-1:0] cw_data_link [0:NUM_STOPS-1];
  wire [DATA_SLOT_W-1:0] ccw_data_link[0:NUM_STOPS-1];

  genvar stop;
  genvar endpoint;
  genvar slot;
  generate
    for (stop = 0; stop < NUM_STOPS; stop = stop + 1) begin : g_stop
      localparam UPSTREAM = (stop == 0) ? NUM_STOPS - 1 : stop - 1;
      localparam DOWNSTREAM = (stop == NUM_STOPS - 1) ? 0 : stop + 1;
      localparam BASE = stop * PORTS;

      wire [EP_PER_STOP-1:0] req_valid = offer_valid[BASE+0*EP_PER_STOP+:EP_PER_STOP];
      wire [EP_PER_STOP-1:0] snp_valid = offer_valid[BASE+1*EP_PER_STOP+:EP_PER_STOP];
      wire [EP_PER_STOP-1:0] rsp_valid = offer_valid[BASE+2*EP_PER_STOP+:EP_PER_STOP];
      wire [EP_PER_STOP-1:0] dat_valid = offer_valid[BASE+3*EP_PER_STOP+:EP_PER_STOP];
      wire [EP_PER_STOP-1:0] mig_valid = offer_valid[BASE+4*EP_PER_STOP+:EP_PER_STOP];
      wire [EP_PER_STOP-1:0] req_ready;
      wire [EP_PER_STOP-1:0] snp_ready;
      wire [EP_PER_STOP-1:0] rsp_ready;
      wire [EP_PER_STOP-1:0] dat_ready;
      wire [EP_PER_STOP-1:0] mig_ready;
      wire [EP_PER_STOP*CF_W-1:0] req_flit;
      wire [EP_PER_STOP*CF_W-1:0] snp_flit;
      wire [EP_PER_STOP*CF_W-1:0] rsp_flit;
      wire [EP_PER_STOP*DF_W-1:0] dat_flit;
      wire [EP_PER_STOP*DF_W-1:0] mig_flit;
      wire [EJECT_SLOTS-1:0] ctrl_valid;
      wire [EJECT_SLOTS*CF_W-1:0] ctrl_flit_out;
      wire [EJECT_SLOTS-1:0] data_valid;
      wire [EJECT_SLOTS*DF_W-1:0] data_flit_out;

      assign offer_ready[BASE+:PORTS] = {mig_ready, dat_ready, rsp_ready, snp_ready, req_ready};

      for (endpoint = 0; endpoint < EP_PER_STOP; endpoint = endpoint + 1) begin : g_endpoint
        localparam [EP_W-1:0] SRC = stop * 4 + endpoint;
        localparam REQ_PORT = BASE + 0 * EP_PER_STOP + endpoint;
        localparam SNP_PORT = BASE + 1 * EP_PER_STOP + endpoint;
        localparam RSP_PORT = BASE + 2 * EP_PER_STOP + endpoint;
        localparam DAT_PORT = BASE + 3 * EP_PER_STOP + endpoint;
        localparam MIG_PORT = BASE + 4 * EP_PER_STOP + endpoint;

        assign req_flit[endpoint*CF_W+:CF_W] = ctrl_flit(
            LANE_REQ, offer_dst[REQ_PORT*EP_W+:EP_W], SRC, offer_mark[REQ_PORT*MARK_W+:MARK_W]
        );
        assign snp_flit[endpoint*CF_W+:CF_W] = ctrl_flit(
            LANE_SNP, offer_dst[SNP_PORT*EP_W+:EP_W], SRC, offer_mark[SNP_PORT*MARK_W+:MARK_W]
        );
        assign rsp_flit[endpoint*CF_W+:CF_W] = ctrl_flit(
            LANE_RSP, offer_dst[RSP_PORT*EP_W+:EP_W], SRC, offer_mark[RSP_PORT*MARK_W+:MARK_W]
        );
        assign dat_flit[endpoint*DF_W+:DF_W] = data_flit(
            LANE_DAT, offer_dst[DAT_PORT*EP_W+:EP_W], SRC, offer_mark[DAT_PORT*MARK_W+:MARK_W]
        );
        assign mig_flit[endpoint*DF_W+:DF_W] = data_flit(
            LANE_MIG, offer_dst[MIG_PORT*EP_W+:EP_W], SRC, offer_mark[MIG_PORT*MARK_W+:MARK_W]
        );
      end

      localparam integer STOP_NUM_I = stop;
      localparam [STOP_W-1:0] STOP_NUM = STOP_NUM_I[STOP_W-1:0];

      zl2_ring #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) u_ring (
          .clk(clk),
          .rst_n(rst_n),
          .stop_id(STOP_NUM),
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
          .m_ctrl_flit(ctrl_flit_out),
          .m_data_valid(data_valid),
          .m_data_flit(data_flit_out),
          .s_cw_ctrl_slot(cw_ctrl_link[UPSTREAM]),
          .m_cw_ctrl_slot(cw_ctrl_link[stop]),
          .s_ccw_ctrl_slot(ccw_ctrl_link[DOWNSTREAM]),
          .m_ccw_ctrl_slot(ccw_ctrl_link[stop]),
          .s_cw_data_slot(cw_data_link[UPSTREAM]),
          .m_cw_data_slot(cw_data_link[stop]),
          .s_ccw_data_slot(ccw_data_link[DOWNSTREAM]),
          .m_ccw_data_slot(ccw_data_link[stop])
      );

      // Ejected flits, checked against the mark pattern
      for (slot = 0; slot < EJECT_SLOTS; slot = slot + 1) begin : g_eject
        localparam CTRL_INDEX = stop * EJECT_PER_STOP + slot;
        localparam DATA_INDEX = stop * EJECT_PER_STOP + EJECT_SLOTS + slot;

        wire [CF_W-1:0] cflit = ctrl_flit_out[slot*CF_W+:CF_W];
        wire [DF_W-1:0] dflit = data_flit_out[slot*DF_W+:DF_W];
        wire [CTRL_LANE_W-1:0] clane = cflit[CF_LANE_LSB+:CTRL_LANE_W];
        wire [EP_W-1:0] cdst = cflit[CF_DST_LSB+:EP_W];
        wire [EP_W-1:0] csrc = cflit[CF_SRC_LSB+:EP_W];
        wire [MARK_W-1:0] cmark = cflit[MARK_W-1:0];
        wire dlane = dflit[RING_DATA_W+DH_LANE_LSB];
        wire [EP_W-1:0] ddst = dflit[RING_DATA_W+DH_DST_LSB+:EP_W];
        wire [EP_W-1:0] dsrc = dflit[RING_DATA_W+DH_SRC_LSB+:EP_W];
        wire [MARK_W-1:0] dmark = dflit[MARK_W-1:0];
        wire cok = (cflit == ctrl_flit(clane, cdst, csrc, cmark));
        wire dok = (dflit == data_flit(dlane, ddst, dsrc, dmark));

        assign eject_valid[CTRL_INDEX] = ctrl_valid[slot];
        assign eject_valid[DATA_INDEX] = data_valid[slot];
        assign eject_info[CTRL_INDEX*INFO_W+:INFO_W] = {cok, clane, csrc, cdst, cmark};
        assign eject_info[DATA_INDEX*INFO_W+:INFO_W] = {dok, 1'b0, dlane, dsrc, ddst, dmark};
      end

      // Link state
      assign link_info[(stop*LINKS_PER_STOP+0)*LINK_W+:LINK_W] = {
        cw_ctrl_link[stop][CTRL_SLOT_W-1-:2+STOP_W],
        cw_ctrl_link[stop][CF_DST_LSB+:EP_W],
        cw_ctrl_link[stop][MARK_W-1:0]
      };
      assign link_info[(stop*LINKS_PER_STOP+1)*LINK_W+:LINK_W] = {
        ccw_ctrl_link[stop][CTRL_SLOT_W-1-:2+STOP_W],
        ccw_ctrl_link[stop][CF_DST_LSB+:EP_W],
        ccw_ctrl_link[stop][MARK_W-1:0]
      };
      assign link_info[(stop*LINKS_PER_STOP+2)*LINK_W+:LINK_W] = {
        cw_data_link[stop][DATA_SLOT_W-1-:2+STOP_W],
        cw_data_link[stop][RING_DATA_W+DH_DST_LSB+:EP_W],
        cw_data_link[stop][MARK_W-1:0]
      };
      assign link_info[(stop*LINKS_PER_STOP+3)*LINK_W+:LINK_W] = {
        ccw_data_link[stop][DATA_SLOT_W-1-:2+STOP_W],
        ccw_data_link[stop][RING_DATA_W+DH_DST_LSB+:EP_W],
        ccw_data_link[stop][MARK_W-1:0]
      };
    end
  endgenerate

endmodule
