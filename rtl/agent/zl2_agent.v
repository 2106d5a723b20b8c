// Agent of one two-core cluster. It translates each core request through the
// core's remap cache in the cycle the request is taken, injects it to the bank
// that holds the frame and tracks it until it completes, with per-bank REQ
// credits, read-data buffers and retry. It also delivers bank snoops to the
// cluster, turns TLB-fill hints into remap lookups, and applies map updates
// from the swap engines to both remap caches.
module zl2_agent #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    cluster_id,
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
    m_ring_req_valid,
    m_ring_req_ready,
    m_ring_req_flit,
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
    s_ring_data_flit
);

  `include "zl2_defs.vh"

  localparam PORTS = 2;
  localparam ENTRY_W = 5;
  localparam ID_W = 4;
  localparam BEAT_W = 256;
  localparam SNP_ID_W = 8;
  localparam TRACKER_W = 4;
  localparam LOOKUP_SLOTS = 4;
  localparam SLOT_W = 2;
  // Remap lookups use txn {1, slot}, which no request tag can match
  localparam TXN_LOOKUP_BIT = 7;
  localparam WIDE = BEATS_PER_LINE == 1;
  localparam MAP_W = EP_W + CORE_W + TXN_W + LINE_ADDR_W + CPN_W;
  localparam MAP_DEPTH = 8;
  localparam integer LAST_LOW_STOP_I = NUM_CLUSTERS / 2;
  localparam [STOP_W-1:0] LAST_LOW_STOP = LAST_LOW_STOP_I[STOP_W-1:0];

  input clk;
  input rst_n;
  input [CLUSTER_W-1:0] cluster_id;
  input init_done;

  // Requests
  input s_req_valid;
  output s_req_ready;
  input s_req_core;
  input [1:0] s_req_op;
  input [ID_W-1:0] s_req_id;
  /* verilator lint_off UNUSEDSIGNAL */
  // The line offset of a request address is ignored
  input [PA_W-1:0] s_req_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Responses
  output m_rsp_valid;
  input m_rsp_ready;
  output m_rsp_core;
  output [ID_W-1:0] m_rsp_id;
  output [1:0] m_rsp_op;
  output m_rsp_err;

  // Read data
  output m_rdat_valid;
  input m_rdat_ready;
  output m_rdat_core;
  output [ID_W-1:0] m_rdat_id;
  output [STATE_W-1:0] m_rdat_state;
  output m_rdat_beat;
  output m_rdat_last;
  output m_rdat_err;
  output [BEAT_W-1:0] m_rdat_data;

  // Snoops
  output m_snp_valid;
  input m_snp_ready;
  output m_snp_core;
  output m_snp_op;
  output [SNP_ID_W-1:0] m_snp_id;
  output [PA_W-1:0] m_snp_addr;

  // Snoop answers
  input s_srsp_valid;
  output s_srsp_ready;
  input s_srsp_core;
  input [SNP_ID_W-1:0] s_srsp_id;

  // Write data
  input s_wdat_valid;
  output s_wdat_ready;
  input s_wdat_core;
  input s_wdat_kind;
  input [SNP_ID_W-1:0] s_wdat_id;
  input s_wdat_beat;
  input s_wdat_last;
  input [BEAT_W-1:0] s_wdat_data;

  // TLB-fill hints
  input s_hint_valid;
  output s_hint_ready;
  input s_hint_core;
  input [PAGE_W-1:0] s_hint_page;

  // Ring injection
  output m_ring_req_valid;
  input m_ring_req_ready;
  output [CF_W-1:0] m_ring_req_flit;
  output m_ring_rsp_valid;
  input m_ring_rsp_ready;
  output [CF_W-1:0] m_ring_rsp_flit;
  output m_ring_dat_valid;
  input m_ring_dat_ready;
  output [DF_W-1:0] m_ring_dat_flit;
  output m_ring_mig_valid;
  input m_ring_mig_ready;
  output [DF_W-1:0] m_ring_mig_flit;

  // Ring ejection
  input [PORTS-1:0] s_ring_ctrl_valid;
  input [PORTS*CF_W-1:0] s_ring_ctrl_flit;
  input [PORTS-1:0] s_ring_data_valid;
  input [PORTS*DF_W-1:0] s_ring_data_flit;

  wire [STOP_W-1:0] cluster_num = widen_cluster(cluster_id);
  wire [CORE_W-1:0] core_base = {cluster_num[CORE_W-2:0], 1'b0};
  wire [EP_W-1:0] agent_endpoint = agent_ep(cluster_num);

  // Cluster-side readies stay low in reset even if init_done is still high
  wire ports_open = init_done && rst_n;

  // Bank behind a bank endpoint
  /* verilator lint_off UNUSEDSIGNAL */
  // The top bits of the cluster number are zero in every build
  function automatic [BANK_W-1:0] endpoint_bank;
    input [EP_W-1:0] endpoint;
    reg [STOP_W-1:0] stop;
    reg [STOP_W-1:0] cluster;
    begin
      stop = endpoint[EP_W-1:PORT_W];
      if (stop <= LAST_LOW_STOP) cluster = stop - 4'd1;
      else cluster = stop - 4'd2;
      endpoint_bank = {cluster[BANK_W-2:0], endpoint[PORT_W-1:0] == PORT_BANK_ODD};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Control ejection decode
  wire [PORTS-1:0] credit_valid;
  wire [PORTS*BANK_W-1:0] credit_bank;
  wire [PORTS-1:0] event_valid;
  wire [PORTS*OP_W-1:0] event_op;
  wire [PORTS*ENTRY_W-1:0] event_entry;
  wire [PORTS*EP_W-1:0] event_src;
  wire [PORTS-1:0] event_err;
  wire [PORTS-1:0] fill_valid;
  wire [PORTS*SLOT_W-1:0] fill_slot;
  wire [PORTS*CPN_W-1:0] fill_cpn;
  wire [PORTS*PAGE_W-1:0] fill_page;
  wire [PORTS-1:0] refuse_valid;
  wire [PORTS*SLOT_W-1:0] refuse_slot;
  wire [PORTS-1:0] snoop_valid;
  wire [PORTS*BANK_W-1:0] snoop_bank;
  wire [PORTS-1:0] snoop_op;
  wire [PORTS*CORE_W-1:0] snoop_core;
  wire [PORTS*TXN_W-1:0] snoop_txn;
  wire [PORTS*LINE_ADDR_W-1:0] snoop_addr;
  wire [PORTS*CPN_W-1:0] snoop_cpn;
  wire [PORTS-1:0] ctrl_unexpected;

  // Data ejection decode
  wire [PORTS-1:0] rdata_valid;
  wire [PORTS*ENTRY_W-1:0] rdata_entry;
  wire [PORTS*EP_W-1:0] rdata_src;
  wire [PORTS-1:0] rdata_beat;
  wire [PORTS*STATE_W-1:0] rdata_state;
  wire [PORTS-1:0] rdata_err;
  wire [PORTS*RING_DATA_W-1:0] rdata_payload;
  wire [PORTS-1:0] map_valid;
  wire [PORTS*MAP_W-1:0] map_fields;
  wire [PORTS-1:0] data_unexpected;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_eject
      wire [CF_W-1:0] ctrl = s_ring_ctrl_flit[port*CF_W+:CF_W];
      wire [OP_W-1:0] ctrl_op = ctrl[CF_OP_LSB+:OP_W];
      wire [EP_W-1:0] ctrl_src = ctrl[CF_SRC_LSB+:EP_W];
      wire [CORE_W-1:0] ctrl_core = ctrl[CF_CORE_LSB+:CORE_W];
      wire [TXN_W-1:0] ctrl_txn = ctrl[CF_TXN_LSB+:TXN_W];
      wire [LINE_ADDR_W-1:0] ctrl_addr = ctrl[CF_ADDR_LSB+:LINE_ADDR_W];
      wire [CPN_W-1:0] ctrl_cpn = ctrl[CF_CPN_LSB+:CPN_W];
      wire [CTRL_AUX_W-1:0] ctrl_aux = ctrl[CF_AUX_LSB+:CTRL_AUX_W];
      wire [EP_W-1:0] ctrl_dst = ctrl[CF_DST_LSB+:EP_W];
      wire [CTRL_LANE_W-1:0] ctrl_lane = ctrl[CF_LANE_LSB+:CTRL_LANE_W];
      wire ctrl_lookup = ctrl_txn[TXN_LOOKUP_BIT];
      wire ctrl_on = s_ring_ctrl_valid[port];

      wire is_credit = ctrl_op == OP_CREDIT && ctrl_aux[CREDIT_CLASS_W-1:0] == CREDIT_REQ;
      wire is_answer = ctrl_op == OP_GRANT || ctrl_op == OP_WB_GO || ctrl_op == OP_WB_ACK ||
          (ctrl_op == OP_RETRY && !ctrl_lookup);
      wire is_fill = ctrl_op == OP_REMAP_FILL;
      wire is_refuse = ctrl_op == OP_RETRY && ctrl_lookup;
      wire is_snoop = ctrl_op == OP_SNP_INV || ctrl_op == OP_SNP_DOWN;

      assign credit_valid[port] = ctrl_on && is_credit;
      assign credit_bank[port*BANK_W+:BANK_W] = endpoint_bank(ctrl_src);
      assign event_valid[port] = ctrl_on && is_answer;
      assign event_op[port*OP_W+:OP_W] = ctrl_op;
      assign event_entry[port*ENTRY_W+:ENTRY_W] = {ctrl_core[0], ctrl_txn[ID_W-1:0]};
      assign event_src[port*EP_W+:EP_W] = ctrl_src;
      assign event_err[port] = ctrl_aux[AUX_ERR_BIT];
      assign fill_valid[port] = ctrl_on && is_fill;
      assign fill_slot[port*SLOT_W+:SLOT_W] = ctrl_txn[SLOT_W-1:0];
      assign fill_cpn[port*CPN_W+:CPN_W] = ctrl_cpn;
      assign fill_page[port*PAGE_W+:PAGE_W] = ctrl_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W];
      assign refuse_valid[port] = ctrl_on && is_refuse;
      assign refuse_slot[port*SLOT_W+:SLOT_W] = ctrl_txn[SLOT_W-1:0];
      assign snoop_valid[port] = ctrl_on && is_snoop;
      assign snoop_bank[port*BANK_W+:BANK_W] = endpoint_bank(ctrl_src);
      assign snoop_op[port] = ctrl_op == OP_SNP_DOWN;
      assign snoop_core[port*CORE_W+:CORE_W] = ctrl_core;
      assign snoop_txn[port*TXN_W+:TXN_W] = ctrl_txn;
      assign snoop_addr[port*LINE_ADDR_W+:LINE_ADDR_W] = ctrl_addr;
      assign snoop_cpn[port*CPN_W+:CPN_W] = ctrl_cpn;
      assign ctrl_unexpected[port] = ctrl_on &&
          (!(is_credit || is_answer || is_fill || is_refuse || is_snoop) ||
          ctrl_dst != agent_endpoint || ctrl_lane != (is_snoop ? LANE_SNP : LANE_RSP) ||
          (!is_credit && ctrl_core[CORE_W-1:1] != core_base[CORE_W-1:1]));

      wire [DF_W-1:0] data = s_ring_data_flit[port*DF_W+:DF_W];
      wire data_lane = data[RING_DATA_W+DH_LANE_LSB];
      wire [EP_W-1:0] data_dst = data[RING_DATA_W+DH_DST_LSB+:EP_W];
      wire [OP_W-1:0] data_op = data[RING_DATA_W+DH_OP_LSB+:OP_W];
      wire [EP_W-1:0] data_src = data[RING_DATA_W+DH_SRC_LSB+:EP_W];
      wire [CORE_W-1:0] data_core = data[RING_DATA_W+DH_CORE_LSB+:CORE_W];
      wire [TXN_W-1:0] data_txn = data[RING_DATA_W+DH_TXN_LSB+:TXN_W];
      wire [LINE_ADDR_W-1:0] data_addr = data[RING_DATA_W+DH_ADDR_LSB+:LINE_ADDR_W];
      wire [CPN_W-1:0] data_cpn = data[RING_DATA_W+DH_CPN_LSB+:CPN_W];
      wire [DATA_AUX_W-1:0] data_aux = data[RING_DATA_W+DH_AUX_LSB+:DATA_AUX_W];
      wire data_on = s_ring_data_valid[port];
      wire is_read_data = data_lane == LANE_DAT && data_op == OP_RD_DATA;
      wire is_map_update = data_lane == LANE_MIG && data_op == OP_MAP_UPDATE;

      assign rdata_valid[port] = data_on && is_read_data;
      assign rdata_entry[port*ENTRY_W+:ENTRY_W] = {data_core[0], data_txn[ID_W-1:0]};
      assign rdata_src[port*EP_W+:EP_W] = data_src;
      assign rdata_beat[port] = data[RING_DATA_W+DH_BEAT_LSB];
      assign rdata_state[port*STATE_W+:STATE_W] = data_aux[AUX_STATE_LSB+:STATE_W];
      assign rdata_err[port] = data_aux[AUX_ERR_BIT];
      assign rdata_payload[port*RING_DATA_W+:RING_DATA_W] = data[RING_DATA_W-1:0];
      assign map_valid[port] = data_on && is_map_update;
      assign map_fields[port*MAP_W+:MAP_W] = {data_src, data_core, data_txn, data_addr, data_cpn};
      assign data_unexpected[port] = data_on && (!(is_read_data || is_map_update) ||
          data_dst != agent_endpoint ||
          (is_read_data && data_core[CORE_W-1:1] != core_base[CORE_W-1:1]));
    end
  endgenerate

  // Remap caches
  wire [CPN_W-1:0] request_cpn;
  wire relookup_valid;
  wire relookup_core;
  wire [PAGE_W-1:0] relookup_page;
  wire second_hit;
  wire [CPN_W-1:0] second_cpn;
  wire install_valid;
  wire install_core;
  wire [PAGE_W-1:0] install_page;
  wire [CPN_W-1:0] install_cpn;
  wire update_valid;
  wire update_select;
  wire retry_holds_install;
  wire [PAGE_W-1:0] update_page;
  wire [CPN_W-1:0] update_cpn;

  // Remap probe ports. The request reads both caches through a port of its
  // own. A retry, a write and a hint, in that order, use the second port in
  // the yield cycle, which follows any cycle in which one of them waits, and
  // requests are held off then so that none reads a mapping being written.
  // The yield repeats while one still waits and no request does.
  reg yield_reg;
  wire install_pending;
  wire relookup_ready;
  wire map_pending;

  assign relookup_ready = yield_reg;
  assign retry_holds_install = relookup_valid && relookup_core == install_core;

  // Hints are registered before they probe, so that the probe, the remap
  // cache and the retry path behind it start from a flop rather than the
  // cluster port. A hint then waits there for its yield cycle.
  reg hint_valid_reg;
  reg hint_core_reg;
  reg [PAGE_W-1:0] hint_page_reg;

  wire hint_port_free = yield_reg && !relookup_valid && !update_select && !install_pending;
  wire hint_take = hint_valid_reg && hint_port_free;

  assign s_hint_ready = ports_open && (!hint_valid_reg || hint_take);

  always @(posedge clk) begin
    if (!rst_n) begin
      hint_valid_reg <= 1'b0;
    end else if (s_hint_valid && s_hint_ready) begin
      hint_valid_reg <= 1'b1;
    end else if (hint_take) begin
      hint_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_hint_valid && s_hint_ready) begin
      hint_core_reg <= s_hint_core;
      hint_page_reg <= s_hint_page;
    end
  end

  wire port_blocked = (relookup_valid && !relookup_ready) || (map_pending && !update_valid) ||
      (install_pending && !install_valid) || (hint_valid_reg && !hint_take);

  always @(posedge clk) begin
    if (!rst_n) begin
      yield_reg <= 1'b0;
    end else begin
      yield_reg <= port_blocked && (!yield_reg || !s_req_valid);
    end
  end

  zl2_agent_remap #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_remap (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_core(s_req_core),
      .lookup_page(s_req_addr[PA_W-1:PAGE_OFFSET_W]),
      .lookup_cpn(request_cpn),
      .second_core(relookup_valid ? relookup_core : hint_core_reg),
      .second_page(relookup_valid ? relookup_page : hint_page_reg),
      .second_hit(second_hit),
      .second_cpn(second_cpn),
      .install_valid(install_valid),
      .install_probe(install_pending && !retry_holds_install),
      .install_core(install_core),
      .install_page(install_page),
      .install_cpn(install_cpn),
      .update_valid(update_valid),
      .update_select(update_select),
      .update_page(update_page),
      .update_cpn(update_cpn)
  );

  // Remap lookups
  wire [LOOKUP_SLOTS-1:0] lookup_pending;
  wire [LOOKUP_SLOTS*PAGE_W-1:0] lookup_page;
  wire [LOOKUP_SLOTS-1:0] lookup_core;
  wire [LOOKUP_SLOTS-1:0] lookup_issued;
  wire [PORTS-1:0] fill_unexpected;

  zl2_agent_lookup #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .LOOKUP_SLOTS(LOOKUP_SLOTS)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .hint_valid(hint_take),
      .hint_core(hint_core_reg),
      .hint_page(hint_page_reg),
      .hint_hit(second_hit),
      .pending(lookup_pending),
      .pending_page(lookup_page),
      .pending_core(lookup_core),
      .issued(lookup_issued),
      .fill_valid(fill_valid),
      .fill_slot(fill_slot),
      .fill_cpn(fill_cpn),
      .fill_page(fill_page),
      .refuse_valid(refuse_valid),
      .refuse_slot(refuse_slot),
      .update_valid(update_valid),
      .update_page(update_page),
      .install_hold(!yield_reg || update_select || retry_holds_install),
      .install_pending(install_pending),
      .install_valid(install_valid),
      .install_core(install_core),
      .install_page(install_page),
      .install_cpn(install_cpn),
      .fill_unexpected(fill_unexpected)
  );

  // Outstanding requests
  wire data_done;
  wire [ENTRY_W-1:0] data_done_entry;
  wire [EP_W-1:0] writeback_dst;
  wire [LINE_ADDR_W-1:0] writeback_addr;
  wire [CPN_W-1:0] writeback_cpn;
  wire writeback_done;
  wire ack_valid;
  wire ack_take;
  wire [CF_W-1:0] ack_flit;
  wire allocate_valid;
  wire [ENTRY_W-1:0] allocate_entry;
  wire [PORTS-1:0] answer_unexpected;
  wire [PORTS-1:0] read_unexpected;
  wire writeback_unexpected;
  wire credit_overflow;

  zl2_agent_table #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .LOOKUP_SLOTS(LOOKUP_SLOTS)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .cluster_id(cluster_id),
      .init_done(ports_open),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_core(s_req_core),
      .s_req_op(s_req_op),
      .s_req_id(s_req_id),
      .request_line(s_req_addr[PA_W-1:LINE_OFFSET_W]),
      .request_cpn(request_cpn),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_core(m_rsp_core),
      .m_rsp_id(m_rsp_id),
      .m_rsp_op(m_rsp_op),
      .m_rsp_err(m_rsp_err),
      .event_valid(event_valid),
      .event_op(event_op),
      .event_entry(event_entry),
      .event_src(event_src),
      .event_err(event_err),
      .data_valid(rdata_valid),
      .data_entry(rdata_entry),
      .data_src(rdata_src),
      .data_done(data_done),
      .data_done_entry(data_done_entry),
      .writeback_entry({s_wdat_core, s_wdat_id[ID_W-1:0]}),
      .writeback_dst(writeback_dst),
      .writeback_addr(writeback_addr),
      .writeback_cpn(writeback_cpn),
      .writeback_done(writeback_done),
      .request_hold(yield_reg),
      .relookup_valid(relookup_valid),
      .relookup_ready(relookup_ready),
      .relookup_core(relookup_core),
      .relookup_page(relookup_page),
      .relookup_cpn(second_cpn),
      .lookup_pending(lookup_pending),
      .lookup_page(lookup_page),
      .lookup_core(lookup_core),
      .lookup_issued(lookup_issued),
      .credit_valid(credit_valid),
      .credit_bank(credit_bank),
      .m_ring_req_valid(m_ring_req_valid),
      .m_ring_req_ready(m_ring_req_ready),
      .m_ring_req_flit(m_ring_req_flit),
      .ack_valid(ack_valid),
      .ack_take(ack_take),
      .ack_flit(ack_flit),
      .allocate_valid(allocate_valid),
      .allocate_entry(allocate_entry),
      .event_unexpected(answer_unexpected),
      .data_unexpected(read_unexpected),
      .writeback_unexpected(writeback_unexpected),
      .credit_overflow(credit_overflow)
  );

  // Read data
  wire [PORTS-1:0] beat_unexpected;
  wire buffer_overflow;

  zl2_agent_rdata #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_rdata (
      .clk(clk),
      .rst_n(rst_n),
      .allocate_valid(allocate_valid),
      .allocate_entry(allocate_entry),
      .flit_valid(rdata_valid),
      .flit_entry(rdata_entry),
      .flit_beat(rdata_beat),
      .flit_state(rdata_state),
      .flit_err(rdata_err),
      .flit_payload(rdata_payload),
      .m_rdat_valid(m_rdat_valid),
      .m_rdat_ready(m_rdat_ready),
      .m_rdat_core(m_rdat_core),
      .m_rdat_id(m_rdat_id),
      .m_rdat_state(m_rdat_state),
      .m_rdat_beat(m_rdat_beat),
      .m_rdat_last(m_rdat_last),
      .m_rdat_err(m_rdat_err),
      .m_rdat_data(m_rdat_data),
      .done_valid(data_done),
      .done_entry(data_done_entry),
      .beat_unexpected(beat_unexpected),
      .buffer_overflow(buffer_overflow)
  );

  // Snoops
  wire [EP_W-1:0] snoop_data_dst;
  wire [CORE_W-1:0] snoop_data_core;
  wire [TXN_W-1:0] snoop_data_txn;
  wire [LINE_ADDR_W-1:0] snoop_data_addr;
  wire [CPN_W-1:0] snoop_data_cpn;
  wire snoop_data_done;
  wire snoop_offer_valid;
  wire snoop_offer_take;
  wire [CF_W-1:0] snoop_offer_flit;
  wire slot_overflow;
  wire snoop_answer_unexpected;

  zl2_agent_snoop #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_snoop (
      .clk(clk),
      .rst_n(rst_n),
      .cluster_id(cluster_id),
      .init_done(ports_open),
      .snoop_valid(snoop_valid),
      .snoop_bank(snoop_bank),
      .snoop_op(snoop_op),
      .snoop_core(snoop_core),
      .snoop_txn(snoop_txn),
      .snoop_addr(snoop_addr),
      .snoop_cpn(snoop_cpn),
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
      .data_tracker(s_wdat_id[TRACKER_W-1:0]),
      .data_dst(snoop_data_dst),
      .data_core(snoop_data_core),
      .data_txn(snoop_data_txn),
      .data_addr(snoop_data_addr),
      .data_cpn(snoop_data_cpn),
      .data_done(snoop_data_done),
      .offer_valid(snoop_offer_valid),
      .offer_take(snoop_offer_take),
      .offer_flit(snoop_offer_flit),
      .slot_overflow(slot_overflow),
      .answer_unexpected(snoop_answer_unexpected)
  );

  // RSP injection, alternating between completion acks and snoop traffic
  reg rsp_valid_reg;
  reg [CF_W-1:0] rsp_flit_reg;
  reg rsp_turn_reg;
  wire rsp_free = !rsp_valid_reg || m_ring_rsp_ready;
  wire rsp_pick_snoop = snoop_offer_valid && (!ack_valid || rsp_turn_reg);

  assign ack_take = rsp_free && ack_valid && !rsp_pick_snoop;
  assign snoop_offer_take = rsp_free && rsp_pick_snoop;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_turn_reg  <= 1'b0;
    end else begin
      if (ack_take || snoop_offer_take) begin
        rsp_valid_reg <= 1'b1;
        rsp_turn_reg  <= !rsp_pick_snoop;
      end else if (m_ring_rsp_ready) begin
        rsp_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ack_take || snoop_offer_take) begin
      rsp_flit_reg <= rsp_pick_snoop ? snoop_offer_flit : ack_flit;
    end
  end

  assign m_ring_rsp_valid = rsp_valid_reg;
  assign m_ring_rsp_flit  = rsp_flit_reg;

  // Write data to the DAT lane. A 512-bit flit waits for both beats. The
  // flit goes straight to the stop, whose injection queue gives a ready
  // that depends on that queue alone.
  wire wdat_take = s_wdat_valid && s_wdat_ready;
  wire [RING_DATA_W-1:0] wdat_payload;

  assign s_wdat_ready = ports_open && m_ring_dat_ready;
  assign writeback_done = wdat_take && s_wdat_last && !s_wdat_kind;
  assign snoop_data_done = wdat_take && s_wdat_last && s_wdat_kind;

  generate
    if (WIDE) begin : g_wide_payload
      reg [BEAT_W-1:0] first_beat_reg;

      always @(posedge clk) begin
        if (wdat_take && !s_wdat_last) begin
          first_beat_reg <= s_wdat_data;
        end
      end

      assign wdat_payload = s_wdat_beat ? {s_wdat_data, first_beat_reg} : {first_beat_reg, s_wdat_data};
    end else begin : g_beat_payload
      assign wdat_payload = s_wdat_data;
    end
  endgenerate

  localparam WDAT_HEADER_W = EP_W + OP_W + CORE_W + TXN_W + LINE_ADDR_W + CPN_W;

  wire [WDAT_HEADER_W-1:0] wdat_header_read = {
    s_wdat_kind ? snoop_data_dst : writeback_dst,
    s_wdat_kind ? OP_SNP_DATA : OP_WB_DATA,
    s_wdat_kind ? snoop_data_core : (core_base | {{(CORE_W - 1) {1'b0}}, s_wdat_core}),
    s_wdat_kind ? snoop_data_txn : {4'd0, s_wdat_id[ID_W-1:0]},
    s_wdat_kind ? snoop_data_addr : writeback_addr,
    s_wdat_kind ? snoop_data_cpn : writeback_cpn
  };
  wire [WDAT_HEADER_W-1:0] wdat_header;

  // A 512-bit flit takes its header from a register loaded with the first
  // beat, so the table reads by s_wdat_id end in a flop and not on the ring.
  // The second beat carries the same owner, which the bound checker asserts.
  generate
    if (WIDE) begin : g_wide_header
      reg [WDAT_HEADER_W-1:0] header_reg;

      always @(posedge clk) begin
        if (wdat_take && !s_wdat_last) begin
          header_reg <= wdat_header_read;
        end
      end

      assign wdat_header = header_reg;
    end else begin : g_beat_header
      assign wdat_header = wdat_header_read;
    end
  endgenerate

  wire [DF_W-1:0] wdat_flit = {
    LANE_DAT,
    wdat_header[WDAT_HEADER_W-1-:EP_W],
    agent_endpoint,
    wdat_header[WDAT_HEADER_W-EP_W-1:0],
    WIDE ? 1'b0 : s_wdat_beat,
    {DATA_AUX_W{1'b0}},
    wdat_payload
  };


  assign m_ring_dat_valid = ports_open && s_wdat_valid && (!WIDE || s_wdat_last);
  assign m_ring_dat_flit  = wdat_flit;

  // Map updates, one queue per ejection port. An update carries one mapping,
  // the page in addr and its new frame in cpn, and leaves aux unused. A swap
  // sends one update for each page it moves, and at most four swaps run.
  wire [PORTS-1:0] map_ready;
  wire [PORTS-1:0] map_head_valid;
  wire [PORTS*MAP_W-1:0] map_head;
  wire [PORTS-1:0] map_pop;
  wire map_overflow = |(map_valid & ~map_ready);

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_map
      zl2_fifo #(
          .WIDTH(MAP_W),
          .DEPTH(MAP_DEPTH)
      ) u_map_queue (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(map_valid[port]),
          .s_ready(map_ready[port]),
          .s_data(map_fields[port*MAP_W+:MAP_W]),
          .m_valid(map_head_valid[port]),
          .m_ready(map_pop[port]),
          .m_data(map_head[port*MAP_W+:MAP_W]),
          /* verilator lint_off PINCONNECTEMPTY */
          .count()
          /* verilator lint_on PINCONNECTEMPTY */
      );
    end
  endgenerate

  reg mig_valid_reg;
  reg [DF_W-1:0] mig_flit_reg;
  reg map_turn_reg;
  wire mig_free = !mig_valid_reg || m_ring_mig_ready;

  assign map_pending = mig_free && |map_head_valid;
  wire map_pick = map_head_valid[1] && (!map_head_valid[0] || map_turn_reg);
  wire [MAP_W-1:0] map_apply = map_pick ? map_head[MAP_W+:MAP_W] : map_head[0+:MAP_W];
  wire [EP_W-1:0] map_src = map_apply[MAP_W-1-:EP_W];
  wire [CORE_W-1:0] map_core = map_apply[CPN_W+LINE_ADDR_W+TXN_W+:CORE_W];
  wire [TXN_W-1:0] map_txn = map_apply[CPN_W+LINE_ADDR_W+:TXN_W];
  wire [LINE_ADDR_W-1:0] map_addr = map_apply[CPN_W+:LINE_ADDR_W];
  wire [CPN_W-1:0] map_cpn = map_apply[0+:CPN_W];

  // The map update takes the probe ports whenever it is at the head in a
  // yield cycle, and writes only when the MIG lane is free. The probe page
  // therefore never depends on m_ring_mig_ready.
  assign update_select = |map_head_valid && yield_reg && !relookup_valid;
  assign update_valid = update_select && mig_free;
  assign update_page = map_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W];
  assign update_cpn = map_cpn;
  assign map_pop[0] = update_valid && !map_pick;
  assign map_pop[1] = update_valid && map_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      mig_valid_reg <= 1'b0;
      map_turn_reg  <= 1'b0;
    end else begin
      if (update_valid) begin
        mig_valid_reg <= 1'b1;
        map_turn_reg  <= !map_pick;
      end else if (m_ring_mig_ready) begin
        mig_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (update_valid) begin
      mig_flit_reg <= {
        LANE_MIG,
        map_src,
        agent_endpoint,
        OP_MAP_ACK,
        map_core,
        map_txn,
        map_addr,
        map_cpn,
        1'b0,
        {DATA_AUX_W{1'b0}},
        {RING_DATA_W{1'b0}}
      };
    end
  end

  assign m_ring_mig_valid = mig_valid_reg;
  assign m_ring_mig_flit  = mig_flit_reg;

  // Collected for the bound checker, which is their only reader
  wire wdat_unexpected = wdat_take && s_wdat_id[SNP_ID_W-1:TRACKER_W] != {(SNP_ID_W - TRACKER_W) {1'b0}};

  /* verilator lint_off UNUSEDSIGNAL */
  wire protocol_unexpected = |ctrl_unexpected || |data_unexpected || |answer_unexpected ||
      |read_unexpected || writeback_unexpected || |fill_unexpected || |beat_unexpected ||
      snoop_answer_unexpected || wdat_unexpected;
  wire storage_overflow = credit_overflow || slot_overflow || buffer_overflow || map_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
