// Two line movers whose migration lanes meet through a fixed-latency link.
module zl2_mig_xfer_tb #(
    parameter NUM_BANKS = 4,
    parameter BANK_BYTES = 65536,
    parameter RING_DATA_W = 256,
    parameter REMAP_ENTRIES = 128,
    parameter BANK_A = 0,
    parameter BANK_B = 3,
    parameter LINK_DELAY = 3
) (
    clk,
    rst_n,
    a_xf_cmd_valid,
    a_xf_cmd_op,
    a_xf_cmd_frame,
    a_xf_cmd_partner_frame,
    a_xf_cmd_partner_ep,
    a_xf_cmd_page_out,
    a_xf_cmd_page_in,
    a_xf_cmd_vector,
    a_xf_cmd_count,
    a_xf_cmd_empty,
    a_link_ready,
    a_eop_ready,
    a_eop_rsp_valid,
    a_eop_rsp_kind,
    a_eop_rsp_id,
    a_eop_rsp_retry,
    a_eop_rsp_ok,
    a_eop_rsp_present,
    a_eop_rsp_way,
    a_eop_rsp_sharers,
    a_eop_rsp_owner,
    a_eop_rsp_dirty,
    a_eop_rsp_poison,
    a_eop_rsp_uncorrectable,
    a_eop_rsp_quarantined,
    a_eop_rsp_record_valid,
    a_eop_rsp_record_kind,
    a_eop_rsp_record_core,
    a_eop_rsp_record_txn,
    a_eop_rsp_line,
    a_eop_rsp_flit,
    a_eop2_ready,
    a_eop2_rsp_valid,
    a_eop2_rsp_kind,
    a_eop2_rsp_id,
    a_eop2_rsp_retry,
    a_eop2_rsp_ok,
    a_eop2_rsp_way,
    a_eop2_rsp_quarantined,
    a_lock_busy,
    a_lock_records,
    a_store_empty,
    a_park_valid,
    a_park_flit,
    a_rsv_set,
    a_xf_cmd_ready,
    a_xf_done_valid,
    a_xf_done_ok,
    a_xf_done_vector,
    a_xf_done_count,
    a_xf_drained,
    a_eop_valid,
    a_eop_kind,
    a_eop_id,
    a_eop_set,
    a_eop_tag,
    a_eop_way,
    a_eop_addr,
    a_eop_install_addr,
    a_eop_cpn,
    a_eop_sharers,
    a_eop_owner,
    a_eop_dirty,
    a_eop_poison,
    a_eop_record_valid,
    a_eop_record_kind,
    a_eop_record_core,
    a_eop_record_txn,
    a_eop_line_valid,
    a_eop_line,
    a_eop_flit,
    a_eop2_valid,
    a_eop2_id,
    a_eop2_set,
    a_eop2_way,
    a_eop2_addr,
    a_eop2_cpn,
    a_eop2_sharers,
    a_eop2_owner,
    a_eop2_dirty,
    a_eop2_poison,
    a_eop2_record_valid,
    a_eop2_record_kind,
    a_eop2_record_core,
    a_eop2_record_txn,
    a_eop2_line_valid,
    a_eop2_line,
    a_lock_valid,
    a_lock_frame,
    a_park_ready,
    a_rsv_ways,
    a_probe_set,
    a_probe_way,
    a_probe_reserved,
    a_link_valid,
    b_xf_cmd_valid,
    b_xf_cmd_op,
    b_xf_cmd_frame,
    b_xf_cmd_partner_frame,
    b_xf_cmd_partner_ep,
    b_xf_cmd_page_out,
    b_xf_cmd_page_in,
    b_xf_cmd_vector,
    b_xf_cmd_count,
    b_xf_cmd_empty,
    b_link_ready,
    b_eop_ready,
    b_eop_rsp_valid,
    b_eop_rsp_kind,
    b_eop_rsp_id,
    b_eop_rsp_retry,
    b_eop_rsp_ok,
    b_eop_rsp_present,
    b_eop_rsp_way,
    b_eop_rsp_sharers,
    b_eop_rsp_owner,
    b_eop_rsp_dirty,
    b_eop_rsp_poison,
    b_eop_rsp_uncorrectable,
    b_eop_rsp_quarantined,
    b_eop_rsp_record_valid,
    b_eop_rsp_record_kind,
    b_eop_rsp_record_core,
    b_eop_rsp_record_txn,
    b_eop_rsp_line,
    b_eop_rsp_flit,
    b_eop2_ready,
    b_eop2_rsp_valid,
    b_eop2_rsp_kind,
    b_eop2_rsp_id,
    b_eop2_rsp_retry,
    b_eop2_rsp_ok,
    b_eop2_rsp_way,
    b_eop2_rsp_quarantined,
    b_lock_busy,
    b_lock_records,
    b_store_empty,
    b_park_valid,
    b_park_flit,
    b_rsv_set,
    b_xf_cmd_ready,
    b_xf_done_valid,
    b_xf_done_ok,
    b_xf_done_vector,
    b_xf_done_count,
    b_xf_drained,
    b_eop_valid,
    b_eop_kind,
    b_eop_id,
    b_eop_set,
    b_eop_tag,
    b_eop_way,
    b_eop_addr,
    b_eop_install_addr,
    b_eop_cpn,
    b_eop_sharers,
    b_eop_owner,
    b_eop_dirty,
    b_eop_poison,
    b_eop_record_valid,
    b_eop_record_kind,
    b_eop_record_core,
    b_eop_record_txn,
    b_eop_line_valid,
    b_eop_line,
    b_eop_flit,
    b_eop2_valid,
    b_eop2_id,
    b_eop2_set,
    b_eop2_way,
    b_eop2_addr,
    b_eop2_cpn,
    b_eop2_sharers,
    b_eop2_owner,
    b_eop2_dirty,
    b_eop2_poison,
    b_eop2_record_valid,
    b_eop2_record_kind,
    b_eop2_record_core,
    b_eop2_record_txn,
    b_eop2_line_valid,
    b_eop2_line,
    b_lock_valid,
    b_lock_frame,
    b_park_ready,
    b_rsv_ways,
    b_probe_set,
    b_probe_way,
    b_probe_reserved,
    b_link_valid
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input a_xf_cmd_valid;
  input [XF_OP_W-1:0] a_xf_cmd_op;
  input [CPN_W-1:0] a_xf_cmd_frame;
  input [CPN_W-1:0] a_xf_cmd_partner_frame;
  input [EP_W-1:0] a_xf_cmd_partner_ep;
  input [PAGE_W-1:0] a_xf_cmd_page_out;
  input [PAGE_W-1:0] a_xf_cmd_page_in;
  input [LINES_PER_PAGE-1:0] a_xf_cmd_vector;
  input [5-1:0] a_xf_cmd_count;
  input [1:0] a_xf_cmd_empty;
  input a_link_ready;
  input a_eop_ready;
  input a_eop_rsp_valid;
  input [EOP_KIND_W-1:0] a_eop_rsp_kind;
  input [EOP_ID_W-1:0] a_eop_rsp_id;
  input a_eop_rsp_retry;
  input a_eop_rsp_ok;
  input a_eop_rsp_present;
  input [WAY_W-1:0] a_eop_rsp_way;
  input [NUM_CORES-1:0] a_eop_rsp_sharers;
  input a_eop_rsp_owner;
  input a_eop_rsp_dirty;
  input a_eop_rsp_poison;
  input a_eop_rsp_uncorrectable;
  input a_eop_rsp_quarantined;
  input a_eop_rsp_record_valid;
  input [REQ_KIND_W-1:0] a_eop_rsp_record_kind;
  input [CORE_W-1:0] a_eop_rsp_record_core;
  input [TXN_W-1:0] a_eop_rsp_record_txn;
  input [LINE_BITS-1:0] a_eop_rsp_line;
  input [CF_W-1:0] a_eop_rsp_flit;
  input a_eop2_ready;
  input a_eop2_rsp_valid;
  input [EOP_KIND_W-1:0] a_eop2_rsp_kind;
  input [EOP_ID_W-1:0] a_eop2_rsp_id;
  input a_eop2_rsp_retry;
  input a_eop2_rsp_ok;
  input [WAY_W-1:0] a_eop2_rsp_way;
  input a_eop2_rsp_quarantined;
  output a_eop2_valid;
  output [EOP_ID_W-1:0] a_eop2_id;
  output [SET_W-1:0] a_eop2_set;
  output [WAY_W-1:0] a_eop2_way;
  output [LINE_ADDR_W-1:0] a_eop2_addr;
  output [CPN_W-1:0] a_eop2_cpn;
  output [NUM_CORES-1:0] a_eop2_sharers;
  output a_eop2_owner;
  output a_eop2_dirty;
  output a_eop2_poison;
  output a_eop2_record_valid;
  output [REQ_KIND_W-1:0] a_eop2_record_kind;
  output [CORE_W-1:0] a_eop2_record_core;
  output [TXN_W-1:0] a_eop2_record_txn;
  output a_eop2_line_valid;
  output [LINE_BITS-1:0] a_eop2_line;
  input [2-1:0] a_lock_busy;
  input [2*LOCK_RECORDS_W-1:0] a_lock_records;
  input a_store_empty;
  input a_park_valid;
  input [CF_W-1:0] a_park_flit;
  input [SET_W-1:0] a_rsv_set;
  output a_xf_cmd_ready;
  output a_xf_done_valid;
  output a_xf_done_ok;
  output [LINES_PER_PAGE-1:0] a_xf_done_vector;
  output [5-1:0] a_xf_done_count;
  output a_xf_drained;
  output a_eop_valid;
  output [EOP_KIND_W-1:0] a_eop_kind;
  output [EOP_ID_W-1:0] a_eop_id;
  output [SET_W-1:0] a_eop_set;
  output [TAG_W-1:0] a_eop_tag;
  output [WAY_W-1:0] a_eop_way;
  output [LINE_ADDR_W-1:0] a_eop_addr;
  output [LINE_ADDR_W-1:0] a_eop_install_addr;
  output [CPN_W-1:0] a_eop_cpn;
  output [NUM_CORES-1:0] a_eop_sharers;
  output a_eop_owner;
  output a_eop_dirty;
  output a_eop_poison;
  output a_eop_record_valid;
  output [REQ_KIND_W-1:0] a_eop_record_kind;
  output [CORE_W-1:0] a_eop_record_core;
  output [TXN_W-1:0] a_eop_record_txn;
  output a_eop_line_valid;
  output [LINE_BITS-1:0] a_eop_line;
  output [CF_W-1:0] a_eop_flit;
  output [2-1:0] a_lock_valid;
  output [2*CPN_W-1:0] a_lock_frame;
  output a_park_ready;
  output [WAYS-1:0] a_rsv_ways;
  input [SET_W-1:0] a_probe_set;
  input [WAY_W-1:0] a_probe_way;
  output a_probe_reserved;
  output a_link_valid;
  input b_xf_cmd_valid;
  input [XF_OP_W-1:0] b_xf_cmd_op;
  input [CPN_W-1:0] b_xf_cmd_frame;
  input [CPN_W-1:0] b_xf_cmd_partner_frame;
  input [EP_W-1:0] b_xf_cmd_partner_ep;
  input [PAGE_W-1:0] b_xf_cmd_page_out;
  input [PAGE_W-1:0] b_xf_cmd_page_in;
  input [LINES_PER_PAGE-1:0] b_xf_cmd_vector;
  input [5-1:0] b_xf_cmd_count;
  input [1:0] b_xf_cmd_empty;
  input b_link_ready;
  input b_eop_ready;
  input b_eop_rsp_valid;
  input [EOP_KIND_W-1:0] b_eop_rsp_kind;
  input [EOP_ID_W-1:0] b_eop_rsp_id;
  input b_eop_rsp_retry;
  input b_eop_rsp_ok;
  input b_eop_rsp_present;
  input [WAY_W-1:0] b_eop_rsp_way;
  input [NUM_CORES-1:0] b_eop_rsp_sharers;
  input b_eop_rsp_owner;
  input b_eop_rsp_dirty;
  input b_eop_rsp_poison;
  input b_eop_rsp_uncorrectable;
  input b_eop_rsp_quarantined;
  input b_eop_rsp_record_valid;
  input [REQ_KIND_W-1:0] b_eop_rsp_record_kind;
  input [CORE_W-1:0] b_eop_rsp_record_core;
  input [TXN_W-1:0] b_eop_rsp_record_txn;
  input [LINE_BITS-1:0] b_eop_rsp_line;
  input [CF_W-1:0] b_eop_rsp_flit;
  input b_eop2_ready;
  input b_eop2_rsp_valid;
  input [EOP_KIND_W-1:0] b_eop2_rsp_kind;
  input [EOP_ID_W-1:0] b_eop2_rsp_id;
  input b_eop2_rsp_retry;
  input b_eop2_rsp_ok;
  input [WAY_W-1:0] b_eop2_rsp_way;
  input b_eop2_rsp_quarantined;
  output b_eop2_valid;
  output [EOP_ID_W-1:0] b_eop2_id;
  output [SET_W-1:0] b_eop2_set;
  output [WAY_W-1:0] b_eop2_way;
  output [LINE_ADDR_W-1:0] b_eop2_addr;
  output [CPN_W-1:0] b_eop2_cpn;
  output [NUM_CORES-1:0] b_eop2_sharers;
  output b_eop2_owner;
  output b_eop2_dirty;
  output b_eop2_poison;
  output b_eop2_record_valid;
  output [REQ_KIND_W-1:0] b_eop2_record_kind;
  output [CORE_W-1:0] b_eop2_record_core;
  output [TXN_W-1:0] b_eop2_record_txn;
  output b_eop2_line_valid;
  output [LINE_BITS-1:0] b_eop2_line;
  input [2-1:0] b_lock_busy;
  input [2*LOCK_RECORDS_W-1:0] b_lock_records;
  input b_store_empty;
  input b_park_valid;
  input [CF_W-1:0] b_park_flit;
  input [SET_W-1:0] b_rsv_set;
  output b_xf_cmd_ready;
  output b_xf_done_valid;
  output b_xf_done_ok;
  output [LINES_PER_PAGE-1:0] b_xf_done_vector;
  output [5-1:0] b_xf_done_count;
  output b_xf_drained;
  output b_eop_valid;
  output [EOP_KIND_W-1:0] b_eop_kind;
  output [EOP_ID_W-1:0] b_eop_id;
  output [SET_W-1:0] b_eop_set;
  output [TAG_W-1:0] b_eop_tag;
  output [WAY_W-1:0] b_eop_way;
  output [LINE_ADDR_W-1:0] b_eop_addr;
  output [LINE_ADDR_W-1:0] b_eop_install_addr;
  output [CPN_W-1:0] b_eop_cpn;
  output [NUM_CORES-1:0] b_eop_sharers;
  output b_eop_owner;
  output b_eop_dirty;
  output b_eop_poison;
  output b_eop_record_valid;
  output [REQ_KIND_W-1:0] b_eop_record_kind;
  output [CORE_W-1:0] b_eop_record_core;
  output [TXN_W-1:0] b_eop_record_txn;
  output b_eop_line_valid;
  output [LINE_BITS-1:0] b_eop_line;
  output [CF_W-1:0] b_eop_flit;
  output [2-1:0] b_lock_valid;
  output [2*CPN_W-1:0] b_lock_frame;
  output b_park_ready;
  output [WAYS-1:0] b_rsv_ways;
  input [SET_W-1:0] b_probe_set;
  input [WAY_W-1:0] b_probe_way;
  output b_probe_reserved;
  output b_link_valid;

  wire a_mig_valid;
  wire [DF_W-1:0] a_mig_flit;
  wire a_arrive_valid;
  wire [DF_W-1:0] a_arrive_flit;
  wire b_mig_valid;
  wire [DF_W-1:0] b_mig_flit;
  wire b_arrive_valid;
  wire [DF_W-1:0] b_arrive_flit;

  assign a_link_valid = a_mig_valid;

  // Link from a to b
  reg [LINK_DELAY-1:0] a_pipe_valid_reg;
  reg [DF_W-1:0] a_pipe_flit_reg[0:LINK_DELAY-1];

  always @(posedge clk) begin : a_link
    integer k;
    if (!rst_n) begin
      a_pipe_valid_reg <= {LINK_DELAY{1'b0}};
    end else begin
      a_pipe_valid_reg <= {a_pipe_valid_reg[LINK_DELAY-2:0], a_mig_valid && a_link_ready};
    end
    a_pipe_flit_reg[0] <= a_mig_flit;
    for (k = 1; k < LINK_DELAY; k = k + 1) begin
      a_pipe_flit_reg[k] <= a_pipe_flit_reg[k-1];
    end
  end

  assign b_arrive_valid = a_pipe_valid_reg[LINK_DELAY-1];
  assign b_arrive_flit  = a_pipe_flit_reg[LINK_DELAY-1];

  assign b_link_valid   = b_mig_valid;

  // Link from b to a
  reg [LINK_DELAY-1:0] b_pipe_valid_reg;
  reg [DF_W-1:0] b_pipe_flit_reg[0:LINK_DELAY-1];

  always @(posedge clk) begin : b_link
    integer k;
    if (!rst_n) begin
      b_pipe_valid_reg <= {LINK_DELAY{1'b0}};
    end else begin
      b_pipe_valid_reg <= {b_pipe_valid_reg[LINK_DELAY-2:0], b_mig_valid && b_link_ready};
    end
    b_pipe_flit_reg[0] <= b_mig_flit;
    for (k = 1; k < LINK_DELAY; k = k + 1) begin
      b_pipe_flit_reg[k] <= b_pipe_flit_reg[k-1];
    end
  end

  assign a_arrive_valid = b_pipe_valid_reg[LINK_DELAY-1];
  assign a_arrive_flit  = b_pipe_flit_reg[LINK_DELAY-1];

  zl2_mig_xfer #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_a (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(BANK_A[BANK_W-1:0]),
      .xf_cmd_valid(a_xf_cmd_valid),
      .xf_cmd_op(a_xf_cmd_op),
      .xf_cmd_frame(a_xf_cmd_frame),
      .xf_cmd_partner_frame(a_xf_cmd_partner_frame),
      .xf_cmd_partner_ep(a_xf_cmd_partner_ep),
      .xf_cmd_page_out(a_xf_cmd_page_out),
      .xf_cmd_page_in(a_xf_cmd_page_in),
      .xf_cmd_vector(a_xf_cmd_vector),
      .xf_cmd_count(a_xf_cmd_count),
      .xf_cmd_empty(a_xf_cmd_empty),
      .eop_ready(a_eop_ready),
      .eop_rsp_valid(a_eop_rsp_valid),
      .eop_rsp_kind(a_eop_rsp_kind),
      .eop_rsp_id(a_eop_rsp_id),
      .eop_rsp_retry(a_eop_rsp_retry),
      .eop_rsp_ok(a_eop_rsp_ok),
      .eop_rsp_present(a_eop_rsp_present),
      .eop_rsp_way(a_eop_rsp_way),
      .eop_rsp_sharers(a_eop_rsp_sharers),
      .eop_rsp_owner(a_eop_rsp_owner),
      .eop_rsp_dirty(a_eop_rsp_dirty),
      .eop_rsp_poison(a_eop_rsp_poison),
      .eop_rsp_uncorrectable(a_eop_rsp_uncorrectable),
      .eop_rsp_quarantined(a_eop_rsp_quarantined),
      .eop_rsp_record_valid(a_eop_rsp_record_valid),
      .eop_rsp_record_kind(a_eop_rsp_record_kind),
      .eop_rsp_record_core(a_eop_rsp_record_core),
      .eop_rsp_record_txn(a_eop_rsp_record_txn),
      .eop_rsp_line(a_eop_rsp_line),
      .eop_rsp_flit(a_eop_rsp_flit),
      .lock_busy(a_lock_busy),
      .lock_records(a_lock_records),
      .store_empty(a_store_empty),
      .park_valid(a_park_valid),
      .park_flit(a_park_flit),
      .rsv_set(a_rsv_set),
      .s_mig_valid({1'b0, a_arrive_valid}),
      .s_mig_flit({{DF_W{1'b0}}, a_arrive_flit}),
      .m_mig_valid(a_mig_valid),
      .m_mig_ready(a_link_ready),
      .m_mig_flit(a_mig_flit),
      .xf_cmd_ready(a_xf_cmd_ready),
      .xf_done_valid(a_xf_done_valid),
      .xf_done_ok(a_xf_done_ok),
      .xf_done_vector(a_xf_done_vector),
      .xf_done_count(a_xf_done_count),
      .xf_drained(a_xf_drained),
      .eop_valid(a_eop_valid),
      .eop_kind(a_eop_kind),
      .eop_id(a_eop_id),
      .eop_set(a_eop_set),
      .eop_tag(a_eop_tag),
      .eop_way(a_eop_way),
      .eop_addr(a_eop_addr),
      .eop_install_addr(a_eop_install_addr),
      .eop_cpn(a_eop_cpn),
      .eop_sharers(a_eop_sharers),
      .eop_owner(a_eop_owner),
      .eop_dirty(a_eop_dirty),
      .eop_poison(a_eop_poison),
      .eop_record_valid(a_eop_record_valid),
      .eop_record_kind(a_eop_record_kind),
      .eop_record_core(a_eop_record_core),
      .eop_record_txn(a_eop_record_txn),
      .eop_line_valid(a_eop_line_valid),
      .eop_line(a_eop_line),
      .eop_flit(a_eop_flit),
      .eop2_ready(a_eop2_ready),
      .eop2_rsp_valid(a_eop2_rsp_valid),
      .eop2_rsp_kind(a_eop2_rsp_kind),
      .eop2_rsp_id(a_eop2_rsp_id),
      .eop2_rsp_retry(a_eop2_rsp_retry),
      .eop2_rsp_ok(a_eop2_rsp_ok),
      .eop2_rsp_way(a_eop2_rsp_way),
      .eop2_rsp_quarantined(a_eop2_rsp_quarantined),
      .eop2_valid(a_eop2_valid),
      .eop2_id(a_eop2_id),
      .eop2_set(a_eop2_set),
      .eop2_way(a_eop2_way),
      .eop2_addr(a_eop2_addr),
      .eop2_cpn(a_eop2_cpn),
      .eop2_sharers(a_eop2_sharers),
      .eop2_owner(a_eop2_owner),
      .eop2_dirty(a_eop2_dirty),
      .eop2_poison(a_eop2_poison),
      .eop2_record_valid(a_eop2_record_valid),
      .eop2_record_kind(a_eop2_record_kind),
      .eop2_record_core(a_eop2_record_core),
      .eop2_record_txn(a_eop2_record_txn),
      .eop2_line_valid(a_eop2_line_valid),
      .eop2_line(a_eop2_line),
      .lock_valid(a_lock_valid),
      .lock_frame(a_lock_frame),
      .park_ready(a_park_ready),
      .rsv_ways(a_rsv_ways),
      .probe_set(a_probe_set),
      .probe_way(a_probe_way),
      .probe_reserved(a_probe_reserved)
  );

  zl2_mig_xfer #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(BANK_B[BANK_W-1:0]),
      .xf_cmd_valid(b_xf_cmd_valid),
      .xf_cmd_op(b_xf_cmd_op),
      .xf_cmd_frame(b_xf_cmd_frame),
      .xf_cmd_partner_frame(b_xf_cmd_partner_frame),
      .xf_cmd_partner_ep(b_xf_cmd_partner_ep),
      .xf_cmd_page_out(b_xf_cmd_page_out),
      .xf_cmd_page_in(b_xf_cmd_page_in),
      .xf_cmd_vector(b_xf_cmd_vector),
      .xf_cmd_count(b_xf_cmd_count),
      .xf_cmd_empty(b_xf_cmd_empty),
      .eop_ready(b_eop_ready),
      .eop_rsp_valid(b_eop_rsp_valid),
      .eop_rsp_kind(b_eop_rsp_kind),
      .eop_rsp_id(b_eop_rsp_id),
      .eop_rsp_retry(b_eop_rsp_retry),
      .eop_rsp_ok(b_eop_rsp_ok),
      .eop_rsp_present(b_eop_rsp_present),
      .eop_rsp_way(b_eop_rsp_way),
      .eop_rsp_sharers(b_eop_rsp_sharers),
      .eop_rsp_owner(b_eop_rsp_owner),
      .eop_rsp_dirty(b_eop_rsp_dirty),
      .eop_rsp_poison(b_eop_rsp_poison),
      .eop_rsp_uncorrectable(b_eop_rsp_uncorrectable),
      .eop_rsp_quarantined(b_eop_rsp_quarantined),
      .eop_rsp_record_valid(b_eop_rsp_record_valid),
      .eop_rsp_record_kind(b_eop_rsp_record_kind),
      .eop_rsp_record_core(b_eop_rsp_record_core),
      .eop_rsp_record_txn(b_eop_rsp_record_txn),
      .eop_rsp_line(b_eop_rsp_line),
      .eop_rsp_flit(b_eop_rsp_flit),
      .lock_busy(b_lock_busy),
      .lock_records(b_lock_records),
      .store_empty(b_store_empty),
      .park_valid(b_park_valid),
      .park_flit(b_park_flit),
      .rsv_set(b_rsv_set),
      .s_mig_valid({1'b0, b_arrive_valid}),
      .s_mig_flit({{DF_W{1'b0}}, b_arrive_flit}),
      .m_mig_valid(b_mig_valid),
      .m_mig_ready(b_link_ready),
      .m_mig_flit(b_mig_flit),
      .xf_cmd_ready(b_xf_cmd_ready),
      .xf_done_valid(b_xf_done_valid),
      .xf_done_ok(b_xf_done_ok),
      .xf_done_vector(b_xf_done_vector),
      .xf_done_count(b_xf_done_count),
      .xf_drained(b_xf_drained),
      .eop_valid(b_eop_valid),
      .eop_kind(b_eop_kind),
      .eop_id(b_eop_id),
      .eop_set(b_eop_set),
      .eop_tag(b_eop_tag),
      .eop_way(b_eop_way),
      .eop_addr(b_eop_addr),
      .eop_install_addr(b_eop_install_addr),
      .eop_cpn(b_eop_cpn),
      .eop_sharers(b_eop_sharers),
      .eop_owner(b_eop_owner),
      .eop_dirty(b_eop_dirty),
      .eop_poison(b_eop_poison),
      .eop_record_valid(b_eop_record_valid),
      .eop_record_kind(b_eop_record_kind),
      .eop_record_core(b_eop_record_core),
      .eop_record_txn(b_eop_record_txn),
      .eop_line_valid(b_eop_line_valid),
      .eop_line(b_eop_line),
      .eop_flit(b_eop_flit),
      .eop2_ready(b_eop2_ready),
      .eop2_rsp_valid(b_eop2_rsp_valid),
      .eop2_rsp_kind(b_eop2_rsp_kind),
      .eop2_rsp_id(b_eop2_rsp_id),
      .eop2_rsp_retry(b_eop2_rsp_retry),
      .eop2_rsp_ok(b_eop2_rsp_ok),
      .eop2_rsp_way(b_eop2_rsp_way),
      .eop2_rsp_quarantined(b_eop2_rsp_quarantined),
      .eop2_valid(b_eop2_valid),
      .eop2_id(b_eop2_id),
      .eop2_set(b_eop2_set),
      .eop2_way(b_eop2_way),
      .eop2_addr(b_eop2_addr),
      .eop2_cpn(b_eop2_cpn),
      .eop2_sharers(b_eop2_sharers),
      .eop2_owner(b_eop2_owner),
      .eop2_dirty(b_eop2_dirty),
      .eop2_poison(b_eop2_poison),
      .eop2_record_valid(b_eop2_record_valid),
      .eop2_record_kind(b_eop2_record_kind),
      .eop2_record_core(b_eop2_record_core),
      .eop2_record_txn(b_eop2_record_txn),
      .eop2_line_valid(b_eop2_line_valid),
      .eop2_line(b_eop2_line),
      .lock_valid(b_lock_valid),
      .lock_frame(b_lock_frame),
      .park_ready(b_park_ready),
      .rsv_ways(b_rsv_ways),
      .probe_set(b_probe_set),
      .probe_way(b_probe_way),
      .probe_reserved(b_probe_reserved)
  );

endmodule
