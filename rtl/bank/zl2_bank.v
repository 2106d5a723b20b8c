// An L2 bank with its ingress slots, tag and directory block, data array,
// remap tables and the MSHR for the pages homed here. Flits from the ring are
// sorted by lane and opcode, and the units' messages are merged onto the
// five injection lanes.
module zl2_bank #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = (BANK_BYTES / 512 < 1024) ? BANK_BYTES / 512 : 1024
) (
    clk,
    rst_n,
    bank_id,
    m_ring_req_valid,
    m_ring_req_ready,
    m_ring_req_flit,
    m_ring_snp_valid,
    m_ring_snp_ready,
    m_ring_snp_flit,
    m_ring_rsp_valid,
    m_ring_rsp_ready,
    m_ring_rsp_flit,
    m_ring_dat_valid,
    m_ring_dat_ready,
    m_ring_dat_flit,
    m_ring_mig_valid,
    m_ring_mig_ready,
    m_ring_mig_flit,
    s_ring_ctrl_valid,
    s_ring_ctrl_flit,
    s_ring_data_valid,
    s_ring_data_flit,
    s_sb_valid,
    s_sb_write,
    s_sb_addr,
    s_sb_wdata,
    m_sb_valid,
    m_sb_rdata,
    cfg_ctrl,
    cfg_thresh,
    cfg_rate_cap,
    m_acc_valid,
    m_acc_cpn,
    m_acc_core,
    m_acc_hit,
    m_err_valid,
    m_err_cause,
    m_err_addr,
    m_err_causes,
    m_err_count,
    arb_req_valid,
    arb_req_partner,
    arb_req_forced,
    arb_rsp_valid,
    arb_rsp_ok,
    arb_release,
    arb_claim,
    load,
    load_vector,
    prox_req_valid,
    prox_req_sharers,
    prox_rsp_valid,
    prox_rsp_entry,
    s_pin_valid,
    s_pin_unpin,
    s_pin_page,
    s_pin_bank,
    m_pin_done_valid,
    m_pin_done_ok,
    m_pin_done_cause,
    s_query_valid,
    s_query_page,
    m_query_valid,
    m_query_cpn,
    m_query_pin,
    m_query_err,
    s_maint_valid,
    s_maint_op,
    s_maint_setway,
    s_maint_addr,
    s_maint_set,
    s_maint_way,
    m_maint_done_valid,
    m_maint_done_flags,
    m_maint_done_cause,
    init_done
);

  `include "zl2_defs.vh"
  `include "zl2_mig_msg.vh"

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  output m_ring_req_valid;
  input m_ring_req_ready;
  output [CF_W-1:0] m_ring_req_flit;
  output m_ring_snp_valid;
  input m_ring_snp_ready;
  output [CF_W-1:0] m_ring_snp_flit;
  output m_ring_rsp_valid;
  input m_ring_rsp_ready;
  output [CF_W-1:0] m_ring_rsp_flit;
  output m_ring_dat_valid;
  input m_ring_dat_ready;
  output [DF_W-1:0] m_ring_dat_flit;
  output m_ring_mig_valid;
  input m_ring_mig_ready;
  output [DF_W-1:0] m_ring_mig_flit;
  input [1:0] s_ring_ctrl_valid;
  input [2*CF_W-1:0] s_ring_ctrl_flit;
  input [1:0] s_ring_data_valid;
  input [2*DF_W-1:0] s_ring_data_flit;
  input s_sb_valid;
  input s_sb_write;
  input [5:0] s_sb_addr;
  input [31:0] s_sb_wdata;
  output m_sb_valid;
  output [31:0] m_sb_rdata;
  input [31:0] cfg_ctrl;
  input [31:0] cfg_thresh;
  // The rate cap is applied by the migration arbiter
  // verilator lint_off UNUSEDSIGNAL
  input [15:0] cfg_rate_cap;
  // verilator lint_on UNUSEDSIGNAL
  // Demand accesses served here, for the page counters
  output m_acc_valid;
  output [CPN_W-1:0] m_acc_cpn;
  output [CORE_W-1:0] m_acc_core;
  output m_acc_hit;
  output m_err_valid;
  output [3:0] m_err_cause;
  output [LINE_ADDR_W-1:0] m_err_addr;
  output [ERR_CAUSES-1:0] m_err_causes;
  output [ERR_COUNT_W-1:0] m_err_count;
  output arb_req_valid;
  output [BANK_W-1:0] arb_req_partner;
  output arb_req_forced;
  input arb_rsp_valid;
  input arb_rsp_ok;
  output arb_release;
  output arb_claim;
  output [LOAD_W-1:0] load;
  input [NUM_BANKS*LOAD_W-1:0] load_vector;
  output prox_req_valid;
  output [NUM_CLUSTERS-1:0] prox_req_sharers;
  input prox_rsp_valid;
  input [PROX_ENTRY_W-1:0] prox_rsp_entry;
  input s_pin_valid;
  input s_pin_unpin;
  input [PAGE_W-1:0] s_pin_page;
  input [BANK_W-1:0] s_pin_bank;
  output m_pin_done_valid;
  output m_pin_done_ok;
  output [PIN_CAUSE_W-1:0] m_pin_done_cause;
  input s_query_valid;
  input [PAGE_W-1:0] s_query_page;
  output m_query_valid;
  output [CPN_W-1:0] m_query_cpn;
  output m_query_pin;
  output m_query_err;
  input s_maint_valid;
  input [MAINT_OP_W-1:0] s_maint_op;
  input s_maint_setway;
  input [LINE_ADDR_W-1:0] s_maint_addr;
  input [SET_W-1:0] s_maint_set;
  input [WAY_W-1:0] s_maint_way;
  output m_maint_done_valid;
  output [MAINT_FLAGS_W-1:0] m_maint_done_flags;
  output [MAINT_CAUSE_W-1:0] m_maint_done_cause;
  output init_done;

  // Credited slots and the local maintenance slot
  localparam SLOT_COUNT = NUM_CLUSTERS * CREDITS_AGENT_BANK + NUM_BANKS * CREDITS_BANK_BANK + 1;
  localparam SLOT_W = $clog2(SLOT_COUNT);
  localparam CTRL_SCRUB_BIT = 3;

  // Ejection sorting

  reg [1:0] req_valid;
  reg [1:0] ctrl_other_valid;
  reg [1:0] mshr_rsp_valid;
  reg [1:0] mem_valid;
  reg [1:0] tagdir_data_valid;
  reg [1:0] mig_ctrl_valid;
  reg [1:0] mig_xfer_valid;
  reg [1:0] maint_done_in_valid;

  always @(*) begin : sort_flits
    integer p;
    for (p = 0; p < 2; p = p + 1) begin : sort
      // Only the lane, opcode and credit class steer a flit
      // verilator lint_off UNUSEDSIGNAL
      reg [CF_W-1:0] cflit;
      // verilator lint_on UNUSEDSIGNAL
      reg [DF_W-1:0] dflit;
      reg [OP_W-1:0] cop;
      reg [OP_W-1:0] dop;
      cflit = s_ring_ctrl_flit[p*CF_W+:CF_W];
      dflit = s_ring_data_flit[p*DF_W+:DF_W];
      cop = cflit[CF_OP_LSB+:OP_W];
      dop = dflit[RING_DATA_W+DH_OP_LSB+:OP_W];
      req_valid[p] = s_ring_ctrl_valid[p] && cflit[CF_LANE_LSB+:CTRL_LANE_W] == LANE_REQ;
      mshr_rsp_valid[p] = s_ring_ctrl_valid[p] && (cop == OP_FILL_ACK || cop == OP_FILL_NACK
          || (cop == OP_CREDIT
              && cflit[CF_AUX_LSB+AUX_CREDIT_LSB+:CREDIT_CLASS_W] == CREDIT_MEM_RD));
      maint_done_in_valid[p] = s_ring_ctrl_valid[p] && cop == OP_MAINT_DONE;
      ctrl_other_valid[p] = s_ring_ctrl_valid[p] && !req_valid[p] && !mshr_rsp_valid[p]
          && !maint_done_in_valid[p];
      mem_valid[p] = s_ring_data_valid[p] && dop == OP_MEM_DATA;
      tagdir_data_valid[p] = s_ring_data_valid[p] && !mem_valid[p]
          && dflit[RING_DATA_W+DH_LANE_LSB] == LANE_DAT;
      mig_xfer_valid[p] = s_ring_data_valid[p] && dflit[RING_DATA_W+DH_LANE_LSB] == LANE_MIG
          && dop == OP_MIG
          && dflit[RING_DATA_W+DH_AUX_LSB+MIG_SUB_LSB+:MIG_SUB_W] >= MIG_SUB_DATAPATH_MIN;
      mig_ctrl_valid[p] = s_ring_data_valid[p] && dflit[RING_DATA_W+DH_LANE_LSB] == LANE_MIG
          && !mig_xfer_valid[p];
    end
  end

  // Responses and data into the tag block are registered once
  reg [1:0] td_ctrl_valid_reg;
  reg [2*CF_W-1:0] td_ctrl_flit_reg;
  reg [1:0] td_data_valid_reg;
  reg [2*DF_W-1:0] td_data_flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      td_ctrl_valid_reg <= 2'b00;
      td_data_valid_reg <= 2'b00;
    end else begin
      td_ctrl_valid_reg <= ctrl_other_valid;
      td_data_valid_reg <= tagdir_data_valid;
    end
    td_ctrl_flit_reg <= s_ring_ctrl_flit;
    td_data_flit_reg <= s_ring_data_flit;
  end

  // Units

  wire slot_valid;
  wire [SLOT_W-1:0] slot_index;
  wire [CF_W-1:0] slot_flit;
  wire slot_take;
  wire res_slot_valid;
  wire [SLOT_W-1:0] res_slot_index;
  wire [2:0] res_slot_action;
  wire [3:0] res_slot_wait;
  wire [TRACKER_ENTRIES-1:0] tracker_retire;
  wire [TRACKER_ENTRIES-1:0] tracker_busy;
  wire [SLOT_COUNT-1:0] slot_promised;
  wire tracker_spare;
  wire [EVICT_ENTRIES-1:0] evict_release;
  wire maint_kept;
  wire maint_waiting;
  wire slot_miss_valid;
  wire slot_miss_ready;
  wire [CF_W-1:0] slot_miss_flit;
  wire credit_valid;
  wire credit_ready;
  wire [CF_W-1:0] credit_flit;
  wire local_valid;
  wire local_ready;
  wire [CF_W-1:0] local_flit;
  wire [1:0] lock_valid;
  wire [2*CPN_W-1:0] lock_frame;
  wire park_valid;
  wire park_ready;
  wire [CF_W-1:0] park_flit;
  wire slot_park_valid;
  wire [CF_W-1:0] slot_park_flit;

  // The pipeline decides a park at stage C and cannot wait, so a request
  // that parks from its slot goes in only when the pipeline parks nothing
  wire slot_park_ready = park_ready && !park_valid;
  wire mover_park_valid = park_valid || slot_park_valid;
  wire [CF_W-1:0] mover_park_flit = park_valid ? park_flit : slot_park_flit;

  zl2_bank_ingress #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SLOT_W(SLOT_W)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .s_req_valid(req_valid),
      .s_req_flit(s_ring_ctrl_flit),
      .slot_valid(slot_valid),
      .slot_index(slot_index),
      .slot_flit(slot_flit),
      .slot_take(slot_take),
      .res_valid(res_slot_valid),
      .res_index(res_slot_index),
      .res_action(res_slot_action),
      .res_wait(res_slot_wait),
      .tracker_retire(tracker_retire),
      .tracker_busy(tracker_busy),
      .slot_promised(slot_promised),
      .tracker_spare(tracker_spare),
      .evict_release(evict_release),
      .maint_kept(maint_kept),
      .maint_waiting(maint_waiting),
      .m_miss_valid(slot_miss_valid),
      .m_miss_ready(slot_miss_ready),
      .m_miss_flit(slot_miss_flit),
      .m_credit_valid(credit_valid),
      .m_credit_ready(credit_ready),
      .m_credit_flit(credit_flit),
      .s_local_valid(local_valid),
      .s_local_ready(local_ready),
      .s_local_flit(local_flit),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .park_room(park_ready),
      .m_park_valid(slot_park_valid),
      .m_park_ready(slot_park_ready),
      .m_park_flit(slot_park_flit)
  );

  // Remap unit
  wire remap_init_done;
  wire lk_valid;
  wire [PAGE_W-1:0] lk_page;
  wire [CPN_W-1:0] lk_cpn;
  wire lk_fwd;
  wire lk_rsp_valid;
  wire [PAGE_W-1:0] lk_rsp_occupant;
  wire lk_rsp_no_occupant;
  wire lk_rsp_stale;
  wire [CPN_W-1:0] lk_rsp_fwd_cpn;
  // Pins matter only to the swap engine
  // verilator lint_off UNUSEDSIGNAL
  wire lk_rsp_fwd_pin;
  // verilator lint_on UNUSEDSIGNAL
  wire lk_rsp_error;
  wire lk_hold;
  // Pinned frames of a remap set, from the counter table
  wire pq_valid;
  wire pq_ready;
  wire [CPN_W-1:0] pq_frame;
  wire [REMAP_WAYS*CPN_W-1:0] pq_frames;
  wire pq_rsp_valid;
  wire [REMAP_WAYS-1:0] pq_rsp_pinned;
  wire fwd_valid;
  wire fwd_ready;
  wire [PAGE_W-1:0] fwd_page;
  wire fwd_rsp_valid;
  wire [CPN_W-1:0] fwd_rsp_cpn;
  wire fwd_rsp_error;
  wire inv_valid;
  wire inv_ready;
  wire [CPN_W-1:0] inv_cpn;
  wire inv_rsp_valid;
  wire [PAGE_W-1:0] inv_rsp_page;
  wire inv_rsp_no_occupant;
  wire inv_rsp_error;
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
  wire remap_err_valid;
  wire [3:0] remap_err_cause;
  wire [LINE_ADDR_W-1:0] remap_err_addr;

  zl2_remap #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_remap (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(remap_init_done),
      .lk_valid(lk_valid),
      .lk_page(lk_page),
      .lk_cpn(lk_cpn),
      .lk_fwd(lk_fwd),
      .lk_rsp_valid(lk_rsp_valid),
      .lk_rsp_occupant(lk_rsp_occupant),
      .lk_rsp_no_occupant(lk_rsp_no_occupant),
      .lk_rsp_stale(lk_rsp_stale),
      .lk_rsp_fwd_cpn(lk_rsp_fwd_cpn),
      .lk_rsp_fwd_pin(lk_rsp_fwd_pin),
      .lk_rsp_error(lk_rsp_error),
      .lk_hold(lk_hold),
      .fwd_valid(fwd_valid),
      .fwd_ready(fwd_ready),
      .fwd_page(fwd_page),
      .fwd_rsp_valid(fwd_rsp_valid),
      .fwd_rsp_cpn(fwd_rsp_cpn),
      .fwd_rsp_error(fwd_rsp_error),
      .inv_valid(inv_valid),
      .inv_ready(inv_ready),
      .inv_cpn(inv_cpn),
      .inv_rsp_valid(inv_rsp_valid),
      .inv_rsp_page(inv_rsp_page),
      .inv_rsp_no_occupant(inv_rsp_no_occupant),
      .inv_rsp_error(inv_rsp_error),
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
      .pq_valid(pq_valid),
      .pq_ready(pq_ready),
      .pq_frame(pq_frame),
      .pq_frames(pq_frames),
      .pq_rsp_valid(pq_rsp_valid),
      .pq_rsp_pinned(pq_rsp_pinned),
      .m_err_valid(remap_err_valid),
      .m_err_cause(remap_err_cause),
      .m_err_addr(remap_err_addr)
  );

  // Data array
  wire rd_valid;
  wire [SET_W-1:0] rd_set;
  wire [WAY_W-1:0] rd_way;
  wire rd_rsp_valid;
  wire [LINE_BITS-1:0] rd_rsp_data;
  // Corrections are counted from m_ecc_corrected
  // verilator lint_off UNUSEDSIGNAL
  wire rd_rsp_corrected;
  // verilator lint_on UNUSEDSIGNAL
  wire rd_rsp_uncorrectable;
  wire wr_valid;
  wire [SET_W-1:0] wr_set;
  wire [WAY_W-1:0] wr_way;
  wire [LINE_BITS-1:0] wr_data;
  wire le_rd_valid;
  wire [SET_W-1:0] le_rd_set;
  wire [WAY_W-1:0] le_rd_way;
  wire le_rd_poisoned;
  // Lane E answers at fixed stages, and its corrections are counted from
  // m_le_ecc_corrected
  // verilator lint_off UNUSEDSIGNAL
  wire le_rd_rsp_valid;
  wire le_rd_rsp_corrected;
  // verilator lint_on UNUSEDSIGNAL
  wire [LINE_BITS-1:0] le_rd_rsp_data;
  wire le_rd_rsp_uncorrectable;
  wire le_wr_valid;
  wire [SET_W-1:0] le_wr_set;
  wire [WAY_W-1:0] le_wr_way;
  wire [LINE_BITS-1:0] le_wr_data;
  wire scrub_pending;
  // The tag pipeline picks nothing while a scrub or a waiting remap table
  // change needs the RAMs
  wire pick_hold = scrub_pending || lk_hold;
  wire ecc_corrected;
  wire ecc_uncorrectable;
  wire le_ecc_corrected;
  wire le_ecc_uncorrectable;

  zl2_data #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_way(rd_way),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_corrected(rd_rsp_corrected),
      .rd_rsp_uncorrectable(rd_rsp_uncorrectable),
      .wr_valid(wr_valid),
      .wr_set(wr_set),
      .wr_way(wr_way),
      .wr_data(wr_data),
      .le_rd_valid(le_rd_valid),
      .le_rd_set(le_rd_set),
      .le_rd_way(le_rd_way),
      .le_rd_poisoned(le_rd_poisoned),
      .le_rd_rsp_valid(le_rd_rsp_valid),
      .le_rd_rsp_data(le_rd_rsp_data),
      .le_rd_rsp_corrected(le_rd_rsp_corrected),
      .le_rd_rsp_uncorrectable(le_rd_rsp_uncorrectable),
      .le_wr_valid(le_wr_valid),
      .le_wr_set(le_wr_set),
      .le_wr_way(le_wr_way),
      .le_wr_data(le_wr_data),
      .scrub_enable(cfg_ctrl[CTRL_SCRUB_BIT]),
      .scrub_pending(scrub_pending),
      .m_ecc_corrected(ecc_corrected),
      .m_ecc_uncorrectable(ecc_uncorrectable),
      .m_le_ecc_corrected(le_ecc_corrected),
      .m_le_ecc_uncorrectable(le_ecc_uncorrectable)
  );

  // MSHR, fed from the ingress slots and from the tag block's home queue
  wire home_valid;
  wire home_ready;
  wire [CF_W-1:0] home_flit;
  wire miss_valid;
  wire miss_ready;
  wire [CF_W-1:0] miss_flit;

  zl2_bank_arb #(
      .N(2),
      .WIDTH(CF_W)
  ) u_miss_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid({home_valid, slot_miss_valid}),
      .s_ready({home_ready, slot_miss_ready}),
      .s_data({home_flit, slot_miss_flit}),
      .m_valid(miss_valid),
      .m_ready(miss_ready),
      .m_data(miss_flit)
  );

  wire mshr_req_valid;
  wire mshr_req_ready;
  wire [CF_W-1:0] mshr_req_flit;
  wire mshr_rsp_out_valid;
  wire mshr_rsp_out_ready;
  wire [CF_W-1:0] mshr_rsp_out_flit;
  wire mshr_dat_valid;
  wire mshr_dat_ready;
  wire [DF_W-1:0] mshr_dat_flit;

  zl2_mshr #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .s_miss_valid(miss_valid),
      .s_miss_ready(miss_ready),
      .s_miss_flit(miss_flit),
      .s_mem_valid(mem_valid),
      .s_mem_flit(s_ring_data_flit),
      .s_rsp_valid(mshr_rsp_valid),
      .s_rsp_flit(s_ring_ctrl_flit),
      .m_req_valid(mshr_req_valid),
      .m_req_ready(mshr_req_ready),
      .m_req_flit(mshr_req_flit),
      .m_rsp_valid(mshr_rsp_out_valid),
      .m_rsp_ready(mshr_rsp_out_ready),
      .m_rsp_flit(mshr_rsp_out_flit),
      .m_dat_valid(mshr_dat_valid),
      .m_dat_ready(mshr_dat_ready),
      .m_dat_flit(mshr_dat_flit),
      .fwd_valid(fwd_valid),
      .fwd_ready(fwd_ready),
      .fwd_page(fwd_page),
      .fwd_rsp_valid(fwd_rsp_valid),
      .fwd_rsp_cpn(fwd_rsp_cpn),
      .fwd_rsp_error(fwd_rsp_error)
  );

  // Engine operations between the line mover and the tag pipeline. The
  // pipeline takes the set and tag from the frame, so the mover's tag is
  // left unused.
  wire eop_valid;
  wire [EOP_KIND_W-1:0] eop_kind;
  wire [EOP_ID_W-1:0] eop_id;
  wire [SET_W-1:0] eop_set;
  // verilator lint_off UNUSEDSIGNAL
  wire [TAG_W-1:0] eop_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire [WAY_W-1:0] eop_way;
  wire [LINE_ADDR_W-1:0] eop_addr;
  wire [CPN_W-1:0] eop_cpn;
  wire [NUM_CORES-1:0] eop_sharers;
  wire eop_owner;
  wire eop_dirty;
  wire eop_poison;
  wire eop_record_valid;
  wire [REQ_KIND_W-1:0] eop_record_kind;
  wire [CORE_W-1:0] eop_record_core;
  wire [TXN_W-1:0] eop_record_txn;
  wire eop_line_valid;
  wire [LINE_BITS-1:0] eop_line;
  wire [CF_W-1:0] eop_flit;
  wire eop_ready;
  wire [LINE_ADDR_W-1:0] eop_install_addr;
  wire eop_rsp_valid;
  wire [EOP_KIND_W-1:0] eop_rsp_kind;
  wire [EOP_ID_W-1:0] eop_rsp_id;
  wire eop_rsp_retry;
  wire eop_rsp_ok;
  wire eop_rsp_present;
  wire [WAY_W-1:0] eop_rsp_way;
  wire [NUM_CORES-1:0] eop_rsp_sharers;
  wire eop_rsp_owner;
  wire eop_rsp_dirty;
  wire eop_rsp_poison;
  wire eop_rsp_uncorrectable;
  wire eop_rsp_quarantined;
  wire eop_rsp_record_valid;
  wire [REQ_KIND_W-1:0] eop_rsp_record_kind;
  wire [CORE_W-1:0] eop_rsp_record_core;
  wire [TXN_W-1:0] eop_rsp_record_txn;
  wire [LINE_BITS-1:0] eop_rsp_line;
  wire [CF_W-1:0] eop_rsp_flit;
  wire eop2_valid;
  wire eop2_ready;
  wire [EOP_ID_W-1:0] eop2_id;
  wire [SET_W-1:0] eop2_set;
  wire [WAY_W-1:0] eop2_way;
  wire [LINE_ADDR_W-1:0] eop2_addr;
  wire [CPN_W-1:0] eop2_cpn;
  wire [NUM_CORES-1:0] eop2_sharers;
  wire eop2_owner;
  wire eop2_dirty;
  wire eop2_poison;
  wire eop2_record_valid;
  wire [REQ_KIND_W-1:0] eop2_record_kind;
  wire [CORE_W-1:0] eop2_record_core;
  wire [TXN_W-1:0] eop2_record_txn;
  wire eop2_line_valid;
  wire [LINE_BITS-1:0] eop2_line;
  wire eop2_rsp_valid;
  wire [EOP_KIND_W-1:0] eop2_rsp_kind;
  wire [EOP_ID_W-1:0] eop2_rsp_id;
  wire eop2_rsp_retry;
  wire eop2_rsp_ok;
  wire [WAY_W-1:0] eop2_rsp_way;
  wire eop2_rsp_quarantined;
  wire xfer_mig_valid;
  wire xfer_mig_ready;
  wire [DF_W-1:0] xfer_mig_flit;


  // Tag and directory block
  wire [1:0] lock_busy;
  wire [2*LOCK_RECORDS_W-1:0] lock_records;
  wire store_empty;
  wire [SET_W-1:0] rsv_set;
  wire [WAYS-1:0] rsv_ways;
  wire [SET_W-1:0] maint_probe_set;
  wire [WAY_W-1:0] maint_probe_way;
  wire maint_probe_reserved;
  wire tagdir_init_done;
  wire td_req_valid;
  wire td_req_ready;
  wire [CF_W-1:0] td_req_flit;
  wire td_rsp_valid;
  wire td_rsp_ready;
  wire [CF_W-1:0] td_rsp_flit;
  wire td_dat_valid;
  wire td_dat_ready;
  wire [DF_W-1:0] td_dat_flit;
  wire event_local_hit;
  wire event_remote_hit;
  wire event_miss;
  wire acc_valid;
  wire [CPN_W-1:0] acc_cpn;
  wire [CORE_W-1:0] acc_core;
  wire acc_hit;
  wire event_parity;
  wire quarantined;
  wire td_err_valid;
  wire [3:0] td_err_cause;
  wire [LINE_ADDR_W-1:0] td_err_addr;
  wire [ERR_CAUSES-1:0] td_err_causes;
  wire [ERR_COUNT_W-1:0] td_err_count;
  wire maint_res_valid;
  wire [1:0] maint_res_code;
  wire maint_res_found;
  wire maint_res_poisoned;
  wire [MAINT_CAUSE_W-1:0] maint_res_cause;
  wire [LINE_ADDR_W-1:0] maint_res_addr;
  wire [CPN_W-1:0] maint_res_cpn;
  wire [CTRL_AUX_W-1:0] maint_res_aux;
  wire maint_res_way_valid;
  wire [TAG_W-1:0] maint_res_way_tag;
  wire [PAGE_W-1:0] maint_res_occupant;
  wire maint_res_no_occupant;
  wire [1:0] maint_res_lock_set;
  wire maint_res_way_held;
  wire maint_res_set_locked;
  wire maint_ev_valid;
  wire maint_ev_written;
  wire [MAINT_CAUSE_W-1:0] maint_ev_cause;

  zl2_tagdir #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SLOT_W(SLOT_W)
  ) u_tagdir (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .init_done(tagdir_init_done),
      .slot_valid(slot_valid),
      .slot_index(slot_index),
      .slot_flit(slot_flit),
      .slot_take(slot_take),
      .res_slot_valid(res_slot_valid),
      .res_slot_index(res_slot_index),
      .res_slot_action(res_slot_action),
      .res_slot_wait(res_slot_wait),
      .tracker_retire(tracker_retire),
      .tracker_busy(tracker_busy),
      .slot_promised(slot_promised),
      .tracker_spare(tracker_spare),
      .evict_release(evict_release),
      .s_ctrl_valid(td_ctrl_valid_reg),
      .s_ctrl_flit(td_ctrl_flit_reg),
      .s_data_valid(td_data_valid_reg),
      .s_data_flit(td_data_flit_reg),
      .lk_valid(lk_valid),
      .lk_page(lk_page),
      .lk_cpn(lk_cpn),
      .lk_fwd(lk_fwd),
      .lk_rsp_valid(lk_rsp_valid),
      .lk_rsp_stale(lk_rsp_stale),
      .lk_rsp_fwd_cpn(lk_rsp_fwd_cpn),
      .lk_rsp_error(lk_rsp_error),
      .lk_rsp_occupant(lk_rsp_occupant),
      .lk_rsp_no_occupant(lk_rsp_no_occupant),
      .inv_valid(inv_valid),
      .inv_ready(inv_ready),
      .inv_cpn(inv_cpn),
      .inv_rsp_valid(inv_rsp_valid),
      .inv_rsp_page(inv_rsp_page),
      .inv_rsp_no_occupant(inv_rsp_no_occupant),
      .inv_rsp_error(inv_rsp_error),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_way(rd_way),
      .rd_rsp_valid(rd_rsp_valid),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_uncorrectable(rd_rsp_uncorrectable),
      .wr_valid(wr_valid),
      .wr_set(wr_set),
      .wr_way(wr_way),
      .wr_data(wr_data),
      .le_rd_valid(le_rd_valid),
      .le_rd_set(le_rd_set),
      .le_rd_way(le_rd_way),
      .le_rd_poisoned(le_rd_poisoned),
      .le_rd_rsp_data(le_rd_rsp_data),
      .le_rd_rsp_uncorrectable(le_rd_rsp_uncorrectable),
      .le_wr_valid(le_wr_valid),
      .le_wr_set(le_wr_set),
      .le_wr_way(le_wr_way),
      .le_wr_data(le_wr_data),
      .scrub_pending(pick_hold),
      .m_req_valid(td_req_valid),
      .m_req_ready(td_req_ready),
      .m_req_flit(td_req_flit),
      .m_home_valid(home_valid),
      .m_home_ready(home_ready),
      .m_home_flit(home_flit),
      .m_snp_valid(m_ring_snp_valid),
      .m_snp_ready(m_ring_snp_ready),
      .m_snp_flit(m_ring_snp_flit),
      .m_rsp_valid(td_rsp_valid),
      .m_rsp_ready(td_rsp_ready),
      .m_rsp_flit(td_rsp_flit),
      .m_dat_valid(td_dat_valid),
      .m_dat_ready(td_dat_ready),
      .m_dat_flit(td_dat_flit),
      .event_local_hit(event_local_hit),
      .event_remote_hit(event_remote_hit),
      .event_miss(event_miss),
      .m_acc_valid(acc_valid),
      .m_acc_cpn(acc_cpn),
      .m_acc_core(acc_core),
      .m_acc_hit(acc_hit),
      .event_parity(event_parity),
      .quarantined(quarantined),
      .m_err_valid(td_err_valid),
      .m_err_cause(td_err_cause),
      .m_err_addr(td_err_addr),
      .m_err_causes(td_err_causes),
      .m_err_count(td_err_count),
      .err_busy(remap_err_valid),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .lock_busy(lock_busy),
      .lock_records(lock_records),
      .store_empty(store_empty),
      .park_valid(park_valid),
      .park_ready(park_ready),
      .park_flit(park_flit),
      .rsv_set(rsv_set),
      .rsv_ways(rsv_ways),
      .eop_valid(eop_valid),
      .eop_ready(eop_ready),
      .eop_kind(eop_kind),
      .eop_id(eop_id),
      .eop_set(eop_set),
      .eop_way(eop_way),
      .eop_addr(eop_addr),
      .eop_cpn(eop_cpn),
      .eop_sharers(eop_sharers),
      .eop_owner(eop_owner),
      .eop_dirty(eop_dirty),
      .eop_poison(eop_poison),
      .eop_record_valid(eop_record_valid),
      .eop_record_kind(eop_record_kind),
      .eop_record_core(eop_record_core),
      .eop_record_txn(eop_record_txn),
      .eop_line_valid(eop_line_valid),
      .eop_line(eop_line),
      .eop_flit(eop_flit),
      .eop_install_addr(eop_install_addr),
      .eop_rsp_valid(eop_rsp_valid),
      .eop_rsp_kind(eop_rsp_kind),
      .eop_rsp_id(eop_rsp_id),
      .eop_rsp_retry(eop_rsp_retry),
      .eop_rsp_ok(eop_rsp_ok),
      .eop_rsp_present(eop_rsp_present),
      .eop_rsp_way(eop_rsp_way),
      .eop_rsp_sharers(eop_rsp_sharers),
      .eop_rsp_owner(eop_rsp_owner),
      .eop_rsp_dirty(eop_rsp_dirty),
      .eop_rsp_poison(eop_rsp_poison),
      .eop_rsp_uncorrectable(eop_rsp_uncorrectable),
      .eop_rsp_quarantined(eop_rsp_quarantined),
      .eop_rsp_record_valid(eop_rsp_record_valid),
      .eop_rsp_record_kind(eop_rsp_record_kind),
      .eop_rsp_record_core(eop_rsp_record_core),
      .eop_rsp_record_txn(eop_rsp_record_txn),
      .eop_rsp_line(eop_rsp_line),
      .eop_rsp_flit(eop_rsp_flit),
      .eop2_valid(eop2_valid),
      .eop2_ready(eop2_ready),
      .eop2_id(eop2_id),
      .eop2_set(eop2_set),
      .eop2_way(eop2_way),
      .eop2_addr(eop2_addr),
      .eop2_cpn(eop2_cpn),
      .eop2_sharers(eop2_sharers),
      .eop2_owner(eop2_owner),
      .eop2_dirty(eop2_dirty),
      .eop2_poison(eop2_poison),
      .eop2_record_valid(eop2_record_valid),
      .eop2_record_kind(eop2_record_kind),
      .eop2_record_core(eop2_record_core),
      .eop2_record_txn(eop2_record_txn),
      .eop2_line_valid(eop2_line_valid),
      .eop2_line(eop2_line),
      .eop2_rsp_valid(eop2_rsp_valid),
      .eop2_rsp_kind(eop2_rsp_kind),
      .eop2_rsp_id(eop2_rsp_id),
      .eop2_rsp_retry(eop2_rsp_retry),
      .eop2_rsp_ok(eop2_rsp_ok),
      .eop2_rsp_way(eop2_rsp_way),
      .eop2_rsp_quarantined(eop2_rsp_quarantined),
      .maint_valid(maint_res_valid),
      .maint_code(maint_res_code),
      .maint_found(maint_res_found),
      .maint_poisoned(maint_res_poisoned),
      .maint_cause(maint_res_cause),
      .maint_addr(maint_res_addr),
      .maint_cpn(maint_res_cpn),
      .maint_aux(maint_res_aux),
      .maint_way_valid(maint_res_way_valid),
      .maint_way_tag(maint_res_way_tag),
      .maint_occupant(maint_res_occupant),
      .maint_no_occupant(maint_res_no_occupant),
      .maint_lock_set(maint_res_lock_set),
      .maint_way_held(maint_res_way_held),
      .maint_set_locked(maint_res_set_locked),
      .maint_waiting(maint_waiting),
      .maint_kept(maint_kept),
      .maint_ev_valid(maint_ev_valid),
      .maint_ev_written(maint_ev_written),
      .maint_ev_cause(maint_ev_cause)
  );

  assign init_done = tagdir_init_done && remap_init_done;

  // Maintenance commands
  wire maint_done_out_valid;
  wire maint_done_out_ready;
  wire [CF_W-1:0] maint_done_out_flit;
  wire maint_err_valid;
  wire maint_err_ready;
  wire [LINE_ADDR_W-1:0] maint_err_addr;
  wire swap_cmd_take;
  wire [PAGE_W-1:0] swap_page_out;
  wire [PAGE_W-1:0] swap_page_in;

  zl2_maint #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_maint (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .s_maint_valid(s_maint_valid),
      .s_maint_op(s_maint_op),
      .s_maint_setway(s_maint_setway),
      .s_maint_addr(s_maint_addr),
      .s_maint_set(s_maint_set),
      .s_maint_way(s_maint_way),
      .m_maint_done_valid(m_maint_done_valid),
      .m_maint_done_flags(m_maint_done_flags),
      .m_maint_done_cause(m_maint_done_cause),
      .m_slot_valid(local_valid),
      .m_slot_ready(local_ready),
      .m_slot_flit(local_flit),
      .res_valid(maint_res_valid),
      .res_code(maint_res_code),
      .res_found(maint_res_found),
      .res_poisoned(maint_res_poisoned),
      .res_cause(maint_res_cause),
      .res_addr(maint_res_addr),
      .res_cpn(maint_res_cpn),
      .res_aux(maint_res_aux),
      .res_way_valid(maint_res_way_valid),
      .res_way_tag(maint_res_way_tag),
      .res_occupant(maint_res_occupant),
      .res_no_occupant(maint_res_no_occupant),
      .res_lock_set(maint_res_lock_set),
      .res_way_held(maint_res_way_held),
      .res_set_locked(maint_res_set_locked),
      .probe_set(maint_probe_set),
      .probe_way(maint_probe_way),
      .probe_reserved(maint_probe_reserved),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .swap_cmd_take(swap_cmd_take),
      .swap_page_out(swap_page_out),
      .swap_page_in(swap_page_in),
      .ev_valid(maint_ev_valid),
      .ev_written(maint_ev_written),
      .ev_cause(maint_ev_cause),
      .s_done_valid(maint_done_in_valid),
      .s_done_flit(s_ring_ctrl_flit),
      .m_done_valid(maint_done_out_valid),
      .m_done_ready(maint_done_out_ready),
      .m_done_flit(maint_done_out_flit),
      .m_err_valid(maint_err_valid),
      .m_err_ready(maint_err_ready),
      .m_err_addr(maint_err_addr)
  );

  // Swap engine and line mover
  wire xf_cmd_valid;
  wire xf_cmd_ready;
  wire [XF_OP_W-1:0] xf_cmd_op;
  wire [CPN_W-1:0] xf_cmd_frame;
  wire [CPN_W-1:0] xf_cmd_partner_frame;
  wire [EP_W-1:0] xf_cmd_partner_ep;
  wire [PAGE_W-1:0] xf_cmd_page_out;
  wire [PAGE_W-1:0] xf_cmd_page_in;
  wire [LINES_PER_PAGE-1:0] xf_cmd_vector;
  wire [MIG_COUNT_W-1:0] xf_cmd_count;
  wire [1:0] xf_cmd_empty;
  wire xf_done_valid;
  wire xf_done_ok;
  wire [LINES_PER_PAGE-1:0] xf_done_vector;
  wire [MIG_COUNT_W-1:0] xf_done_count;
  wire xf_drained;
  wire mig_ctrl_out_valid;
  wire mig_ctrl_out_ready;
  wire [DF_W-1:0] mig_ctrl_out_flit;

  assign swap_cmd_take = xf_cmd_valid && xf_cmd_ready;
  assign swap_page_out = xf_cmd_page_out;
  assign swap_page_in  = xf_cmd_page_in;

  // Line mover
  zl2_mig_xfer #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_mig_xfer (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .xf_cmd_valid(xf_cmd_valid),
      .xf_cmd_ready(xf_cmd_ready),
      .xf_cmd_op(xf_cmd_op),
      .xf_cmd_frame(xf_cmd_frame),
      .xf_cmd_partner_frame(xf_cmd_partner_frame),
      .xf_cmd_partner_ep(xf_cmd_partner_ep),
      .xf_cmd_page_out(xf_cmd_page_out),
      .xf_cmd_page_in(xf_cmd_page_in),
      .xf_cmd_vector(xf_cmd_vector),
      .xf_cmd_count(xf_cmd_count),
      .xf_cmd_empty(xf_cmd_empty),
      .xf_done_valid(xf_done_valid),
      .xf_done_ok(xf_done_ok),
      .xf_done_vector(xf_done_vector),
      .xf_done_count(xf_done_count),
      .xf_drained(xf_drained),
      .s_mig_valid(mig_xfer_valid),
      .s_mig_flit(s_ring_data_flit),
      .m_mig_valid(xfer_mig_valid),
      .m_mig_ready(xfer_mig_ready),
      .m_mig_flit(xfer_mig_flit),
      .eop_valid(eop_valid),
      .eop_ready(eop_ready),
      .eop_kind(eop_kind),
      .eop_id(eop_id),
      .eop_set(eop_set),
      .eop_tag(eop_tag),
      .eop_way(eop_way),
      .eop_addr(eop_addr),
      .eop_cpn(eop_cpn),
      .eop_sharers(eop_sharers),
      .eop_owner(eop_owner),
      .eop_dirty(eop_dirty),
      .eop_poison(eop_poison),
      .eop_record_valid(eop_record_valid),
      .eop_record_kind(eop_record_kind),
      .eop_record_core(eop_record_core),
      .eop_record_txn(eop_record_txn),
      .eop_line_valid(eop_line_valid),
      .eop_line(eop_line),
      .eop_flit(eop_flit),
      .eop_install_addr(eop_install_addr),
      .eop_rsp_valid(eop_rsp_valid),
      .eop_rsp_kind(eop_rsp_kind),
      .eop_rsp_id(eop_rsp_id),
      .eop_rsp_retry(eop_rsp_retry),
      .eop_rsp_ok(eop_rsp_ok),
      .eop_rsp_present(eop_rsp_present),
      .eop_rsp_way(eop_rsp_way),
      .eop_rsp_sharers(eop_rsp_sharers),
      .eop_rsp_owner(eop_rsp_owner),
      .eop_rsp_dirty(eop_rsp_dirty),
      .eop_rsp_poison(eop_rsp_poison),
      .eop_rsp_uncorrectable(eop_rsp_uncorrectable),
      .eop_rsp_quarantined(eop_rsp_quarantined),
      .eop_rsp_record_valid(eop_rsp_record_valid),
      .eop_rsp_record_kind(eop_rsp_record_kind),
      .eop_rsp_record_core(eop_rsp_record_core),
      .eop_rsp_record_txn(eop_rsp_record_txn),
      .eop_rsp_line(eop_rsp_line),
      .eop_rsp_flit(eop_rsp_flit),
      .eop2_valid(eop2_valid),
      .eop2_ready(eop2_ready),
      .eop2_id(eop2_id),
      .eop2_set(eop2_set),
      .eop2_way(eop2_way),
      .eop2_addr(eop2_addr),
      .eop2_cpn(eop2_cpn),
      .eop2_sharers(eop2_sharers),
      .eop2_owner(eop2_owner),
      .eop2_dirty(eop2_dirty),
      .eop2_poison(eop2_poison),
      .eop2_record_valid(eop2_record_valid),
      .eop2_record_kind(eop2_record_kind),
      .eop2_record_core(eop2_record_core),
      .eop2_record_txn(eop2_record_txn),
      .eop2_line_valid(eop2_line_valid),
      .eop2_line(eop2_line),
      .eop2_rsp_valid(eop2_rsp_valid),
      .eop2_rsp_kind(eop2_rsp_kind),
      .eop2_rsp_id(eop2_rsp_id),
      .eop2_rsp_retry(eop2_rsp_retry),
      .eop2_rsp_ok(eop2_rsp_ok),
      .eop2_rsp_way(eop2_rsp_way),
      .eop2_rsp_quarantined(eop2_rsp_quarantined),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .lock_busy(lock_busy),
      .lock_records(lock_records),
      .store_empty(store_empty),
      .park_valid(mover_park_valid),
      .park_ready(park_ready),
      .park_flit(mover_park_flit),
      .rsv_set(rsv_set),
      .rsv_ways(rsv_ways),
      .probe_set(maint_probe_set),
      .probe_way(maint_probe_way),
      .probe_reserved(maint_probe_reserved)
  );

  // Injection lanes

  zl2_bank_arb #(
      .N(2),
      .WIDTH(CF_W)
  ) u_req_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid({mshr_req_valid, td_req_valid}),
      .s_ready({mshr_req_ready, td_req_ready}),
      .s_data({mshr_req_flit, td_req_flit}),
      .m_valid(m_ring_req_valid),
      .m_ready(m_ring_req_ready),
      .m_data(m_ring_req_flit)
  );

  zl2_bank_arb #(
      .N(4),
      .WIDTH(CF_W)
  ) u_rsp_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid({maint_done_out_valid, credit_valid, mshr_rsp_out_valid, td_rsp_valid}),
      .s_ready({maint_done_out_ready, credit_ready, mshr_rsp_out_ready, td_rsp_ready}),
      .s_data({maint_done_out_flit, credit_flit, mshr_rsp_out_flit, td_rsp_flit}),
      .m_valid(m_ring_rsp_valid),
      .m_ready(m_ring_rsp_ready),
      .m_data(m_ring_rsp_flit)
  );

  zl2_bank_arb #(
      .N(2),
      .WIDTH(DF_W)
  ) u_dat_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid({mshr_dat_valid, td_dat_valid}),
      .s_ready({mshr_dat_ready, td_dat_ready}),
      .s_data({mshr_dat_flit, td_dat_flit}),
      .m_valid(m_ring_dat_valid),
      .m_ready(m_ring_dat_ready),
      .m_data(m_ring_dat_flit)
  );

  // Page counters
  wire fc_valid;
  wire fc_ready;
  wire fc_rsp_valid;
  wire fc_rsp_ok;
  wire [CPN_W-1:0] fc_rsp_frame;
  wire hx_rd_valid;
  wire [CPN_W-1:0] hx_rd_frame;
  wire hx_rd_rsp_valid;
  wire [HEAT_ENTRY_W-1:0] hx_rd_rsp_entry;
  wire hx_wr_valid;
  wire [CPN_W-1:0] hx_wr_frame;
  wire [HEAT_ENTRY_W-1:0] hx_wr_entry;
  wire hx_pin_valid;
  wire [CPN_W-1:0] hx_pin_frame;
  wire hx_pin_value;

  wire trig_valid;
  wire trig_shared;
  wire [CPN_W-1:0] trig_frame;
  wire [CLUSTER_W-1:0] trig_cluster;
  wire [NUM_CLUSTERS-1:0] trig_sharers;

  zl2_heat #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_heat (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .cfg_ctrl(cfg_ctrl),
      .cfg_thresh(cfg_thresh),
      .acc_valid(acc_valid),
      .acc_cpn(acc_cpn),
      .acc_core(acc_core),
      .acc_hit(acc_hit),
      .trig_valid(trig_valid),
      .trig_shared(trig_shared),
      .trig_frame(trig_frame),
      .trig_cluster(trig_cluster),
      .trig_sharers(trig_sharers),
      .fc_valid(fc_valid),
      .fc_ready(fc_ready),
      .fc_rsp_valid(fc_rsp_valid),
      .fc_rsp_ok(fc_rsp_ok),
      .fc_rsp_frame(fc_rsp_frame),
      .hx_rd_valid(hx_rd_valid),
      .hx_rd_frame(hx_rd_frame),
      .hx_rd_rsp_valid(hx_rd_rsp_valid),
      .hx_rd_rsp_entry(hx_rd_rsp_entry),
      .hx_wr_valid(hx_wr_valid),
      .hx_wr_frame(hx_wr_frame),
      .hx_wr_entry(hx_wr_entry),
      .hx_pin_valid(hx_pin_valid),
      .hx_pin_frame(hx_pin_frame),
      .hx_pin_value(hx_pin_value),
      .pq_valid(pq_valid),
      .pq_ready(pq_ready),
      .pq_frame(pq_frame),
      .pq_frames(pq_frames),
      .pq_rsp_valid(pq_rsp_valid),
      .pq_rsp_pinned(pq_rsp_pinned),
      .load(load)
  );

  // Placement
  wire mv_valid;
  wire mv_ready;
  wire [CPN_W-1:0] mv_frame;
  wire [BANK_W-1:0] mv_dest;
  wire place_cancel;

  zl2_place #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_place (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .trig_valid(trig_valid),
      .trig_shared(trig_shared),
      .trig_frame(trig_frame),
      .trig_cluster(trig_cluster),
      .trig_sharers(trig_sharers),
      .load(load_vector),
      .prox_req_valid(prox_req_valid),
      .prox_req_sharers(prox_req_sharers),
      .prox_rsp_valid(prox_rsp_valid),
      .prox_rsp_entry(prox_rsp_entry),
      .mv_valid(mv_valid),
      .mv_ready(mv_ready),
      .mv_frame(mv_frame),
      .mv_dest(mv_dest),
      .cancel_valid(place_cancel)
  );

  // Swap engine
  wire event_migration;
  wire event_cancel;
  zl2_mig #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_mig (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .s_ring_valid(mig_ctrl_valid),
      .s_ring_flit(s_ring_data_flit),
      .m_ring_valid(mig_ctrl_out_valid),
      .m_ring_ready(mig_ctrl_out_ready),
      .m_ring_flit(mig_ctrl_out_flit),
      .xf_cmd_valid(xf_cmd_valid),
      .xf_cmd_ready(xf_cmd_ready),
      .xf_cmd_op(xf_cmd_op),
      .xf_cmd_frame(xf_cmd_frame),
      .xf_cmd_partner_frame(xf_cmd_partner_frame),
      .xf_cmd_partner_ep(xf_cmd_partner_ep),
      .xf_cmd_page_out(xf_cmd_page_out),
      .xf_cmd_page_in(xf_cmd_page_in),
      .xf_cmd_vector(xf_cmd_vector),
      .xf_cmd_count(xf_cmd_count),
      .xf_cmd_empty(xf_cmd_empty),
      .xf_done_valid(xf_done_valid),
      .xf_done_ok(xf_done_ok),
      .xf_done_vector(xf_done_vector),
      .xf_done_count(xf_done_count),
      .xf_drained(xf_drained),
      .mv_valid(mv_valid),
      .mv_ready(mv_ready),
      .mv_frame(mv_frame),
      .mv_dest(mv_dest),
      .fc_valid(fc_valid),
      .fc_ready(fc_ready),
      .fc_rsp_valid(fc_rsp_valid),
      .fc_rsp_ok(fc_rsp_ok),
      .fc_rsp_frame(fc_rsp_frame),
      .hx_rd_valid(hx_rd_valid),
      .hx_rd_frame(hx_rd_frame),
      .hx_rd_rsp_valid(hx_rd_rsp_valid),
      .hx_rd_rsp_entry(hx_rd_rsp_entry),
      .hx_wr_valid(hx_wr_valid),
      .hx_wr_frame(hx_wr_frame),
      .hx_wr_entry(hx_wr_entry),
      .hx_pin_valid(hx_pin_valid),
      .hx_pin_frame(hx_pin_frame),
      .hx_pin_value(hx_pin_value),
      .arb_req_valid(arb_req_valid),
      .arb_req_partner(arb_req_partner),
      .arb_req_forced(arb_req_forced),
      .arb_rsp_valid(arb_rsp_valid),
      .arb_rsp_ok(arb_rsp_ok),
      .arb_release(arb_release),
      .arb_claim(arb_claim),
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
      .s_pin_valid(s_pin_valid),
      .s_pin_unpin(s_pin_unpin),
      .s_pin_page(s_pin_page),
      .s_pin_bank(s_pin_bank),
      .m_pin_done_valid(m_pin_done_valid),
      .m_pin_done_ok(m_pin_done_ok),
      .m_pin_done_cause(m_pin_done_cause),
      .s_query_valid(s_query_valid),
      .s_query_page(s_query_page),
      .m_query_valid(m_query_valid),
      .m_query_cpn(m_query_cpn),
      .m_query_pin(m_query_pin),
      .m_query_err(m_query_err),
      .event_migration(event_migration),
      .event_cancel(event_cancel)
  );

  zl2_bank_arb #(
      .N(2),
      .WIDTH(DF_W)
  ) u_mig_arb (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid({mig_ctrl_out_valid, xfer_mig_valid}),
      .s_ready({mig_ctrl_out_ready, xfer_mig_ready}),
      .s_data({mig_ctrl_out_flit, xfer_mig_flit}),
      .m_valid(m_ring_mig_valid),
      .m_ready(m_ring_mig_ready),
      .m_data(m_ring_mig_flit)
  );

  // Counters and errors

  // Every remap error event quarantines a table set until a clk reset
  reg remap_quarantined_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      remap_quarantined_reg <= 1'b0;
    end else if (remap_err_valid) begin
      remap_quarantined_reg <= 1'b1;
    end
  end

  zl2_bank_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_sb_valid(s_sb_valid),
      .s_sb_write(s_sb_write),
      .s_sb_addr(s_sb_addr),
      .s_sb_wdata(s_sb_wdata),
      .m_sb_valid(m_sb_valid),
      .m_sb_rdata(m_sb_rdata),
      .event_local_hit(event_local_hit),
      .event_remote_hit(event_remote_hit),
      .event_miss(event_miss),
      .event_ecc_corrected(ecc_corrected),
      .event_ecc_uncorrectable(ecc_uncorrectable),
      .event_le_ecc_corrected(le_ecc_corrected),
      .event_le_ecc_uncorrectable(le_ecc_uncorrectable),
      .event_tag_parity(event_parity),
      .event_remap_parity(remap_err_valid),
      .event_migration(event_migration),
      .event_cancel(event_cancel),
      .event_place_cancel(place_cancel),
      .init_done(init_done),
      .quarantined(quarantined || remap_quarantined_reg)
  );

  reg err_valid_reg;
  reg [3:0] err_cause_reg;
  reg [LINE_ADDR_W-1:0] err_addr_reg;
  reg [ERR_CAUSES-1:0] err_causes_reg;
  reg [ERR_COUNT_W-1:0] err_count_reg;
  localparam [3:0] ERR_CAUSE_POISON_REMOVED = 4'd5;

  // A removed poisoned line waits for a cycle without another error
  assign maint_err_ready = !td_err_valid && !remap_err_valid;

  wire [ERR_CAUSES-1:0] remap_err_bit = remap_err_valid
      ? {{(ERR_CAUSES - 1) {1'b0}}, 1'b1} << remap_err_cause : {ERR_CAUSES{1'b0}};
  wire [ERR_CAUSES-1:0] maint_err_bit = maint_err_valid
      ? {{(ERR_CAUSES - 1) {1'b0}}, 1'b1} << ERR_CAUSE_POISON_REMOVED : {ERR_CAUSES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_cause_reg <= 4'd0;
      err_addr_reg <= {LINE_ADDR_W{1'b0}};
      err_causes_reg <= {ERR_CAUSES{1'b0}};
      err_count_reg <= {ERR_COUNT_W{1'b0}};
    end else begin
      err_valid_reg <= td_err_valid || remap_err_valid || maint_err_valid;
      err_cause_reg <= td_err_valid ? td_err_cause
          : remap_err_valid ? remap_err_cause : ERR_CAUSE_POISON_REMOVED;
      err_addr_reg <= td_err_valid ? td_err_addr : remap_err_valid ? remap_err_addr : maint_err_addr;
      err_causes_reg <= td_err_causes | remap_err_bit | maint_err_bit;
      err_count_reg <= td_err_count + {{(ERR_COUNT_W - 1) {1'b0}}, remap_err_valid}
          + {{(ERR_COUNT_W - 1) {1'b0}}, maint_err_valid};
    end
  end

  // Access events leave from registers, because acc_valid comes at the end
  // of stage C
  reg acc_valid_reg;
  reg [CPN_W-1:0] acc_cpn_reg;
  reg [CORE_W-1:0] acc_core_reg;
  reg acc_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg <= 1'b0;
    end else begin
      acc_valid_reg <= acc_valid;
    end
    acc_cpn_reg <= acc_cpn;
    acc_core_reg <= acc_core;
    acc_hit_reg <= acc_hit;
  end

  assign m_acc_valid = acc_valid_reg;
  assign m_acc_cpn = acc_cpn_reg;
  assign m_acc_core = acc_core_reg;
  assign m_acc_hit = acc_hit_reg;

  assign m_err_valid = err_valid_reg;
  assign m_err_cause = err_cause_reg;
  assign m_err_addr = err_addr_reg;
  assign m_err_causes = err_causes_reg;
  assign m_err_count = err_count_reg;

endmodule
