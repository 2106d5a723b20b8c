// Tag and directory block of a bank. It holds the tag pipeline with its
// array, the busy-line tracker, the eviction buffer, the fill buffer, the
// landing buffer for incoming lines and the queues for its own messages.
// Responses and data arrive here already ejected and registered by the bank.
module zl2_tagdir #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SLOT_W = 5
) (
    clk,
    rst_n,
    bank_id,
    init_done,
    slot_valid,
    slot_index,
    slot_flit,
    slot_take,
    res_slot_valid,
    res_slot_index,
    res_slot_action,
    res_slot_wait,
    tracker_retire,
    tracker_busy,
    slot_promised,
    tracker_spare,
    evict_release,
    s_ctrl_valid,
    s_ctrl_flit,
    s_data_valid,
    s_data_flit,
    lk_valid,
    lk_page,
    lk_cpn,
    lk_fwd,
    lk_rsp_valid,
    lk_rsp_stale,
    lk_rsp_fwd_cpn,
    lk_rsp_error,
    lk_rsp_occupant,
    lk_rsp_no_occupant,
    inv_valid,
    inv_ready,
    inv_cpn,
    inv_rsp_valid,
    inv_rsp_page,
    inv_rsp_no_occupant,
    inv_rsp_error,
    rd_valid,
    rd_set,
    rd_way,
    rd_rsp_valid,
    rd_rsp_data,
    rd_rsp_uncorrectable,
    wr_valid,
    wr_set,
    wr_way,
    wr_data,
    le_rd_valid,
    le_rd_set,
    le_rd_way,
    le_rd_poisoned,
    le_rd_rsp_data,
    le_rd_rsp_uncorrectable,
    le_wr_valid,
    le_wr_set,
    le_wr_way,
    le_wr_data,
    scrub_pending,
    m_req_valid,
    m_req_ready,
    m_req_flit,
    m_home_valid,
    m_home_ready,
    m_home_flit,
    m_snp_valid,
    m_snp_ready,
    m_snp_flit,
    m_rsp_valid,
    m_rsp_ready,
    m_rsp_flit,
    m_dat_valid,
    m_dat_ready,
    m_dat_flit,
    event_local_hit,
    event_remote_hit,
    event_miss,
    m_acc_valid,
    m_acc_cpn,
    m_acc_core,
    m_acc_hit,
    event_parity,
    quarantined,
    m_err_valid,
    m_err_cause,
    m_err_addr,
    m_err_causes,
    m_err_count,
    err_busy,
    lock_valid,
    lock_frame,
    lock_busy,
    lock_records,
    store_empty,
    park_valid,
    park_ready,
    park_flit,
    rsv_set,
    rsv_ways,
    eop_valid,
    eop_kind,
    eop_id,
    eop_set,
    eop_way,
    eop_addr,
    eop_cpn,
    eop_sharers,
    eop_owner,
    eop_dirty,
    eop_poison,
    eop_record_valid,
    eop_record_kind,
    eop_record_core,
    eop_record_txn,
    eop_line_valid,
    eop_line,
    eop_flit,
    eop_ready,
    eop_install_addr,
    eop_rsp_valid,
    eop_rsp_kind,
    eop_rsp_id,
    eop_rsp_retry,
    eop_rsp_ok,
    eop_rsp_present,
    eop_rsp_way,
    eop_rsp_sharers,
    eop_rsp_owner,
    eop_rsp_dirty,
    eop_rsp_poison,
    eop_rsp_uncorrectable,
    eop_rsp_quarantined,
    eop_rsp_record_valid,
    eop_rsp_record_kind,
    eop_rsp_record_core,
    eop_rsp_record_txn,
    eop_rsp_line,
    eop_rsp_flit,
    eop2_valid,
    eop2_ready,
    eop2_id,
    eop2_set,
    eop2_way,
    eop2_addr,
    eop2_cpn,
    eop2_sharers,
    eop2_owner,
    eop2_dirty,
    eop2_poison,
    eop2_record_valid,
    eop2_record_kind,
    eop2_record_core,
    eop2_record_txn,
    eop2_line_valid,
    eop2_line,
    eop2_rsp_valid,
    eop2_rsp_kind,
    eop2_rsp_id,
    eop2_rsp_retry,
    eop2_rsp_ok,
    eop2_rsp_way,
    eop2_rsp_quarantined,
    maint_valid,
    maint_code,
    maint_found,
    maint_poisoned,
    maint_cause,
    maint_addr,
    maint_cpn,
    maint_aux,
    maint_way_valid,
    maint_way_tag,
    maint_occupant,
    maint_no_occupant,
    maint_lock_set,
    maint_way_held,
    maint_set_locked,
    maint_waiting,
    maint_kept,
    maint_ev_valid,
    maint_ev_written,
    maint_ev_cause
);

  `include "zl2_defs.vh"

  localparam SLOTS = NUM_CLUSTERS * CREDITS_AGENT_BANK + NUM_BANKS * CREDITS_BANK_BANK + 1;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  output init_done;
  // Ingress slots
  input slot_valid;
  input [SLOT_W-1:0] slot_index;
  input [CF_W-1:0] slot_flit;
  output slot_take;
  output res_slot_valid;
  output [SLOT_W-1:0] res_slot_index;
  output [2:0] res_slot_action;
  output [3:0] res_slot_wait;
  output [TRACKER_ENTRIES-1:0] tracker_retire;
  output [TRACKER_ENTRIES-1:0] tracker_busy;
  input [SLOTS-1:0] slot_promised;
  input tracker_spare;
  output [EVICT_ENTRIES-1:0] evict_release;
  // Responses and data for this block
  input [1:0] s_ctrl_valid;
  input [2*CF_W-1:0] s_ctrl_flit;
  input [1:0] s_data_valid;
  input [2*DF_W-1:0] s_data_flit;
  // Remap unit
  output lk_valid;
  output [PAGE_W-1:0] lk_page;
  output [CPN_W-1:0] lk_cpn;
  output lk_fwd;
  input lk_rsp_valid;
  input lk_rsp_stale;
  input [CPN_W-1:0] lk_rsp_fwd_cpn;
  input lk_rsp_error;
  input [PAGE_W-1:0] lk_rsp_occupant;
  input lk_rsp_no_occupant;
  output inv_valid;
  input inv_ready;
  output [CPN_W-1:0] inv_cpn;
  input inv_rsp_valid;
  input [PAGE_W-1:0] inv_rsp_page;
  input inv_rsp_no_occupant;
  input inv_rsp_error;
  // Data array
  output rd_valid;
  output [SET_W-1:0] rd_set;
  output [WAY_W-1:0] rd_way;
  input rd_rsp_valid;
  input [LINE_BITS-1:0] rd_rsp_data;
  input rd_rsp_uncorrectable;
  output wr_valid;
  output [SET_W-1:0] wr_set;
  output [WAY_W-1:0] wr_way;
  output [LINE_BITS-1:0] wr_data;
  output le_rd_valid;
  output [SET_W-1:0] le_rd_set;
  output [WAY_W-1:0] le_rd_way;
  output le_rd_poisoned;
  input [LINE_BITS-1:0] le_rd_rsp_data;
  input le_rd_rsp_uncorrectable;
  output le_wr_valid;
  output [SET_W-1:0] le_wr_set;
  output [WAY_W-1:0] le_wr_way;
  output [LINE_BITS-1:0] le_wr_data;
  input scrub_pending;
  // Injection
  output m_req_valid;
  input m_req_ready;
  output [CF_W-1:0] m_req_flit;
  // MISS and MERGE for the own MSHR
  output m_home_valid;
  input m_home_ready;
  output [CF_W-1:0] m_home_flit;
  output m_snp_valid;
  input m_snp_ready;
  output [CF_W-1:0] m_snp_flit;
  output m_rsp_valid;
  input m_rsp_ready;
  output [CF_W-1:0] m_rsp_flit;
  output m_dat_valid;
  input m_dat_ready;
  output [DF_W-1:0] m_dat_flit;
  // Events
  output event_local_hit;
  output event_remote_hit;
  output event_miss;
  output m_acc_valid;
  output [CPN_W-1:0] m_acc_cpn;
  output [CORE_W-1:0] m_acc_core;
  output m_acc_hit;
  output event_parity;
  output quarantined;
  output m_err_valid;
  output [3:0] m_err_cause;
  output [LINE_ADDR_W-1:0] m_err_addr;
  output [ERR_CAUSES-1:0] m_err_causes;
  output [ERR_COUNT_W-1:0] m_err_count;
  // Another unit reports an error this cycle
  input err_busy;
  // Second error input, for events of a second issue lane
  // Line mover
  input [1:0] lock_valid;
  input [2*CPN_W-1:0] lock_frame;
  output [1:0] lock_busy;
  output [2*LOCK_RECORDS_W-1:0] lock_records;
  // No record or reservation in the record store
  output store_empty;
  output park_valid;
  input park_ready;
  output [CF_W-1:0] park_flit;
  output [SET_W-1:0] rsv_set;
  input [WAYS-1:0] rsv_ways;
  // Engine operations of the line mover
  input eop_valid;
  input [EOP_KIND_W-1:0] eop_kind;
  input [EOP_ID_W-1:0] eop_id;
  input [SET_W-1:0] eop_set;
  input [WAY_W-1:0] eop_way;
  input [LINE_ADDR_W-1:0] eop_addr;
  input [CPN_W-1:0] eop_cpn;
  input [NUM_CORES-1:0] eop_sharers;
  input eop_owner;
  input eop_dirty;
  input eop_poison;
  input eop_record_valid;
  input [REQ_KIND_W-1:0] eop_record_kind;
  input [CORE_W-1:0] eop_record_core;
  input [TXN_W-1:0] eop_record_txn;
  input eop_line_valid;
  input [LINE_BITS-1:0] eop_line;
  input [CF_W-1:0] eop_flit;
  output eop_ready;
  input [LINE_ADDR_W-1:0] eop_install_addr;
  output eop_rsp_valid;
  output [EOP_KIND_W-1:0] eop_rsp_kind;
  output [EOP_ID_W-1:0] eop_rsp_id;
  output eop_rsp_retry;
  output eop_rsp_ok;
  output eop_rsp_present;
  output [WAY_W-1:0] eop_rsp_way;
  output [NUM_CORES-1:0] eop_rsp_sharers;
  output eop_rsp_owner;
  output eop_rsp_dirty;
  output eop_rsp_poison;
  output eop_rsp_uncorrectable;
  output eop_rsp_quarantined;
  output eop_rsp_record_valid;
  output [REQ_KIND_W-1:0] eop_rsp_record_kind;
  output [CORE_W-1:0] eop_rsp_record_core;
  output [TXN_W-1:0] eop_rsp_record_txn;
  output [LINE_BITS-1:0] eop_rsp_line;
  output [CF_W-1:0] eop_rsp_flit;
  // Second engine port and answer channel, installs only
  input eop2_valid;
  output eop2_ready;
  input [EOP_ID_W-1:0] eop2_id;
  input [SET_W-1:0] eop2_set;
  input [WAY_W-1:0] eop2_way;
  input [LINE_ADDR_W-1:0] eop2_addr;
  input [CPN_W-1:0] eop2_cpn;
  input [NUM_CORES-1:0] eop2_sharers;
  input eop2_owner;
  input eop2_dirty;
  input eop2_poison;
  input eop2_record_valid;
  input [REQ_KIND_W-1:0] eop2_record_kind;
  input [CORE_W-1:0] eop2_record_core;
  input [TXN_W-1:0] eop2_record_txn;
  input eop2_line_valid;
  input [LINE_BITS-1:0] eop2_line;
  output eop2_rsp_valid;
  output [EOP_KIND_W-1:0] eop2_rsp_kind;
  output [EOP_ID_W-1:0] eop2_rsp_id;
  output eop2_rsp_retry;
  output eop2_rsp_ok;
  output [WAY_W-1:0] eop2_rsp_way;
  output eop2_rsp_quarantined;
  // Maintenance outcomes of the pipeline and of the eviction buffer
  output maint_valid;
  output [1:0] maint_code;
  output maint_found;
  output maint_poisoned;
  output [MAINT_CAUSE_W-1:0] maint_cause;
  output [LINE_ADDR_W-1:0] maint_addr;
  output [CPN_W-1:0] maint_cpn;
  output [CTRL_AUX_W-1:0] maint_aux;
  output maint_way_valid;
  output [TAG_W-1:0] maint_way_tag;
  output [PAGE_W-1:0] maint_occupant;
  output maint_no_occupant;
  output [1:0] maint_lock_set;
  output maint_way_held;
  output maint_set_locked;
  input maint_waiting;
  output maint_kept;
  output maint_ev_valid;
  output maint_ev_written;
  output [MAINT_CAUSE_W-1:0] maint_ev_cause;

  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;
  localparam EV_W = 3;
  localparam FILL_IDX_W = BANK_W;
  localparam SET_WORD_W = WAYS * TAG_ENTRY_W + 15;
  localparam WBUF_DEPTH = 12;
  localparam WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);
  localparam LAND_W = $clog2(TRACKER_ENTRIES + NUM_BANKS);
  localparam LAND_ENTRIES = 1 << LAND_W;
  localparam DAT_DEPTH = 7;
  localparam DAT_COUNT_W = $clog2(DAT_DEPTH + 1);
  localparam DAT_ENTRY_W = CORE_W + TXN_W + LINE_ADDR_W + CPN_W + STATE_W + 1 + LINE_BITS;
  localparam SNOOP_KIND_BIT = 4;

  // Endpoint numbers back to cluster and bank. The helpers take whole fields
  // and use only some of their bits.
  // verilator lint_off UNUSEDSIGNAL
  function automatic [STOP_W-1:0] ep_cluster;
    input [EP_W-1:0] ep;
    reg [STOP_W-1:0] stop;
    begin
      stop = ep[EP_W-1:PORT_W];
      if (stop < HALF_STOP) begin
        ep_cluster = stop - 4'd1;
      end else begin
        ep_cluster = stop - 4'd2;
      end
    end
  endfunction

  function automatic [BANK_W-1:0] ep_bank;
    input [EP_W-1:0] ep;
    reg [STOP_W-1:0] cluster;
    reg [  STOP_W:0] bank_wide;
    begin
      cluster   = ep_cluster(ep);
      bank_wide = {cluster, ep[PORT_W-1:0] == PORT_BANK_ODD};
      ep_bank   = bank_wide[BANK_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Incoming responses

  reg [1:0] trk_ack_valid;
  reg [1:0] trk_ack_comp;
  reg [1:0] ev_ack_valid;
  reg [1:0] wr_ack_valid;
  reg [1:0] wr_ack_bridge;
  reg [1:0] wr_ack_err;
  reg [1:0] snp_credit_valid;
  reg [CLUSTER_W-1:0] snp_credit_cluster[0:1];
  reg [1:0] req_credit_valid;
  reg [BANK_W-1:0] req_credit_bank[0:1];
  reg [2*CORE_W-1:0] ack_core;
  reg [2*TXN_W-1:0] ack_txn;
  reg [2*EV_W-1:0] ev_ack_index;

  always @(*) begin : decode_responses
    integer p;
    for (p = 0; p < 2; p = p + 1) begin : decode_ctrl
      reg [  CF_W-1:0] flit;
      reg [  OP_W-1:0] op;
      // verilator lint_off UNUSEDSIGNAL
      reg [STOP_W-1:0] cluster_wide;
      // verilator lint_on UNUSEDSIGNAL
      flit = s_ctrl_flit[p*CF_W+:CF_W];
      op = flit[CF_OP_LSB+:OP_W];
      cluster_wide = ep_cluster(flit[CF_SRC_LSB+:EP_W]);
      ack_core[p*CORE_W+:CORE_W] = flit[CF_CORE_LSB+:CORE_W];
      ack_txn[p*TXN_W+:TXN_W] = flit[CF_TXN_LSB+:TXN_W];
      ev_ack_index[p*EV_W+:EV_W] = flit[CF_TXN_LSB+:EV_W];
      trk_ack_valid[p] = s_ctrl_valid[p] && ((op == OP_SNP_ACK && !flit[CF_TXN_LSB+SNOOP_KIND_BIT])
                                             || op == OP_COMP_ACK);
      trk_ack_comp[p] = op == OP_COMP_ACK;
      ev_ack_valid[p] = s_ctrl_valid[p] && op == OP_SNP_ACK && flit[CF_TXN_LSB+SNOOP_KIND_BIT];
      wr_ack_valid[p] = s_ctrl_valid[p] && op == OP_WR_ACK;
      wr_ack_bridge[p] = flit[CF_SRC_LSB+PORT_W+:STOP_W] != 4'd0;
      wr_ack_err[p] = flit[CF_AUX_LSB+2];
      snp_credit_valid[p] = s_ctrl_valid[p] && op == OP_CREDIT
          && flit[CF_AUX_LSB+AUX_CREDIT_LSB+:CREDIT_CLASS_W] == CREDIT_SNP;
      snp_credit_cluster[p] = cluster_wide[CLUSTER_W-1:0];
      req_credit_valid[p] = s_ctrl_valid[p] && op == OP_CREDIT
          && flit[CF_AUX_LSB+AUX_CREDIT_LSB+:CREDIT_CLASS_W] == CREDIT_REQ;
      req_credit_bank[p] = ep_bank(flit[CF_SRC_LSB+:EP_W]);
    end
  end

  // Incoming data

  wire [1:0] wb_match;
  wire [2*TRK_W-1:0] wb_index;
  reg [2*OP_W-1:0] dat_op;
  reg [2*BANK_W-1:0] dat_src_bank;
  reg [1:0] dat_kind;
  reg [2*CORE_W-1:0] dat_core;
  reg [2*TXN_W-1:0] dat_txn;
  reg [1:0] land_wr_valid;
  reg [2*LAND_W-1:0] land_wr_index;
  reg [1:0] land_wr_beat;
  reg [1:0] land_wr_snoop;
  reg [2*RING_DATA_W-1:0] dat_payload;
  reg [1:0] ev_sdat_valid;
  reg [2*EV_W-1:0] ev_sdat_index;
  reg [1:0] fill_hdr_valid;
  reg [2*FILL_IDX_W-1:0] fill_hdr_index;
  reg [2*LINE_ADDR_W-1:0] fill_hdr_addr;
  reg [2*CPN_W-1:0] fill_hdr_cpn;
  reg [2*DATA_AUX_W-1:0] fill_hdr_aux;

  always @(*) begin : decode_data_headers
    integer p;
    for (p = 0; p < 2; p = p + 1) begin : decode_header
      reg [DF_W-1:0] flit;
      flit = s_data_flit[p*DF_W+:DF_W];
      dat_op[p*OP_W+:OP_W] = flit[RING_DATA_W+DH_OP_LSB+:OP_W];
      dat_src_bank[p*BANK_W+:BANK_W] = ep_bank(flit[RING_DATA_W+DH_SRC_LSB+:EP_W]);
      dat_kind[p] = flit[RING_DATA_W+DH_TXN_LSB+SNOOP_KIND_BIT];
      dat_core[p*CORE_W+:CORE_W] = flit[RING_DATA_W+DH_CORE_LSB+:CORE_W];
      dat_txn[p*TXN_W+:TXN_W] = flit[RING_DATA_W+DH_TXN_LSB+:TXN_W];
      dat_payload[p*RING_DATA_W+:RING_DATA_W] = flit[RING_DATA_W-1:0];
      land_wr_beat[p] = flit[RING_DATA_W+DH_BEAT_LSB];
      fill_hdr_addr[p*LINE_ADDR_W+:LINE_ADDR_W] = flit[RING_DATA_W+DH_ADDR_LSB+:LINE_ADDR_W];
      fill_hdr_cpn[p*CPN_W+:CPN_W] = flit[RING_DATA_W+DH_CPN_LSB+:CPN_W];
      fill_hdr_aux[p*DATA_AUX_W+:DATA_AUX_W] = flit[RING_DATA_W+DH_AUX_LSB+:DATA_AUX_W];
    end
  end

  always @(*) begin : route_data
    integer p;
    for (p = 0; p < 2; p = p + 1) begin : route_data
      reg [  OP_W-1:0] op;
      reg [BANK_W-1:0] src_bank;
      op = dat_op[p*OP_W+:OP_W];
      src_bank = dat_src_bank[p*BANK_W+:BANK_W];
      land_wr_snoop[p] = op == OP_SNP_DATA;
      land_wr_valid[p] = 1'b0;
      land_wr_index[p*LAND_W+:LAND_W] = {LAND_W{1'b0}};
      ev_sdat_valid[p] = s_data_valid[p] && op == OP_SNP_DATA && dat_kind[p];
      ev_sdat_index[p*EV_W+:EV_W] = dat_txn[p*TXN_W+:EV_W];
      fill_hdr_valid[p] = s_data_valid[p] && op == OP_FILL;
      fill_hdr_index[p*FILL_IDX_W+:FILL_IDX_W] = src_bank;
      if (s_data_valid[p] && op == OP_WB_DATA && wb_match[p]) begin
        land_wr_valid[p] = 1'b1;
        land_wr_index[p*LAND_W+:LAND_W] = {{(LAND_W - TRK_W) {1'b0}}, wb_index[p*TRK_W+:TRK_W]};
      end
      if (s_data_valid[p] && op == OP_SNP_DATA && !dat_kind[p]) begin
        land_wr_valid[p] = 1'b1;
        land_wr_index[p*LAND_W+:LAND_W] = {{(LAND_W - TRK_W) {1'b0}}, dat_txn[p*TXN_W+:TRK_W]};
      end
      if (fill_hdr_valid[p]) begin
        land_wr_valid[p] = 1'b1;
        land_wr_index[p*LAND_W+:LAND_W] = TRACKER_ENTRIES[LAND_W-1:0]
            + {{(LAND_W - FILL_IDX_W) {1'b0}}, src_bank};
      end
    end
  end

  wire [1:0] land_done_valid;
  wire [2*LAND_W-1:0] land_done_index;
  wire [2*CORE_W-1:0] land_done_core;
  wire [1:0] land_done_snoop;
  wire land_rd_valid;
  wire [LAND_W-1:0] land_rd_index;
  wire [LINE_BITS-1:0] land_rd_line;

  zl2_bank_landing #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .ENTRIES(LAND_ENTRIES),
      .INDEX_W(LAND_W)
  ) u_landing (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(land_wr_valid),
      .wr_index(land_wr_index),
      .wr_beat(land_wr_beat),
      .wr_core(dat_core),
      .wr_snoop(land_wr_snoop),
      .wr_data(dat_payload),
      .done_valid(land_done_valid),
      .done_index(land_done_index),
      .done_core(land_done_core),
      .done_snoop(land_done_snoop),
      .rd_valid(land_rd_valid),
      .rd_index(land_rd_index),
      .rd_line(land_rd_line)
  );

  // Landed lines go to the tracker or the fill buffer
  reg [1:0] trk_land_valid;
  reg [2*TRK_W-1:0] trk_land_index;
  reg [1:0] fill_land_valid;
  reg [2*FILL_IDX_W-1:0] fill_land_index;

  always @(*) begin : route_landed
    integer p;
    for (p = 0; p < 2; p = p + 1) begin : route_land
      reg [LAND_W-1:0] index;
      // verilator lint_off UNUSEDSIGNAL
      reg [LAND_W-1:0] fill_offset;
      // verilator lint_on UNUSEDSIGNAL
      index = land_done_index[p*LAND_W+:LAND_W];
      fill_offset = index - TRACKER_ENTRIES[LAND_W-1:0];
      trk_land_valid[p] = land_done_valid[p] && index < TRACKER_ENTRIES;
      trk_land_index[p*TRK_W+:TRK_W] = index[TRK_W-1:0];
      fill_land_valid[p] = land_done_valid[p] && index >= TRACKER_ENTRIES;
      fill_land_index[p*FILL_IDX_W+:FILL_IDX_W] = fill_offset[FILL_IDX_W-1:0];
    end
  end

  // Snoops, forwarded requests, responses and read data
  wire [NUM_CLUSTERS-1:0] snoop_credit;
  wire trk_snoop_valid;
  wire [TRK_W-1:0] trk_snoop_index;
  wire [CORE_W-1:0] trk_snoop_core;
  wire trk_snoop_down;
  wire [LINE_ADDR_W-1:0] trk_snoop_addr;
  wire take_trk_snoop;
  wire ev_snoop_valid;
  wire [EV_W-1:0] ev_snoop_index;
  wire [CORE_W-1:0] ev_snoop_core;
  wire [LINE_ADDR_W-1:0] ev_snoop_addr;
  wire take_ev_snoop;

  // Units

  wire array_ready;
  wire [SET_W-1:0] tag_rd_set;
  wire tag_rd_valid;
  wire [SET_WORD_W-1:0] tag_rd_word;
  wire tag_wr_valid;
  wire [SET_W-1:0] tag_wr_set;
  wire [SET_WORD_W-1:0] tag_wr_word;
  // Lock report, registered
  reg [1:0] lock_busy_reg;
  reg [2*LOCK_RECORDS_W-1:0] lock_records_reg;
  wire tag_le_rd_valid;
  wire [SET_W-1:0] tag_le_rd_set;
  wire [SET_WORD_W-1:0] tag_le_rd_word;
  wire tag_le_wr_valid;
  wire [SET_W-1:0] tag_le_wr_set;
  wire [SET_WORD_W-1:0] tag_le_wr_word;
  wire [WBUF_COUNT_W-1:0] wbuf_count;

  zl2_tagdir_array #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W),
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_array (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(array_ready),
      .rd_valid(tag_rd_valid),
      .rd_set(tag_rd_set),
      .rd_word(tag_rd_word),
      .le_rd_valid(tag_le_rd_valid),
      .le_rd_set(tag_le_rd_set),
      .le_rd_word(tag_le_rd_word),
      .wr_valid(tag_wr_valid),
      .wr_set(tag_wr_set),
      .wr_word(tag_wr_word),
      .le_wr_valid(tag_le_wr_valid),
      .le_wr_set(tag_le_wr_set),
      .le_wr_word(tag_le_wr_word),
      .wbuf_count(wbuf_count)
  );

  assign init_done = array_ready;

  // Tracker
  wire [1:0] trk_frame_busy;
  wire [2*LOCK_RECORDS_W-1:0] trk_frame_records;
  wire [1:0] ev_frame_busy;
  wire trk_free_valid;
  wire [TRK_W-1:0] trk_free_index;
  wire trk_resv_valid;
  wire [TRK_W-1:0] trk_resv_index;
  wire trk_take_valid;
  wire [TRK_W-1:0] trk_take_index;
  wire trk_store_free_valid;
  wire [TRK_W-1:0] trk_store_free_index;
  wire trk_store_empty;
  wire trk_look_lane;
  wire trk_look_store;
  wire [2*TAG_W-1:0] trk_busy_tag;
  wire trk_cmd_store;
  wire trk_cmd_take;
  wire [SET_W-1:0] trk_look_set;
  wire [TAG_W-1:0] trk_look_tag;
  wire trk_look_match;
  wire [TRK_W-1:0] trk_look_index;
  wire trk_look_miss_record;
  wire [CORE_W-1:0] trk_look_core;
  wire [TXN_W-1:0] trk_look_txn;
  wire [REQ_KIND_W-1:0] trk_look_kind;
  wire [2*SET_W-1:0] trk_busy_set;
  wire [2*WAYS-1:0] trk_busy_ways;
  wire trk_cmd_valid;
  wire [TRK_W-1:0] trk_cmd_index;
  wire [TRK_STATE_W-1:0] trk_cmd_state;
  wire [SET_W-1:0] trk_cmd_set;
  wire [TAG_W-1:0] trk_cmd_tag;
  wire [WAY_W-1:0] trk_cmd_way;
  wire [LINE_ADDR_W-1:0] trk_cmd_addr;
  wire [CPN_W-1:0] trk_cmd_cpn;
  wire [CORE_W-1:0] trk_cmd_core;
  wire [TXN_W-1:0] trk_cmd_txn;
  wire [OP_W-1:0] trk_cmd_op;
  wire [STATE_W-1:0] trk_cmd_grant;
  wire trk_cmd_err;
  wire [NUM_CORES-1:0] trk_cmd_snoop_mask;
  wire trk_cmd_snoop_down;
  wire trk_cmd_link_valid;
  wire [FILL_IDX_W-1:0] trk_cmd_link_fill;
  wire trk_op_valid;
  wire [TRK_W-1:0] trk_op_index;
  wire trk_op_wbdata;
  wire [WAY_W-1:0] trk_op_way;
  wire [LINE_ADDR_W-1:0] trk_op_addr;
  wire [CPN_W-1:0] trk_op_cpn;
  wire [CORE_W-1:0] trk_op_core;
  wire [TXN_W-1:0] trk_op_txn;
  wire [OP_W-1:0] trk_op_op;
  wire [STATE_W-1:0] trk_op_grant;
  wire trk_op_err;
  wire trk_op_dirty_data;
  wire trk_op_link_valid;
  wire [FILL_IDX_W-1:0] trk_op_link_fill;
  wire trk_op_take;
  wire [TRACKER_ENTRIES-1:0] trk_handoff;
  wire [TRACKER_ENTRIES-1:0] trk_retire;
  // Read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [TRACKER_ENTRIES-1:0] trk_busy;
  wire [TRACKER_ENTRIES-1:0] trk_reserved;
  // verilator lint_on UNUSEDSIGNAL
  wire trk_wake_valid;
  wire [TRK_W-1:0] trk_wake_index;
  wire trk_wake_err;

  zl2_tracker #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .free_valid(trk_free_valid),
      .free_index(trk_free_index),
      .resv_valid(trk_resv_valid),
      .resv_index(trk_resv_index),
      .take_valid(trk_take_valid),
      .take_index(trk_take_index),
      .store_free_valid(trk_store_free_valid),
      .store_free_index(trk_store_free_index),
      .store_empty(trk_store_empty),
      .look_lane(trk_look_lane),
      .look_store(trk_look_store),
      .busy_tag(trk_busy_tag),
      .cmd_store(trk_cmd_store),
      .cmd_take(trk_cmd_take),
      .look_set(trk_look_set),
      .look_tag(trk_look_tag),
      .look_match(trk_look_match),
      .look_index(trk_look_index),
      .look_miss_record(trk_look_miss_record),
      .look_core(trk_look_core),
      .look_txn(trk_look_txn),
      .look_kind(trk_look_kind),
      .busy_set(trk_busy_set),
      .busy_ways(trk_busy_ways),
      .cmd_valid(trk_cmd_valid),
      .cmd_index(trk_cmd_index),
      .cmd_state(trk_cmd_state),
      .cmd_set(trk_cmd_set),
      .cmd_tag(trk_cmd_tag),
      .cmd_way(trk_cmd_way),
      .cmd_addr(trk_cmd_addr),
      .cmd_cpn(trk_cmd_cpn),
      .cmd_core(trk_cmd_core),
      .cmd_txn(trk_cmd_txn),
      .cmd_op(trk_cmd_op),
      .cmd_grant(trk_cmd_grant),
      .cmd_err(trk_cmd_err),
      .cmd_snoop_mask(trk_cmd_snoop_mask),
      .cmd_snoop_down(trk_cmd_snoop_down),
      .cmd_link_valid(trk_cmd_link_valid),
      .cmd_link_fill(trk_cmd_link_fill),
      .op_valid(trk_op_valid),
      .op_index(trk_op_index),
      .op_wbdata(trk_op_wbdata),
      .op_way(trk_op_way),
      .op_addr(trk_op_addr),
      .op_cpn(trk_op_cpn),
      .op_core(trk_op_core),
      .op_txn(trk_op_txn),
      .op_op(trk_op_op),
      .op_grant(trk_op_grant),
      .op_err(trk_op_err),
      .op_dirty_data(trk_op_dirty_data),
      .op_link_valid(trk_op_link_valid),
      .op_link_fill(trk_op_link_fill),
      .op_take(trk_op_take),
      .ack_valid(trk_ack_valid),
      .ack_comp(trk_ack_comp),
      .ack_core(ack_core),
      .ack_txn(ack_txn),
      .wb_core(dat_core),
      .wb_txn(dat_txn),
      .wb_match(wb_match),
      .wb_index(wb_index),
      .land_valid(trk_land_valid),
      .land_index(trk_land_index),
      .land_core(land_done_core),
      .land_snoop(land_done_snoop),
      .snoop_credit(snoop_credit),
      .snoop_valid(trk_snoop_valid),
      .snoop_index(trk_snoop_index),
      .snoop_core(trk_snoop_core),
      .snoop_down(trk_snoop_down),
      .snoop_addr(trk_snoop_addr),
      .snoop_take(take_trk_snoop),
      .handoff(trk_handoff),
      .retire(trk_retire),
      .busy(trk_busy),
      .reserved(trk_reserved),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .lock_busy(trk_frame_busy),
      .lock_records(trk_frame_records),
      .wake_valid(trk_wake_valid),
      .wake_index(trk_wake_index),
      .wake_err(trk_wake_err)
  );

  assign tracker_retire = trk_retire;
  assign tracker_busy   = trk_busy;

  // A slot request without a promised tracker entry takes only a spare one
  reg slot_promise;

  always @(*) begin : promise_at_c
    integer i;
    slot_promise = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (res_slot_index == i[SLOT_W-1:0]) begin
        slot_promise = slot_promised[i];
      end
    end
  end

  wire trk_entry_open = trk_free_valid && (!res_slot_valid || slot_promise || tracker_spare);

  // Eviction buffer
  wire ev_free_valid;
  wire [EV_W-1:0] ev_free_index;
  wire [SET_W-1:0] ev_look_set;
  wire [TAG_W-1:0] ev_look_tag;
  wire ev_look_match;
  wire [EV_W-1:0] ev_look_index;
  wire ev_held_valid;
  wire [CPN_W-1:0] ev_held_cpn;
  wire ev_alloc_valid;
  wire [EV_W-1:0] ev_alloc_index;
  wire [SET_W-1:0] ev_alloc_set;
  wire [TAG_W-1:0] ev_alloc_tag;
  wire [NUM_CORES-1:0] ev_alloc_sharers;
  wire ev_alloc_dirty;
  wire ev_alloc_poison;
  wire ev_alloc_addr_valid;
  wire [LINE_ADDR_W-1:0] ev_alloc_addr;
  wire ev_alloc_maint;
  wire ev_alloc_drop;
  wire ev_alloc_nodata;
  wire ev_alloc_wake_valid;
  wire [TRK_W-1:0] ev_alloc_wake_index;
  wire ev_data_valid;
  wire [EV_W-1:0] ev_data_index;
  wire [LINE_BITS-1:0] ev_data_line;
  wire ev_data_bad;
  wire ev_dat_valid;
  wire ev_dat_ready;
  wire [DF_W-1:0] ev_dat_flit;
  wire ev_err_valid;
  wire [3:0] ev_err_cause;
  wire [LINE_ADDR_W-1:0] ev_err_addr;
  wire ev_poison_valid;
  wire ev_poison_ready;
  wire [LINE_ADDR_W-1:0] ev_poison_addr;
  // Read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [EVICT_ENTRIES-1:0] ev_busy;
  // verilator lint_on UNUSEDSIGNAL

  zl2_evict #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_evict (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .free_valid(ev_free_valid),
      .free_index(ev_free_index),
      .look_set(ev_look_set),
      .look_tag(ev_look_tag),
      .look_match(ev_look_match),
      .look_index(ev_look_index),
      .held_valid(ev_held_valid),
      .held_cpn(ev_held_cpn),
      .alloc_valid(ev_alloc_valid),
      .alloc_index(ev_alloc_index),
      .alloc_set(ev_alloc_set),
      .alloc_tag(ev_alloc_tag),
      .alloc_sharers(ev_alloc_sharers),
      .alloc_dirty(ev_alloc_dirty),
      .alloc_poison(ev_alloc_poison),
      .alloc_addr_valid(ev_alloc_addr_valid),
      .alloc_addr(ev_alloc_addr),
      .alloc_maint(ev_alloc_maint),
      .alloc_drop(ev_alloc_drop),
      .alloc_nodata(ev_alloc_nodata),
      .alloc_wake_valid(ev_alloc_wake_valid),
      .alloc_wake_index(ev_alloc_wake_index),
      .data_valid(ev_data_valid),
      .data_index(ev_data_index),
      .data_line(ev_data_line),
      .data_bad(ev_data_bad),
      .inv_valid(inv_valid),
      .inv_ready(inv_ready),
      .inv_cpn(inv_cpn),
      .inv_rsp_valid(inv_rsp_valid),
      .inv_rsp_page(inv_rsp_page),
      .inv_rsp_no_occupant(inv_rsp_no_occupant),
      .inv_rsp_error(inv_rsp_error),
      .snoop_credit(snoop_credit),
      .snoop_valid(ev_snoop_valid),
      .snoop_index(ev_snoop_index),
      .snoop_core(ev_snoop_core),
      .snoop_addr(ev_snoop_addr),
      .snoop_take(take_ev_snoop),
      .ack_valid(ev_ack_valid),
      .ack_index(ev_ack_index),
      .ack_core(ack_core),
      .sdat_valid(ev_sdat_valid),
      .sdat_index(ev_sdat_index),
      .sdat_core(dat_core),
      .sdat_beat(land_wr_beat),
      .sdat_data(dat_payload),
      .m_dat_valid(ev_dat_valid),
      .m_dat_ready(ev_dat_ready),
      .m_dat_flit(ev_dat_flit),
      .wr_ack_valid(wr_ack_valid),
      .wr_ack_bridge(wr_ack_bridge),
      .wr_ack_err(wr_ack_err),
      .maint_done_valid(maint_ev_valid),
      .maint_done_written(maint_ev_written),
      .maint_done_cause(maint_ev_cause),
      .wake_valid(trk_wake_valid),
      .wake_index(trk_wake_index),
      .wake_err(trk_wake_err),
      .m_err_valid(ev_err_valid),
      .m_err_cause(ev_err_cause),
      .m_err_addr(ev_err_addr),
      .poison_valid(ev_poison_valid),
      .poison_ready(ev_poison_ready),
      .poison_addr(ev_poison_addr),
      .release_now(evict_release),
      .busy(ev_busy),
      .lock_frame(lock_frame),
      .lock_busy(ev_frame_busy)
  );

  // Fill buffer
  wire fill_op_valid;
  wire [FILL_IDX_W-1:0] fill_op_index;
  wire fill_op_merged;
  wire [LINE_ADDR_W-1:0] fill_op_addr;
  wire [CPN_W-1:0] fill_op_cpn;
  wire [CORE_W-1:0] fill_op_core;
  wire [TXN_W-1:0] fill_op_txn;
  wire [REQ_KIND_W-1:0] fill_op_kind;
  wire fill_op_err;
  wire [TRK_W-1:0] fill_op_tracker;
  wire fill_op_more;
  wire fill_op_take;
  wire fill_res_valid;
  wire [FILL_IDX_W-1:0] fill_res_index;
  wire [1:0] fill_res_code;
  wire [TRK_W-1:0] fill_res_tracker;
  wire fill_rsp_valid;
  wire fill_rsp_ready;
  wire [CF_W-1:0] fill_rsp_flit;

  zl2_fill_buffer #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .hdr_valid(fill_hdr_valid),
      .hdr_index(fill_hdr_index),
      .hdr_addr(fill_hdr_addr),
      .hdr_cpn(fill_hdr_cpn),
      .hdr_core(dat_core),
      .hdr_txn(dat_txn),
      .hdr_aux(fill_hdr_aux),
      .land_valid(fill_land_valid),
      .land_index(fill_land_index),
      .op_valid(fill_op_valid),
      .op_index(fill_op_index),
      .op_merged(fill_op_merged),
      .op_addr(fill_op_addr),
      .op_cpn(fill_op_cpn),
      .op_core(fill_op_core),
      .op_txn(fill_op_txn),
      .op_kind(fill_op_kind),
      .op_err(fill_op_err),
      .op_tracker(fill_op_tracker),
      .op_more(fill_op_more),
      .op_take(fill_op_take),
      .res_valid(fill_res_valid),
      .res_index(fill_res_index),
      .res_code(fill_res_code),
      .res_tracker(fill_res_tracker),
      .handoff(trk_handoff),
      .m_rsp_valid(fill_rsp_valid),
      .m_rsp_ready(fill_rsp_ready),
      .m_rsp_flit(fill_rsp_flit)
  );

  // Pipeline
  wire fwd_push_valid;
  wire fwd_push_ready;
  wire [CF_W-1:0] fwd_push_flit;
  wire home_push_valid;
  wire home_push_ready;
  wire [CF_W-1:0] home_push_flit;
  wire rsp_push_valid;
  wire rsp_push_ready;
  wire [CF_W-1:0] rsp_push_flit;
  wire dat_push_valid;
  wire [DAT_ENTRY_W-1:0] dat_push_entry;
  wire [DAT_COUNT_W-1:0] dat_count;
  wire pipe_err_valid;
  wire [3:0] pipe_err_cause;
  wire [LINE_ADDR_W-1:0] pipe_err_addr;
  wire pipe_ecc_err_valid;
  wire [LINE_ADDR_W-1:0] pipe_ecc_err_addr;

  zl2_tagdir_pipe #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W),
      .WBUF_DEPTH(WBUF_DEPTH),
      .SLOT_W(SLOT_W),
      .LAND_W(LAND_W),
      .DAT_DEPTH(DAT_DEPTH)
  ) u_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .array_ready(array_ready),
      .slot_valid(slot_valid),
      .slot_index(slot_index),
      .slot_flit(slot_flit),
      .slot_take(slot_take),
      .res_slot_valid(res_slot_valid),
      .res_slot_index(res_slot_index),
      .res_slot_action(res_slot_action),
      .res_slot_wait(res_slot_wait),
      .trk_op_valid(trk_op_valid),
      .trk_op_index(trk_op_index),
      .trk_op_wbdata(trk_op_wbdata),
      .trk_op_way(trk_op_way),
      .trk_op_addr(trk_op_addr),
      .trk_op_cpn(trk_op_cpn),
      .trk_op_core(trk_op_core),
      .trk_op_txn(trk_op_txn),
      .trk_op_op(trk_op_op),
      .trk_op_grant(trk_op_grant),
      .trk_op_err(trk_op_err),
      .trk_op_dirty_data(trk_op_dirty_data),
      .trk_op_link_valid(trk_op_link_valid),
      .trk_op_link_fill(trk_op_link_fill),
      .trk_op_take(trk_op_take),
      .trk_look_set(trk_look_set),
      .trk_look_tag(trk_look_tag),
      .trk_look_match(trk_look_match),
      .trk_look_index(trk_look_index),
      .trk_look_miss_record(trk_look_miss_record),
      .trk_look_core(trk_look_core),
      .trk_look_txn(trk_look_txn),
      .trk_look_kind(trk_look_kind),
      .trk_busy_set(trk_busy_set),
      .trk_busy_tag(trk_busy_tag),
      .trk_look_lane(trk_look_lane),
      .trk_look_store(trk_look_store),
      .trk_take_valid(trk_take_valid),
      .trk_take_index(trk_take_index),
      .trk_store_free_valid(trk_store_free_valid),
      .trk_store_free_index(trk_store_free_index),
      .trk_cmd_store(trk_cmd_store),
      .trk_cmd_take(trk_cmd_take),
      .trk_busy_ways(trk_busy_ways),
      .trk_free_valid(trk_entry_open),
      .trk_free_index(trk_free_index),
      .trk_resv_valid(trk_resv_valid),
      .trk_resv_index(trk_resv_index),
      .trk_cmd_valid(trk_cmd_valid),
      .trk_cmd_index(trk_cmd_index),
      .trk_cmd_state(trk_cmd_state),
      .trk_cmd_set(trk_cmd_set),
      .trk_cmd_tag(trk_cmd_tag),
      .trk_cmd_way(trk_cmd_way),
      .trk_cmd_addr(trk_cmd_addr),
      .trk_cmd_cpn(trk_cmd_cpn),
      .trk_cmd_core(trk_cmd_core),
      .trk_cmd_txn(trk_cmd_txn),
      .trk_cmd_op(trk_cmd_op),
      .trk_cmd_grant(trk_cmd_grant),
      .trk_cmd_err(trk_cmd_err),
      .trk_cmd_snoop_mask(trk_cmd_snoop_mask),
      .trk_cmd_snoop_down(trk_cmd_snoop_down),
      .trk_cmd_link_valid(trk_cmd_link_valid),
      .trk_cmd_link_fill(trk_cmd_link_fill),
      .trk_retire(trk_retire),
      .ev_release(evict_release),
      .ev_look_set(ev_look_set),
      .ev_look_tag(ev_look_tag),
      .ev_look_match(ev_look_match),
      .ev_look_index(ev_look_index),
      .ev_held_valid(ev_held_valid),
      .ev_held_cpn(ev_held_cpn),
      .ev_free_valid(ev_free_valid),
      .ev_free_index(ev_free_index),
      .ev_alloc_valid(ev_alloc_valid),
      .ev_alloc_index(ev_alloc_index),
      .ev_alloc_set(ev_alloc_set),
      .ev_alloc_tag(ev_alloc_tag),
      .ev_alloc_sharers(ev_alloc_sharers),
      .ev_alloc_dirty(ev_alloc_dirty),
      .ev_alloc_poison(ev_alloc_poison),
      .ev_alloc_addr_valid(ev_alloc_addr_valid),
      .ev_alloc_addr(ev_alloc_addr),
      .ev_alloc_maint(ev_alloc_maint),
      .ev_alloc_drop(ev_alloc_drop),
      .ev_alloc_nodata(ev_alloc_nodata),
      .ev_alloc_wake_valid(ev_alloc_wake_valid),
      .ev_alloc_wake_index(ev_alloc_wake_index),
      .ev_data_valid(ev_data_valid),
      .ev_data_index(ev_data_index),
      .ev_data_line(ev_data_line),
      .ev_data_bad(ev_data_bad),
      .fill_op_valid(fill_op_valid),
      .fill_op_index(fill_op_index),
      .fill_op_merged(fill_op_merged),
      .fill_op_addr(fill_op_addr),
      .fill_op_cpn(fill_op_cpn),
      .fill_op_core(fill_op_core),
      .fill_op_txn(fill_op_txn),
      .fill_op_kind(fill_op_kind),
      .fill_op_err(fill_op_err),
      .fill_op_tracker(fill_op_tracker),
      .fill_op_more(fill_op_more),
      .fill_op_take(fill_op_take),
      .fill_res_valid(fill_res_valid),
      .fill_res_index(fill_res_index),
      .fill_res_code(fill_res_code),
      .fill_res_tracker(fill_res_tracker),
      .land_rd_valid(land_rd_valid),
      .land_rd_index(land_rd_index),
      .land_rd_line(land_rd_line),
      .tag_rd_valid(tag_rd_valid),
      .tag_rd_set(tag_rd_set),
      .tag_rd_word(tag_rd_word),
      .tag_wr_valid(tag_wr_valid),
      .tag_wr_set(tag_wr_set),
      .tag_wr_word(tag_wr_word),
      .tag_le_rd_valid(tag_le_rd_valid),
      .tag_le_rd_set(tag_le_rd_set),
      .tag_le_rd_word(tag_le_rd_word),
      .tag_le_wr_valid(tag_le_wr_valid),
      .tag_le_wr_set(tag_le_wr_set),
      .tag_le_wr_word(tag_le_wr_word),
      .wbuf_count(wbuf_count),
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
      .scrub_pending(scrub_pending),
      .fwd_push_valid(fwd_push_valid),
      .fwd_push_ready(fwd_push_ready),
      .fwd_push_flit(fwd_push_flit),
      .home_push_valid(home_push_valid),
      .home_push_ready(home_push_ready),
      .home_push_flit(home_push_flit),
      .rsp_push_valid(rsp_push_valid),
      .rsp_push_ready(rsp_push_ready),
      .rsp_push_flit(rsp_push_flit),
      .dat_push_valid(dat_push_valid),
      .dat_push_entry(dat_push_entry),
      .dat_count(dat_count),
      .event_local_hit(event_local_hit),
      .event_remote_hit(event_remote_hit),
      .event_miss(event_miss),
      .acc_valid(m_acc_valid),
      .acc_cpn(m_acc_cpn),
      .acc_core(m_acc_core),
      .acc_hit(m_acc_hit),
      .event_parity(event_parity),
      .quarantined(quarantined),
      .err_valid(pipe_err_valid),
      .err_cause(pipe_err_cause),
      .err_addr(pipe_err_addr),
      .ecc_err_valid(pipe_ecc_err_valid),
      .ecc_err_addr(pipe_ecc_err_addr),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .lock_busy(lock_busy_reg),
      .lock_records(lock_records_reg),
      .trk_reserved(trk_reserved),
      .ev_busy(ev_busy),
      .err_port_busy(ev_err_valid || err_busy),
      .park_valid(park_valid),
      .park_ready(park_ready),
      .park_flit(park_flit),
      .rsv_set(rsv_set),
      .rsv_ways(rsv_ways),
      .eop_valid(eop_valid),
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
      .eop_ready(eop_ready),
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
      .maint_valid(maint_valid),
      .maint_code(maint_code),
      .maint_found(maint_found),
      .maint_poisoned(maint_poisoned),
      .maint_cause(maint_cause),
      .maint_addr(maint_addr),
      .maint_cpn(maint_cpn),
      .maint_aux(maint_aux),
      .maint_way_valid(maint_way_valid),
      .maint_way_tag(maint_way_tag),
      .maint_occupant(maint_occupant),
      .maint_no_occupant(maint_no_occupant),
      .maint_lock_set(maint_lock_set),
      .maint_way_held(maint_way_held),
      .maint_set_locked(maint_set_locked),
      .maint_waiting(maint_waiting),
      .maint_kept(maint_kept)
  );

  // Lines of a locked frame still in flight, and its open records

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_busy_reg <= 2'b00;
      lock_records_reg <= {(2 * LOCK_RECORDS_W) {1'b0}};
    end else begin
      lock_busy_reg <= (trk_frame_busy | ev_frame_busy) & lock_valid;
      lock_records_reg <= trk_frame_records;
    end
  end

  assign lock_busy = lock_busy_reg;
  assign lock_records = lock_records_reg;
  assign store_empty = trk_store_empty;

  // Error port. Every event of a cycle is passed on, the first of them in
  // full and the others as a cause mask and a count, so two sources that
  // report in one cycle both reach the interrupt. A poisoned line from the
  // eviction buffer still waits for a cycle without another error in the
  // bank, so that its address is the one logged.
  localparam [3:0] ERR_CAUSE_ECC = 4'd0;
  localparam [3:0] ERR_CAUSE_POISON_REMOVED = 4'd5;

  function automatic [ERR_CAUSES-1:0] cause_bit;
    input valid;
    input [3:0] cause;
    begin
      cause_bit = (valid && cause < ERR_CAUSES) ? ({{(ERR_CAUSES - 1) {1'b0}}, 1'b1} << cause)
                                                : {ERR_CAUSES{1'b0}};
    end
  endfunction

  wire poison_event = ev_poison_valid && ev_poison_ready;

  assign ev_poison_ready = !pipe_err_valid && !pipe_ecc_err_valid && !ev_err_valid && !err_busy;
  assign m_err_valid = pipe_err_valid || pipe_ecc_err_valid || ev_err_valid || poison_event;
  assign m_err_cause = pipe_err_valid ? pipe_err_cause
      : pipe_ecc_err_valid ? ERR_CAUSE_ECC
      : ev_err_valid ? ev_err_cause : ERR_CAUSE_POISON_REMOVED;
  assign m_err_addr = pipe_err_valid ? pipe_err_addr
      : pipe_ecc_err_valid ? pipe_ecc_err_addr
      : ev_err_valid ? ev_err_addr : ev_poison_addr;
  wire [ERR_CAUSES-1:0] parity_bit = cause_bit(pipe_err_valid, pipe_err_cause);
  wire [ERR_CAUSES-1:0] ecc_bit = cause_bit(pipe_ecc_err_valid, ERR_CAUSE_ECC);
  wire [ERR_CAUSES-1:0] evict_bit = cause_bit(ev_err_valid, ev_err_cause);
  wire [ERR_CAUSES-1:0] poison_bit = cause_bit(poison_event, ERR_CAUSE_POISON_REMOVED);

  assign m_err_causes = parity_bit | ecc_bit | evict_bit | poison_bit;
  assign m_err_count = {2'd0, pipe_err_valid} + {2'd0, pipe_ecc_err_valid} + {2'd0, ev_err_valid}
      + {2'd0, poison_event};

  zl2_tagdir_egress #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .snp_credit_valid(snp_credit_valid),
      .snp_credit_clusters({snp_credit_cluster[1], snp_credit_cluster[0]}),
      .req_credit_valid(req_credit_valid),
      .req_credit_banks({req_credit_bank[1], req_credit_bank[0]}),
      .snoop_credit(snoop_credit),
      .trk_snoop_valid(trk_snoop_valid),
      .trk_snoop_index(trk_snoop_index),
      .trk_snoop_core(trk_snoop_core),
      .trk_snoop_down(trk_snoop_down),
      .trk_snoop_addr(trk_snoop_addr),
      .take_trk_snoop(take_trk_snoop),
      .ev_snoop_valid(ev_snoop_valid),
      .ev_snoop_index(ev_snoop_index),
      .ev_snoop_core(ev_snoop_core),
      .ev_snoop_addr(ev_snoop_addr),
      .take_ev_snoop(take_ev_snoop),
      .fwd_push_valid(fwd_push_valid),
      .fwd_push_ready(fwd_push_ready),
      .fwd_push_flit(fwd_push_flit),
      .home_push_valid(home_push_valid),
      .home_push_ready(home_push_ready),
      .home_push_flit(home_push_flit),
      .rsp_push_valid(rsp_push_valid),
      .rsp_push_ready(rsp_push_ready),
      .rsp_push_flit(rsp_push_flit),
      .fill_rsp_valid(fill_rsp_valid),
      .fill_rsp_ready(fill_rsp_ready),
      .fill_rsp_flit(fill_rsp_flit),
      .dat_push_valid(dat_push_valid),
      .dat_push_entry(dat_push_entry),
      .dat_count(dat_count),
      .ev_dat_valid(ev_dat_valid),
      .ev_dat_ready(ev_dat_ready),
      .ev_dat_flit(ev_dat_flit),
      .m_req_valid(m_req_valid),
      .m_req_ready(m_req_ready),
      .m_req_flit(m_req_flit),
      .m_home_valid(m_home_valid),
      .m_home_ready(m_home_ready),
      .m_home_flit(m_home_flit),
      .m_snp_valid(m_snp_valid),
      .m_snp_ready(m_snp_ready),
      .m_snp_flit(m_snp_flit),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_flit(m_rsp_flit),
      .m_dat_valid(m_dat_valid),
      .m_dat_ready(m_dat_ready),
      .m_dat_flit(m_dat_flit)
  );

endmodule
