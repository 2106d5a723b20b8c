// Swap engines of every bank with their remap tables and the migration
// arbiter. The testbench plays the ring, the agents, the line movers and the
// counter units.
module zl2_mig_harness #(
    parameter NUM_BANKS = 4,
    parameter BANK_BYTES = 65536,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 128
) (
    input clk,
    input rst_n,
    input [31:0] cfg_ctrl,
    input [15:0] cfg_rate_cap,
    input [NUM_BANKS*2-1:0] s_ring_valid,
    input [NUM_BANKS*2*DF_W-1:0] s_ring_flit,
    output [NUM_BANKS-1:0] m_ring_valid,
    input [NUM_BANKS-1:0] m_ring_ready,
    output [NUM_BANKS*DF_W-1:0] m_ring_flit,
    output [NUM_BANKS-1:0] xf_cmd_valid,
    input [NUM_BANKS-1:0] xf_cmd_ready,
    output [NUM_BANKS*XF_OP_W-1:0] xf_cmd_op,
    output [NUM_BANKS*CPN_W-1:0] xf_cmd_frame,
    output [NUM_BANKS*CPN_W-1:0] xf_cmd_partner_frame,
    output [NUM_BANKS*EP_W-1:0] xf_cmd_partner_ep,
    output [NUM_BANKS*PAGE_W-1:0] xf_cmd_page_out,
    output [NUM_BANKS*PAGE_W-1:0] xf_cmd_page_in,
    output [NUM_BANKS*64-1:0] xf_cmd_vector,
    output [NUM_BANKS*5-1:0] xf_cmd_count,
    output [NUM_BANKS*2-1:0] xf_cmd_empty,
    input [NUM_BANKS-1:0] xf_done_valid,
    input [NUM_BANKS-1:0] xf_done_ok,
    input [NUM_BANKS*64-1:0] xf_done_vector,
    input [NUM_BANKS*5-1:0] xf_done_count,
    input [NUM_BANKS-1:0] xf_drained,
    input [NUM_BANKS-1:0] mv_valid,
    output [NUM_BANKS-1:0] mv_ready,
    input [NUM_BANKS*CPN_W-1:0] mv_frame,
    input [NUM_BANKS*BANK_W-1:0] mv_dest,
    output [NUM_BANKS-1:0] fc_valid,
    input [NUM_BANKS-1:0] fc_ready,
    input [NUM_BANKS-1:0] fc_rsp_valid,
    input [NUM_BANKS-1:0] fc_rsp_ok,
    input [NUM_BANKS*CPN_W-1:0] fc_rsp_frame,
    output [NUM_BANKS-1:0] hx_rd_valid,
    output [NUM_BANKS*CPN_W-1:0] hx_rd_frame,
    input [NUM_BANKS-1:0] hx_rd_rsp_valid,
    input [NUM_BANKS*HEAT_ENTRY_W-1:0] hx_rd_rsp_entry,
    output [NUM_BANKS-1:0] hx_wr_valid,
    output [NUM_BANKS*CPN_W-1:0] hx_wr_frame,
    output [NUM_BANKS*HEAT_ENTRY_W-1:0] hx_wr_entry,
    output [NUM_BANKS-1:0] hx_pin_valid,
    output [NUM_BANKS*CPN_W-1:0] hx_pin_frame,
    output [NUM_BANKS-1:0] hx_pin_value,
    output [NUM_BANKS-1:0] pq_valid,
    input [NUM_BANKS-1:0] pq_ready,
    output [NUM_BANKS*REMAP_WAYS*CPN_W-1:0] pq_frames,
    input [NUM_BANKS-1:0] pq_rsp_valid,
    input [NUM_BANKS*REMAP_WAYS-1:0] pq_rsp_pinned,
    input [NUM_BANKS-1:0] s_pin_valid,
    input s_pin_unpin,
    input [PAGE_W-1:0] s_pin_page,
    input [BANK_W-1:0] s_pin_bank,
    output [NUM_BANKS-1:0] m_pin_done_valid,
    output [NUM_BANKS-1:0] m_pin_done_ok,
    output [NUM_BANKS*PIN_CAUSE_W-1:0] m_pin_done_cause,
    input [NUM_BANKS-1:0] s_query_valid,
    input [PAGE_W-1:0] s_query_page,
    output [NUM_BANKS-1:0] m_query_valid,
    output [NUM_BANKS*CPN_W-1:0] m_query_cpn,
    output [NUM_BANKS-1:0] m_query_pin,
    output [NUM_BANKS-1:0] m_query_err,
    input [NUM_BANKS-1:0] inv_valid,
    input [CPN_W-1:0] inv_cpn,
    output [NUM_BANKS-1:0] inv_rsp_valid,
    output [NUM_BANKS*PAGE_W-1:0] inv_rsp_page,
    output [NUM_BANKS-1:0] inv_rsp_no_occupant,
    output [NUM_BANKS-1:0] event_migration,
    output [NUM_BANKS-1:0] event_cancel,
    output [NUM_BANKS-1:0] init_done,
    output running
);

  `include "zl2_defs.vh"

  wire [NUM_BANKS-1:0] arb_req_valid;
  wire [NUM_BANKS*BANK_W-1:0] arb_req_partner;
  wire [NUM_BANKS-1:0] arb_req_forced;
  wire [NUM_BANKS-1:0] arb_rsp_valid;
  wire [NUM_BANKS-1:0] arb_rsp_ok;
  wire [NUM_BANKS-1:0] arb_release;
  wire [NUM_BANKS-1:0] arb_claim;

  // verilator lint_off PINCONNECTEMPTY
  zl2_mig_arb #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(arb_req_valid),
      .s_req_partner(arb_req_partner),
      .s_req_forced(arb_req_forced),
      .m_rsp_valid(arb_rsp_valid),
      .m_rsp_ok(arb_rsp_ok),
      .s_release(arb_release),
      .s_claim(arb_claim),
      .s_load({NUM_BANKS * LOAD_W{1'b0}}),
      .m_load(),
      .cfg_ctrl(cfg_ctrl),
      .cfg_rate_cap(cfg_rate_cap),
      .running(running)
  );

  genvar bank;
  generate
    for (bank = 0; bank < NUM_BANKS; bank = bank + 1) begin : g_bank
      wire tbl_valid;
      wire tbl_ready;
      wire [1:0] tbl_op;
      wire tbl_inverse;
      wire [CPN_W-1:0] tbl_key;
      wire [CPN_W-1:0] tbl_value;
      wire tbl_pin;
      wire tbl_rsp_valid;
      wire tbl_rsp_ok;
      wire [CPN_W-1:0] tbl_rsp_victim_key;
      wire [CPN_W-1:0] tbl_rsp_victim_value;
      wire tbl_rsp_pin;

      localparam integer BANK_NUM_I = bank;
      localparam [BANK_W-1:0] BANK_NUM = BANK_NUM_I[BANK_W-1:0];

      zl2_remap #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) u_remap (
          .clk(clk),
          .rst_n(rst_n),
          .init_done(init_done[bank]),
          .lk_valid(1'b0),
          .lk_page({PAGE_W{1'b0}}),
          .lk_cpn({CPN_W{1'b0}}),
          .lk_fwd(1'b0),
          .lk_rsp_valid(),
          .lk_rsp_occupant(),
          .lk_rsp_no_occupant(),
          .lk_rsp_stale(),
          .lk_rsp_fwd_cpn(),
          .lk_rsp_fwd_pin(),
          .lk_rsp_error(),
          .lk_hold(),
          .fwd_valid(1'b0),
          .fwd_ready(),
          .fwd_page({PAGE_W{1'b0}}),
          .fwd_rsp_valid(),
          .fwd_rsp_cpn(),
          .fwd_rsp_error(),
          .inv_valid(inv_valid[bank]),
          .inv_ready(),
          .inv_cpn(inv_cpn),
          .inv_rsp_valid(inv_rsp_valid[bank]),
          .inv_rsp_page(inv_rsp_page[bank*PAGE_W+:PAGE_W]),
          .inv_rsp_no_occupant(inv_rsp_no_occupant[bank]),
          .inv_rsp_error(),
          .tbl_valid(tbl_valid),
          .tbl_ready(tbl_ready),
          .tbl_op(tbl_op),
          .tbl_inverse(tbl_inverse),
          .tbl_key(tbl_key),
          .tbl_value(tbl_value),
          .tbl_pin(tbl_pin),
          .tbl_rsp_valid(tbl_rsp_valid),
          .tbl_rsp_ok(tbl_rsp_ok),
          .tbl_rsp_victim_key(tbl_rsp_victim_key),
          .tbl_rsp_victim_value(tbl_rsp_victim_value),
          .tbl_rsp_pin(tbl_rsp_pin),
          .pq_valid(pq_valid[bank]),
          .pq_ready(pq_ready[bank]),
          .pq_frame(),
          .pq_frames(pq_frames[bank*REMAP_WAYS*CPN_W+:REMAP_WAYS*CPN_W]),
          .pq_rsp_valid(pq_rsp_valid[bank]),
          .pq_rsp_pinned(pq_rsp_pinned[bank*REMAP_WAYS+:REMAP_WAYS]),
          .m_err_valid(),
          .m_err_cause(),
          .m_err_addr()
      );

      zl2_mig #(
          .NUM_BANKS(NUM_BANKS),
          .BANK_BYTES(BANK_BYTES),
          .RING_DATA_W(RING_DATA_W),
          .REMAP_ENTRIES(REMAP_ENTRIES)
      ) u_mig (
          .clk(clk),
          .rst_n(rst_n),
          .bank_id(BANK_NUM),
          .s_ring_valid(s_ring_valid[bank*2+:2]),
          .s_ring_flit(s_ring_flit[bank*2*DF_W+:2*DF_W]),
          .m_ring_valid(m_ring_valid[bank]),
          .m_ring_ready(m_ring_ready[bank]),
          .m_ring_flit(m_ring_flit[bank*DF_W+:DF_W]),
          .xf_cmd_valid(xf_cmd_valid[bank]),
          .xf_cmd_ready(xf_cmd_ready[bank]),
          .xf_cmd_op(xf_cmd_op[bank*XF_OP_W+:XF_OP_W]),
          .xf_cmd_frame(xf_cmd_frame[bank*CPN_W+:CPN_W]),
          .xf_cmd_partner_frame(xf_cmd_partner_frame[bank*CPN_W+:CPN_W]),
          .xf_cmd_partner_ep(xf_cmd_partner_ep[bank*EP_W+:EP_W]),
          .xf_cmd_page_out(xf_cmd_page_out[bank*PAGE_W+:PAGE_W]),
          .xf_cmd_page_in(xf_cmd_page_in[bank*PAGE_W+:PAGE_W]),
          .xf_cmd_vector(xf_cmd_vector[bank*64+:64]),
          .xf_cmd_count(xf_cmd_count[bank*5+:5]),
          .xf_cmd_empty(xf_cmd_empty[bank*2+:2]),
          .xf_done_valid(xf_done_valid[bank]),
          .xf_done_ok(xf_done_ok[bank]),
          .xf_done_vector(xf_done_vector[bank*64+:64]),
          .xf_done_count(xf_done_count[bank*5+:5]),
          .xf_drained(xf_drained[bank]),
          .mv_valid(mv_valid[bank]),
          .mv_ready(mv_ready[bank]),
          .mv_frame(mv_frame[bank*CPN_W+:CPN_W]),
          .mv_dest(mv_dest[bank*BANK_W+:BANK_W]),
          .fc_valid(fc_valid[bank]),
          .fc_ready(fc_ready[bank]),
          .fc_rsp_valid(fc_rsp_valid[bank]),
          .fc_rsp_ok(fc_rsp_ok[bank]),
          .fc_rsp_frame(fc_rsp_frame[bank*CPN_W+:CPN_W]),
          .hx_rd_valid(hx_rd_valid[bank]),
          .hx_rd_frame(hx_rd_frame[bank*CPN_W+:CPN_W]),
          .hx_rd_rsp_valid(hx_rd_rsp_valid[bank]),
          .hx_rd_rsp_entry(hx_rd_rsp_entry[bank*HEAT_ENTRY_W+:HEAT_ENTRY_W]),
          .hx_wr_valid(hx_wr_valid[bank]),
          .hx_wr_frame(hx_wr_frame[bank*CPN_W+:CPN_W]),
          .hx_wr_entry(hx_wr_entry[bank*HEAT_ENTRY_W+:HEAT_ENTRY_W]),
          .hx_pin_valid(hx_pin_valid[bank]),
          .hx_pin_frame(hx_pin_frame[bank*CPN_W+:CPN_W]),
          .hx_pin_value(hx_pin_value[bank]),
          .arb_req_valid(arb_req_valid[bank]),
          .arb_req_partner(arb_req_partner[bank*BANK_W+:BANK_W]),
          .arb_req_forced(arb_req_forced[bank]),
          .arb_rsp_valid(arb_rsp_valid[bank]),
          .arb_rsp_ok(arb_rsp_ok[bank]),
          .arb_release(arb_release[bank]),
          .arb_claim(arb_claim[bank]),
          .tbl_valid(tbl_valid),
          .tbl_ready(tbl_ready),
          .tbl_op(tbl_op),
          .tbl_inverse(tbl_inverse),
          .tbl_key(tbl_key),
          .tbl_value(tbl_value),
          .tbl_pin(tbl_pin),
          .tbl_rsp_valid(tbl_rsp_valid),
          .tbl_rsp_ok(tbl_rsp_ok),
          .tbl_rsp_victim_key(tbl_rsp_victim_key),
          .tbl_rsp_victim_value(tbl_rsp_victim_value),
          .tbl_rsp_pin(tbl_rsp_pin),
          .s_pin_valid(s_pin_valid[bank]),
          .s_pin_unpin(s_pin_unpin),
          .s_pin_page(s_pin_page),
          .s_pin_bank(s_pin_bank),
          .m_pin_done_valid(m_pin_done_valid[bank]),
          .m_pin_done_ok(m_pin_done_ok[bank]),
          .m_pin_done_cause(m_pin_done_cause[bank*PIN_CAUSE_W+:PIN_CAUSE_W]),
          .s_query_valid(s_query_valid[bank]),
          .s_query_page(s_query_page),
          .m_query_valid(m_query_valid[bank]),
          .m_query_cpn(m_query_cpn[bank*CPN_W+:CPN_W]),
          .m_query_pin(m_query_pin[bank]),
          .m_query_err(m_query_err[bank]),
          .event_migration(event_migration[bank]),
          .event_cancel(event_cancel[bank])
      );
    end
  endgenerate
  // verilator lint_on PINCONNECTEMPTY

endmodule
