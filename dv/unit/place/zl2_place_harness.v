// Placement units of every bank on one proximity table, as in zl2_top
module zl2_place_harness #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input clk,
    input rst_n,
    input [NUM_BANKS-1:0] trig_valid,
    input [NUM_BANKS-1:0] trig_shared,
    input [NUM_BANKS*CPN_W-1:0] trig_frame,
    input [NUM_BANKS*CLUSTER_W-1:0] trig_cluster,
    input [NUM_BANKS*NUM_CLUSTERS-1:0] trig_sharers,
    input [NUM_BANKS*LOAD_W-1:0] load,
    output [NUM_BANKS-1:0] mv_valid,
    input [NUM_BANKS-1:0] mv_ready,
    output [NUM_BANKS*CPN_W-1:0] mv_frame,
    output [NUM_BANKS*BANK_W-1:0] mv_dest,
    output [NUM_BANKS-1:0] cancel_valid,
    output [NUM_BANKS-1:0] prox_req_valid
);

  `include "zl2_defs.vh"

  wire [NUM_BANKS*NUM_CLUSTERS-1:0] prox_req_sharers;
  wire [NUM_BANKS-1:0] prox_rsp_valid;
  wire [PROX_ENTRY_W-1:0] prox_rsp_entry;

  zl2_prox #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_prox (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(prox_req_valid),
      .s_req_sharers(prox_req_sharers),
      .m_rsp_valid(prox_rsp_valid),
      .m_rsp_entry(prox_rsp_entry)
  );

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_place
      localparam integer BANK_NUM_I = bank;
      localparam [BANK_W-1:0] BANK_NUM = BANK_NUM_I[BANK_W-1:0];

      zl2_place #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) u_place (
          .clk(clk),
          .rst_n(rst_n),
          .bank_id(BANK_NUM),
          .trig_valid(trig_valid[bank]),
          .trig_shared(trig_shared[bank]),
          .trig_frame(trig_frame[bank*CPN_W+:CPN_W]),
          .trig_cluster(trig_cluster[bank*CLUSTER_W+:CLUSTER_W]),
          .trig_sharers(trig_sharers[bank*NUM_CLUSTERS+:NUM_CLUSTERS]),
          .load(load),
          .prox_req_valid(prox_req_valid[bank]),
          .prox_req_sharers(prox_req_sharers[bank*NUM_CLUSTERS+:NUM_CLUSTERS]),
          .prox_rsp_valid(prox_rsp_valid[bank]),
          .prox_rsp_entry(prox_rsp_entry),
          .mv_valid(mv_valid[bank]),
          .mv_ready(mv_ready[bank]),
          .mv_frame(mv_frame[bank*CPN_W+:CPN_W]),
          .mv_dest(mv_dest[bank*BANK_W+:BANK_W]),
          .cancel_valid(cancel_valid[bank])
      );
    end
  endgenerate

endmodule
