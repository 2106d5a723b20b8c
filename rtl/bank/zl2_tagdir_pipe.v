// Tag pipeline behind the scheduler. B merges the tag word with the write
// buffer, C compares tags, checks parity and staleness and makes the
// directory decision, D writes the data array and E sends read data. Nothing
// stalls after the pick, so C hands anything it cannot finish back to its
// source, which offers it again later.
module zl2_tagdir_pipe #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter BANK_ID = 0,
    parameter SET_WORD_W = 736,
    parameter WBUF_DEPTH = 8,
    parameter SLOT_W = 5,
    parameter LAND_W = 5,
    parameter DAT_DEPTH = 6
) (
    clk,
    rst_n,
    array_ready,
    slot_valid,
    slot_index,
    slot_flit,
    slot_take,
    res_slot_valid,
    res_slot_index,
    res_slot_action,
    res_slot_wait,
    trk_op_valid,
    trk_op_index,
    trk_op_wbdata,
    trk_op_way,
    trk_op_addr,
    trk_op_cpn,
    trk_op_core,
    trk_op_txn,
    trk_op_op,
    trk_op_grant,
    trk_op_err,
    trk_op_dirty_data,
    trk_op_link_valid,
    trk_op_link_fill,
    trk_op_take,
    trk_look_set,
    trk_look_tag,
    trk_look_match,
    trk_look_index,
    trk_look_miss_record,
    trk_look_core,
    trk_look_txn,
    trk_look_kind,
    trk_look_busy_ways,
    trk_free_valid,
    trk_free_index,
    trk_cmd_valid,
    trk_cmd_index,
    trk_cmd_state,
    trk_cmd_set,
    trk_cmd_tag,
    trk_cmd_way,
    trk_cmd_addr,
    trk_cmd_cpn,
    trk_cmd_core,
    trk_cmd_txn,
    trk_cmd_op,
    trk_cmd_grant,
    trk_cmd_err,
    trk_cmd_snoop_mask,
    trk_cmd_snoop_down,
    trk_cmd_link_valid,
    trk_cmd_link_fill,
    trk_retire,
    ev_release,
    ev_look_set,
    ev_look_tag,
    ev_look_match,
    ev_look_index,
    ev_free_valid,
    ev_free_index,
    ev_alloc_valid,
    ev_alloc_index,
    ev_alloc_set,
    ev_alloc_tag,
    ev_alloc_sharers,
    ev_alloc_dirty,
    ev_data_valid,
    ev_data_index,
    ev_data_line,
    fill_op_valid,
    fill_op_index,
    fill_op_merged,
    fill_op_addr,
    fill_op_cpn,
    fill_op_core,
    fill_op_txn,
    fill_op_kind,
    fill_op_err,
    fill_op_tracker,
    fill_op_more,
    fill_op_take,
    fill_res_valid,
    fill_res_index,
    fill_res_code,
    fill_res_tracker,
    land_rd_valid,
    land_rd_index,
    land_rd_line,
    tag_rd_valid,
    tag_rd_set,
    tag_rd_word,
    tag_wr_valid,
    tag_wr_set,
    tag_wr_word,
    wbuf_count,
    lk_valid,
    lk_page,
    lk_cpn,
    lk_fwd,
    lk_rsp_valid,
    lk_rsp_stale,
    lk_rsp_fwd_cpn,
    lk_rsp_error,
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
    scrub_pending,
    fwd_push_valid,
    fwd_push_ready,
    fwd_push_flit,
    rsp_push_valid,
    rsp_push_ready,
    rsp_push_flit,
    dat_push_valid,
    dat_push_entry,
    dat_count,
    event_local_hit,
    event_remote_hit,
    event_miss,
    event_parity,
    quarantined,
    err_valid,
    err_cause,
    err_addr
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;
  localparam EV_W = 3;
  localparam FILL_IDX_W = BANK_W;
  localparam WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);
  localparam DAT_COUNT_W = $clog2(DAT_DEPTH + 1);
  localparam DAT_ENTRY_W = CORE_W + TXN_W + LINE_ADDR_W + CPN_W + STATE_W + 1 + LINE_BITS;

  input clk;
  input rst_n;
  input array_ready;
  // Requests in ingress slots
  input slot_valid;
  input [SLOT_W-1:0] slot_index;
  input [CF_W-1:0] slot_flit;
  output slot_take;
  output res_slot_valid;
  output [SLOT_W-1:0] res_slot_index;
  output [2:0] res_slot_action;
  output [TRK_W-1:0] res_slot_wait;
  // Tracker passes
  input trk_op_valid;
  input [TRK_W-1:0] trk_op_index;
  input trk_op_wbdata;
  input [WAY_W-1:0] trk_op_way;
  input [LINE_ADDR_W-1:0] trk_op_addr;
  input [CPN_W-1:0] trk_op_cpn;
  input [CORE_W-1:0] trk_op_core;
  input [TXN_W-1:0] trk_op_txn;
  input [OP_W-1:0] trk_op_op;
  input [STATE_W-1:0] trk_op_grant;
  input trk_op_err;
  input trk_op_dirty_data;
  input trk_op_link_valid;
  input [FILL_IDX_W-1:0] trk_op_link_fill;
  output trk_op_take;
  // Tracker lookup and writes
  output [SET_W-1:0] trk_look_set;
  output [TAG_W-1:0] trk_look_tag;
  input trk_look_match;
  input [TRK_W-1:0] trk_look_index;
  input trk_look_miss_record;
  input [CORE_W-1:0] trk_look_core;
  input [TXN_W-1:0] trk_look_txn;
  input [REQ_KIND_W-1:0] trk_look_kind;
  input [WAYS-1:0] trk_look_busy_ways;
  input trk_free_valid;
  input [TRK_W-1:0] trk_free_index;
  output trk_cmd_valid;
  output [TRK_W-1:0] trk_cmd_index;
  output [TRK_STATE_W-1:0] trk_cmd_state;
  output [SET_W-1:0] trk_cmd_set;
  output [TAG_W-1:0] trk_cmd_tag;
  output [WAY_W-1:0] trk_cmd_way;
  output [LINE_ADDR_W-1:0] trk_cmd_addr;
  output [CPN_W-1:0] trk_cmd_cpn;
  output [CORE_W-1:0] trk_cmd_core;
  output [TXN_W-1:0] trk_cmd_txn;
  output [OP_W-1:0] trk_cmd_op;
  output [STATE_W-1:0] trk_cmd_grant;
  output trk_cmd_err;
  output [NUM_CORES-1:0] trk_cmd_snoop_mask;
  output trk_cmd_snoop_down;
  output trk_cmd_link_valid;
  output [FILL_IDX_W-1:0] trk_cmd_link_fill;
  input [TRACKER_ENTRIES-1:0] trk_retire;
  input [EVICT_ENTRIES-1:0] ev_release;
  // Eviction buffer
  output [SET_W-1:0] ev_look_set;
  output [TAG_W-1:0] ev_look_tag;
  input ev_look_match;
  input [EV_W-1:0] ev_look_index;
  input ev_free_valid;
  input [EV_W-1:0] ev_free_index;
  output ev_alloc_valid;
  output [EV_W-1:0] ev_alloc_index;
  output [SET_W-1:0] ev_alloc_set;
  output [TAG_W-1:0] ev_alloc_tag;
  output [NUM_CORES-1:0] ev_alloc_sharers;
  output ev_alloc_dirty;
  output ev_data_valid;
  output [EV_W-1:0] ev_data_index;
  output [LINE_BITS-1:0] ev_data_line;
  // Fill buffer passes
  input fill_op_valid;
  input [FILL_IDX_W-1:0] fill_op_index;
  input fill_op_merged;
  input [LINE_ADDR_W-1:0] fill_op_addr;
  input [CPN_W-1:0] fill_op_cpn;
  input [CORE_W-1:0] fill_op_core;
  input [TXN_W-1:0] fill_op_txn;
  input [REQ_KIND_W-1:0] fill_op_kind;
  input fill_op_err;
  input [TRK_W-1:0] fill_op_tracker;
  input fill_op_more;
  output fill_op_take;
  output fill_res_valid;
  output [FILL_IDX_W-1:0] fill_res_index;
  output [1:0] fill_res_code;
  output [TRK_W-1:0] fill_res_tracker;
  // Landing buffer read
  output land_rd_valid;
  output [LAND_W-1:0] land_rd_index;
  input [LINE_BITS-1:0] land_rd_line;
  // Tag array
  output tag_rd_valid;
  output [SET_W-1:0] tag_rd_set;
  input [SET_WORD_W-1:0] tag_rd_word;
  output tag_wr_valid;
  output [SET_W-1:0] tag_wr_set;
  output [SET_WORD_W-1:0] tag_wr_word;
  input [WBUF_COUNT_W-1:0] wbuf_count;
  // Remap lookup
  output lk_valid;
  output [PAGE_W-1:0] lk_page;
  output [CPN_W-1:0] lk_cpn;
  output lk_fwd;
  // Both answers come at a fixed latency, which the checkers verify
  // verilator lint_off UNUSEDSIGNAL
  input lk_rsp_valid;
  // verilator lint_on UNUSEDSIGNAL
  input lk_rsp_stale;
  input [CPN_W-1:0] lk_rsp_fwd_cpn;
  input lk_rsp_error;
  // Data array
  output rd_valid;
  output [SET_W-1:0] rd_set;
  output [WAY_W-1:0] rd_way;
  // verilator lint_off UNUSEDSIGNAL
  input rd_rsp_valid;
  // verilator lint_on UNUSEDSIGNAL
  input [LINE_BITS-1:0] rd_rsp_data;
  input rd_rsp_uncorrectable;
  output wr_valid;
  output [SET_W-1:0] wr_set;
  output [WAY_W-1:0] wr_way;
  output [LINE_BITS-1:0] wr_data;
  input scrub_pending;
  // Outputs
  output fwd_push_valid;
  input fwd_push_ready;
  output [CF_W-1:0] fwd_push_flit;
  output rsp_push_valid;
  input rsp_push_ready;
  output [CF_W-1:0] rsp_push_flit;
  output dat_push_valid;
  output [DAT_ENTRY_W-1:0] dat_push_entry;
  input [DAT_COUNT_W-1:0] dat_count;
  // Events
  output event_local_hit;
  output event_remote_hit;
  output event_miss;
  output event_parity;
  output quarantined;
  output err_valid;
  output [3:0] err_cause;
  output [LINE_ADDR_W-1:0] err_addr;

  localparam SRC_W = 6;

  // Tag entry fields
  localparam E_VALID = 0;
  localparam E_TAG_LSB = 1;
  localparam E_SHARERS_LSB = E_TAG_LSB + TAG_W;
  localparam E_OWNER = E_SHARERS_LSB + NUM_CORES;
  localparam E_DIRTY = E_OWNER + 1;
  localparam E_POISON = E_DIRTY + 1;
  localparam E_PARITY = E_POISON + 1;
  localparam ENTRY_W = E_PARITY + 1;
  localparam PLRU_LSB = WAYS * ENTRY_W;
  localparam PLRU_W = 15;

  // Operation types
  localparam [2:0] K_REQ = 3'd0;
  localparam [2:0] K_INSTALL = 3'd1;
  localparam [2:0] K_MERGED = 3'd2;
  localparam [2:0] K_COMPLETE = 3'd3;
  localparam [2:0] K_WBDATA = 3'd4;
  localparam [2:0] K_ECC = 3'd5;

  // Slot outcomes
  localparam [2:0] A_FREE = 3'd0;
  localparam [2:0] A_READY = 3'd1;
  localparam [2:0] A_WAIT_LINE = 3'd2;
  localparam [2:0] A_WAIT_ANY = 3'd3;
  localparam [2:0] A_WAIT_EVICT = 3'd4;

  // Tracker states written here
  localparam [TRK_STATE_W-1:0] T_FREE = 4'd0;
  localparam [TRK_STATE_W-1:0] T_MISS = 4'd1;
  localparam [TRK_STATE_W-1:0] T_SNOOP = 4'd2;
  localparam [TRK_STATE_W-1:0] T_DONE = 4'd3;
  localparam [TRK_STATE_W-1:0] T_WB_WAIT = 4'd4;
  localparam [TRK_STATE_W-1:0] T_ACK_WAIT = 4'd6;
  localparam [TRK_STATE_W-1:0] T_HANDOFF = 4'd7;

  // Fill outcomes
  localparam [1:0] RES_REPLAY = 2'd0;
  localparam [1:0] RES_NACK = 2'd1;
  localparam [1:0] RES_INSTALLED = 2'd2;
  localparam [1:0] RES_MERGED = 2'd3;


  localparam integer OWN_CLUSTER_I = BANK_ID / 2;
  wire [BANK_W-1:0] own_bank = BANK_ID[BANK_W-1:0];
  wire [STOP_W-1:0] own_bank_wide = BANK_ID[STOP_W-1:0];
  wire [EP_W-1:0] own_ep = bank_ep(own_bank_wide);
  wire [CORE_W-2:0] own_cluster = OWN_CLUSTER_I[CORE_W-2:0];

  // Cache set and tag of a line in a frame. The shifts keep these legal when
  // a page set is a single set (PAGE_SET_W of 0), and leave some input bits
  // unused.
  // verilator lint_off UNUSEDSIGNAL
  function automatic [SET_W-1:0] set_of;
    input [LINE_ADDR_W-1:0] addr;
    input [CPN_W-1:0] cpn;
    reg [CPN_W+LINE_IN_PAGE_W-1:0] wide;
    begin
      wide = {cpn >> BANK_W, addr[LINE_IN_PAGE_W-1:0]};
      set_of = wide[SET_W-1:0];
    end
  endfunction

  function automatic [TAG_W-1:0] tag_of;
    input [CPN_W-1:0] cpn;
    reg [CPN_W-1:0] wide;
    begin
      wide = cpn >> (BANK_W + PAGE_SET_W);
      tag_of = wide[TAG_W-1:0];
    end
  endfunction

  function automatic [STOP_W-1:0] cluster_of;
    input [CORE_W-1:0] core;
    begin
      cluster_of = {{(STOP_W - CORE_W + 1) {1'b0}}, core[CORE_W-1:1]};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Stage registers

  reg c_valid_reg;
  reg [2:0] c_kind_reg;
  // verilator lint_off UNUSEDSIGNAL
  reg [SRC_W-1:0] c_src_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [OP_W-1:0] c_op_reg;
  reg [CORE_W-1:0] c_core_reg;
  reg [TXN_W-1:0] c_txn_reg;
  reg [LINE_ADDR_W-1:0] c_addr_reg;
  reg [CPN_W-1:0] c_cpn_reg;
  reg [CTRL_AUX_W-1:0] c_aux_reg;
  reg [WAY_W-1:0] c_way_reg;
  reg [STATE_W-1:0] c_grant_reg;
  reg c_err_reg;
  reg c_flag_reg;
  reg c_link_valid_reg;
  reg [FILL_IDX_W-1:0] c_link_fill_reg;
  reg [TRK_W-1:0] c_tracker_reg;
  reg c_may_data_reg;
  reg c_writes_tag_reg;
  reg [SET_WORD_W-1:0] c_word_reg;

  reg d_valid_reg;
  reg d_data_reg;
  reg d_write_reg;
  reg d_from_land_reg;
  reg d_victim_reg;
  reg [EV_W-1:0] d_victim_index_reg;
  reg [SET_W-1:0] d_set_reg;
  reg [WAY_W-1:0] d_way_reg;
  reg [CORE_W-1:0] d_core_reg;
  reg [TXN_W-1:0] d_txn_reg;
  reg [LINE_ADDR_W-1:0] d_addr_reg;
  reg [CPN_W-1:0] d_cpn_reg;
  reg [STATE_W-1:0] d_grant_reg;
  reg d_err_reg;
  reg d_check_ecc_reg;
  reg d_dirty_reg;
  reg [TRK_W-1:0] d_tracker_reg;
  reg d_link_reg;

  reg e_valid_reg;
  reg e_data_reg;
  reg e_from_land_reg;
  reg e_victim_reg;
  reg [EV_W-1:0] e_victim_index_reg;
  reg [WAY_W-1:0] e_way_reg;
  reg [CORE_W-1:0] e_core_reg;
  reg [TXN_W-1:0] e_txn_reg;
  reg [LINE_ADDR_W-1:0] e_addr_reg;
  reg [CPN_W-1:0] e_cpn_reg;
  reg [STATE_W-1:0] e_grant_reg;
  reg e_err_reg;
  reg e_check_ecc_reg;
  reg e_dirty_reg;
  reg [TRK_W-1:0] e_tracker_reg;
  reg e_link_reg;
  reg [LINE_BITS-1:0] e_land_line_reg;

  // Uncorrectable-error repair, one line at a time
  reg ecc_valid_reg;
  reg ecc_armed_reg;
  reg ecc_pass_reg;
  reg [WAY_W-1:0] ecc_way_reg;
  reg [LINE_ADDR_W-1:0] ecc_addr_reg;
  reg [CPN_W-1:0] ecc_cpn_reg;
  reg ecc_requester_reg;
  reg [CORE_W-1:0] ecc_core_reg;
  reg [TXN_W-1:0] ecc_txn_reg;
  reg [TRK_W-1:0] ecc_tracker_reg;
  reg ecc_link_reg;

  wire pick_ecc;
  wire b_valid;
  wire [2:0] b_kind;
  wire [SRC_W-1:0] b_src;
  wire [OP_W-1:0] b_op;
  wire [CORE_W-1:0] b_core;
  wire [TXN_W-1:0] b_txn;
  wire [LINE_ADDR_W-1:0] b_addr;
  wire [CPN_W-1:0] b_cpn;
  wire [CTRL_AUX_W-1:0] b_aux;
  wire [WAY_W-1:0] b_way;
  wire [STATE_W-1:0] b_grant;
  wire b_err;
  wire b_flag;
  wire b_link_valid;
  wire [FILL_IDX_W-1:0] b_link_fill;
  wire [TRK_W-1:0] b_tracker;
  wire b_may_data;
  wire b_writes_tag;

  zl2_tagdir_sched #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .BANK_ID(BANK_ID),
      .WBUF_DEPTH(WBUF_DEPTH),
      .SLOT_W(SLOT_W),
      .DAT_DEPTH(DAT_DEPTH)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .array_ready(array_ready),
      .scrub_pending(scrub_pending),
      .wbuf_count(wbuf_count),
      .dat_count(dat_count),
      .c_tag_writer(c_valid_reg && c_writes_tag_reg),
      .c_data(c_valid_reg && c_may_data_reg),
      .d_data(d_valid_reg && d_data_reg),
      .e_data(e_valid_reg && e_data_reg),
      .ecc_valid(ecc_valid_reg && ecc_armed_reg && !ecc_pass_reg),
      .ecc_addr(ecc_addr_reg),
      .ecc_cpn(ecc_cpn_reg),
      .ecc_way(ecc_way_reg),
      .ecc_core(ecc_core_reg),
      .ecc_txn(ecc_txn_reg),
      .ecc_take(pick_ecc),
      .slot_valid(slot_valid),
      .slot_index(slot_index),
      .slot_flit(slot_flit),
      .slot_take(slot_take),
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
      .tag_rd_valid(tag_rd_valid),
      .tag_rd_set(tag_rd_set),
      .lk_valid(lk_valid),
      .lk_page(lk_page),
      .lk_cpn(lk_cpn),
      .lk_fwd(lk_fwd),
      .b_valid(b_valid),
      .b_kind(b_kind),
      .b_src(b_src),
      .b_op(b_op),
      .b_core(b_core),
      .b_txn(b_txn),
      .b_addr(b_addr),
      .b_cpn(b_cpn),
      .b_aux(b_aux),
      .b_way(b_way),
      .b_grant(b_grant),
      .b_err(b_err),
      .b_flag(b_flag),
      .b_link_valid(b_link_valid),
      .b_link_fill(b_link_fill),
      .b_tracker(b_tracker),
      .b_may_data(b_may_data),
      .b_writes_tag(b_writes_tag)
  );

  // B: tag word

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid;
    end
    c_kind_reg <= b_kind;
    c_src_reg <= b_src;
    c_op_reg <= b_op;
    c_core_reg <= b_core;
    c_txn_reg <= b_txn;
    c_addr_reg <= b_addr;
    c_cpn_reg <= b_cpn;
    c_aux_reg <= b_aux;
    c_way_reg <= b_way;
    c_grant_reg <= b_grant;
    c_err_reg <= b_err;
    c_flag_reg <= b_flag;
    c_link_valid_reg <= b_link_valid;
    c_link_fill_reg <= b_link_fill;
    c_tracker_reg <= b_tracker;
    c_may_data_reg <= b_may_data;
    c_writes_tag_reg <= b_writes_tag;
    c_word_reg <= tag_rd_word;
  end

  // C: decide

  // The op one cycle ahead wrote its set after this op read the buffer
  reg last_wr_valid_reg;
  reg [SET_W-1:0] last_wr_set_reg;
  reg [SET_WORD_W-1:0] last_wr_word_reg;

  wire [SET_W-1:0] c_set = set_of(c_addr_reg, c_cpn_reg);
  wire [TAG_W-1:0] c_tag = tag_of(c_cpn_reg);
  wire [SET_WORD_W-1:0] c_word = (last_wr_valid_reg && last_wr_set_reg == c_set)
      ? last_wr_word_reg : c_word_reg;

  // Way fields
  reg [WAYS-1:0] way_valid;
  reg [WAYS-1:0] way_hit;
  reg [WAYS-1:0] way_poison;
  reg [WAYS-1:0] way_parity_bad;
  reg [ENTRY_W-1:0] way_entry[0:WAYS-1];

  always @(*) begin : way_fields
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      way_entry[w] = c_word[w*ENTRY_W+:ENTRY_W];
      way_valid[w] = way_entry[w][E_VALID];
      way_hit[w] = way_entry[w][E_VALID] && way_entry[w][E_TAG_LSB+:TAG_W] == c_tag;
      way_poison[w] = way_entry[w][E_VALID] && way_entry[w][E_POISON];
      way_parity_bad[w] = ^way_entry[w];
    end
  end

  reg [WAY_W-1:0] hit_way;
  reg [WAY_W-1:0] invalid_way;
  always @(*) begin : way_choice
    integer w;
    hit_way = {WAY_W{1'b0}};
    invalid_way = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (way_hit[w]) begin
        hit_way = w[WAY_W-1:0];
      end
      if (!way_valid[w]) begin
        invalid_way = w[WAY_W-1:0];
      end
    end
  end

  wire hit = |way_hit;
  wire [WAY_W-1:0] line_way = (c_kind_reg == K_COMPLETE || c_kind_reg == K_WBDATA
      || c_kind_reg == K_ECC) ? c_way_reg : hit_way;
  wire [ENTRY_W-1:0] line_entry = way_entry[line_way];
  wire [NUM_CORES-1:0] line_sharers = line_entry[E_SHARERS_LSB+:NUM_CORES];
  wire line_owner = line_entry[E_OWNER];
  wire line_dirty = line_entry[E_DIRTY];
  wire line_poison = line_entry[E_POISON];
  wire [PLRU_W-1:0] plru_state = c_word[PLRU_LSB+:PLRU_W];

  // Victim choice
  wire [WAYS-1:0] victim_allowed = way_valid & ~way_poison & ~trk_look_busy_ways;
  wire plru_victim_valid;
  wire [WAY_W-1:0] plru_victim_way;
  wire [PLRU_W-1:0] plru_next;
  reg plru_touch;
  reg [WAY_W-1:0] plru_touch_way;

  zl2_plru16 u_plru (
      .state(plru_state),
      .touch_valid(plru_touch),
      .touch_way(plru_touch_way),
      .state_next(plru_next),
      .allowed(victim_allowed),
      .victim_valid(plru_victim_valid),
      .victim_way(plru_victim_way)
  );

  wire any_invalid = ~&way_valid;
  wire victim_found = any_invalid || plru_victim_valid;
  wire [WAY_W-1:0] victim_way = any_invalid ? invalid_way : plru_victim_way;
  wire [ENTRY_W-1:0] victim_entry = way_entry[victim_way];
  wire victim_needs_evict = !any_invalid;

  // Quarantine flags
  reg [SETS-1:0] quarantine_reg;
  wire set_quarantined = quarantine_reg[c_set];
  wire parity_error = |way_parity_bad;
  wire set_bad = set_quarantined || parity_error;

  assign trk_look_set = c_set;
  assign trk_look_tag = c_tag;
  assign ev_look_set = c_set;
  assign ev_look_tag = c_tag;

  // Stale check
  wire wrong_bank = c_cpn_reg[BANK_W-1:0] != own_bank;
  wire stale = lk_rsp_stale || wrong_bank;
  wire is_home = home_bank(c_addr_reg) == own_bank;
  wire [PAGE_W-1:0] c_page = c_addr_reg[LINE_ADDR_W-1:LINE_IN_PAGE_W];
  wire [CPN_W-1:0] stale_cpn = is_home ? lk_rsp_fwd_cpn : {1'b0, c_page};
  wire [BANK_W-1:0] stale_bank = is_home ? lk_rsp_fwd_cpn[BANK_W-1:0] : home_bank(c_addr_reg);

  // Requester view of the line
  wire [NUM_CORES-1:0] req_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << c_core_reg;
  wire [NUM_CORES-1:0] others = line_sharers & ~req_bit;
  wire is_sharer = |(line_sharers & req_bit);
  wire is_owner = is_sharer && line_owner;
  wire local_core = c_core_reg[CORE_W-1:1] == own_cluster;

  // Outgoing flits built in C
  function automatic [CF_W-1:0] ctrl_flit;
    input [CTRL_LANE_W-1:0] lane;
    input [EP_W-1:0] dst;
    input [OP_W-1:0] op;
    input [CORE_W-1:0] core;
    input [TXN_W-1:0] txn;
    input [LINE_ADDR_W-1:0] addr;
    input [CPN_W-1:0] cpn;
    input [CTRL_AUX_W-1:0] aux;
    begin
      ctrl_flit = {lane, dst, own_ep, op, core, txn, addr, cpn, aux};
    end
  endfunction

  wire [EP_W-1:0] agent_dst = agent_ep(cluster_of(c_core_reg));
  wire [BANK_W-1:0] home = home_bank(c_addr_reg);
  // Zero-extended to the width bank_ep takes
  // verilator lint_off UNUSEDSIGNAL
  wire [STOP_W+BANK_W-1:0] stale_bank_padded = {{STOP_W{1'b0}}, stale_bank};
  wire [STOP_W+BANK_W-1:0] home_padded = {{STOP_W{1'b0}}, home};
  // verilator lint_on UNUSEDSIGNAL
  wire [STOP_W-1:0] stale_bank_wide = stale_bank_padded[STOP_W-1:0];
  wire [STOP_W-1:0] home_wide = home_padded[STOP_W-1:0];
  wire [CTRL_AUX_W-1:0] err_aux = {{(CTRL_AUX_W - 3) {1'b0}}, 3'b100};
  wire [CTRL_AUX_W-1:0] kind_aux = {{(CTRL_AUX_W - REQ_KIND_W) {1'b0}}, c_op_reg[REQ_KIND_W-1:0]};

  // Decision outputs
  reg dec_tag_write;
  reg [ENTRY_W-1:0] dec_entry;
  reg dec_entry_write;
  reg [WAY_W-1:0] dec_entry_way;
  reg dec_data_read;
  reg [WAY_W-1:0] dec_data_way;
  reg dec_data_write;
  reg dec_from_land;
  reg dec_respond_data;
  reg [STATE_W-1:0] dec_grant;
  reg dec_err;
  reg dec_victim;
  reg dec_trk;
  reg [TRK_W-1:0] dec_trk_index;
  reg [TRK_STATE_W-1:0] dec_trk_state;
  reg [OP_W-1:0] dec_trk_op;
  reg [NUM_CORES-1:0] dec_snoop_mask;
  reg dec_snoop_down;
  reg dec_link_valid;
  reg dec_fwd;
  reg [CF_W-1:0] dec_fwd_flit;
  reg dec_rsp;
  reg [CF_W-1:0] dec_rsp_flit;
  reg [2:0] dec_action;
  reg [TRK_W-1:0] dec_wait;
  reg [1:0] dec_fill_code;
  reg dec_local_hit;
  reg dec_remote_hit;
  reg dec_miss;
  reg dec_ecc_done;
  reg dec_ecc_retry;

  // A fill is taken only by the pending-miss record of its first requester
  wire record_matches = trk_look_match && trk_look_miss_record && trk_look_core == c_core_reg
      && trk_look_txn == c_txn_reg
      && trk_look_kind == c_op_reg[REQ_KIND_W-1:0];

  wire is_req = c_kind_reg == K_REQ;
  wire is_merged = c_kind_reg == K_MERGED;
  wire is_read = c_op_reg == OP_RD_SHARED || c_op_reg == OP_RD_UNIQUE || c_op_reg == OP_UPGRADE;
  wire is_writeback = c_op_reg == OP_WRITEBACK;
  wire own_line = is_merged && trk_look_match && trk_look_index == c_tracker_reg;
  wire [TRK_W-1:0] tracker_index_for_req = is_merged ? c_tracker_reg : trk_free_index;

  // Serve a request that hit, starting from the line entry. Shared by slot
  // requests and the requests merged into a fill.
  task serve_hit;
    begin
      dec_entry = line_entry;
      dec_entry_way = hit_way;
      dec_trk_index = tracker_index_for_req;
      dec_link_valid = is_merged && c_flag_reg;
      plru_touch = 1'b1;
      plru_touch_way = hit_way;
      if (line_poison && is_read) begin
        dec_trk = 1'b1;
        dec_trk_state = T_ACK_WAIT;
        dec_err = 1'b1;
        if (c_op_reg == OP_UPGRADE && is_sharer) begin
          dec_rsp = 1'b1;
          dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_GRANT, c_core_reg, c_txn_reg,
                                   c_addr_reg, c_cpn_reg, err_aux);
        end else begin
          dec_respond_data = 1'b1;
          dec_grant = STATE_S;
        end
      end else if (c_op_reg == OP_RD_SHARED) begin
        dec_trk = 1'b1;
        dec_entry_write = 1'b1;
        dec_entry[E_SHARERS_LSB+:NUM_CORES] = line_sharers | req_bit;
        if (line_owner && others != {NUM_CORES{1'b0}}) begin
          dec_trk_state = T_SNOOP;
          dec_trk_op = OP_RD_SHARED;
          dec_snoop_mask = others;
          dec_snoop_down = 1'b1;
          dec_grant = STATE_S;
          dec_entry[E_OWNER] = 1'b0;
        end else if (others == {NUM_CORES{1'b0}}) begin
          dec_trk_state = T_ACK_WAIT;
          dec_respond_data = 1'b1;
          dec_data_read = 1'b1;
          dec_grant = STATE_E;
          dec_entry[E_SHARERS_LSB+:NUM_CORES] = req_bit;
          dec_entry[E_OWNER] = 1'b1;
        end else begin
          dec_trk_state = T_ACK_WAIT;
          dec_respond_data = 1'b1;
          dec_data_read = 1'b1;
          dec_grant = STATE_S;
          dec_entry[E_OWNER] = 1'b0;
        end
      end else if (c_op_reg == OP_UPGRADE && is_sharer) begin
        dec_trk = 1'b1;
        dec_entry_write = 1'b1;
        dec_entry[E_SHARERS_LSB+:NUM_CORES] = req_bit;
        dec_entry[E_OWNER] = 1'b1;
        dec_grant = STATE_M;
        if (others != {NUM_CORES{1'b0}}) begin
          dec_trk_state = T_SNOOP;
          dec_trk_op = OP_UPGRADE;
          dec_snoop_mask = others;
        end else begin
          dec_trk_state = T_ACK_WAIT;
          dec_rsp = 1'b1;
          dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_GRANT, c_core_reg, c_txn_reg,
                                   c_addr_reg, c_cpn_reg, {CTRL_AUX_W{1'b0}});
        end
      end else if (is_read) begin
        dec_trk = 1'b1;
        dec_entry_write = 1'b1;
        dec_entry[E_SHARERS_LSB+:NUM_CORES] = req_bit;
        dec_entry[E_OWNER] = 1'b1;
        dec_grant = STATE_M;
        if (others != {NUM_CORES{1'b0}}) begin
          dec_trk_state = T_SNOOP;
          dec_trk_op = OP_RD_UNIQUE;
          dec_snoop_mask = others;
        end else begin
          dec_trk_state = T_ACK_WAIT;
          dec_respond_data = 1'b1;
          dec_data_read = 1'b1;
        end
      end else if (is_owner) begin
        dec_trk = 1'b1;
        dec_trk_state = T_WB_WAIT;
        dec_rsp = 1'b1;
        dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_WB_GO, c_core_reg, c_txn_reg,
                                 c_addr_reg, c_cpn_reg, {CTRL_AUX_W{1'b0}});
      end else begin
        dec_rsp = 1'b1;
        dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_WB_ACK, c_core_reg, c_txn_reg,
                                 c_addr_reg, c_cpn_reg, {CTRL_AUX_W{1'b0}});
      end
      dec_local_hit = is_read && !is_merged && local_core && !line_poison;
      dec_remote_hit = is_read && !is_merged && !local_core && !line_poison;
    end
  endtask

  // Answer a request with the error flag
  task serve_error;
    begin
      dec_trk_index = tracker_index_for_req;
      dec_link_valid = is_merged && c_flag_reg;
      dec_err = 1'b1;
      if (is_writeback) begin
        dec_rsp = 1'b1;
        dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_WB_ACK, c_core_reg, c_txn_reg,
                                 c_addr_reg, c_cpn_reg, err_aux);
      end else if (c_op_reg == OP_UPGRADE && !is_merged) begin
        dec_trk = 1'b1;
        dec_trk_state = T_ACK_WAIT;
        dec_rsp = 1'b1;
        dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_GRANT, c_core_reg, c_txn_reg,
                                 c_addr_reg, c_cpn_reg, err_aux);
      end else begin
        dec_trk = 1'b1;
        dec_trk_state = T_ACK_WAIT;
        dec_respond_data = 1'b1;
        dec_grant = STATE_S;
      end
    end
  endtask

  always @(*) begin
    dec_tag_write = 1'b0;
    dec_entry = line_entry;
    dec_entry_write = 1'b0;
    dec_entry_way = line_way;
    dec_data_read = 1'b0;
    dec_data_way = line_way;
    dec_data_write = 1'b0;
    dec_from_land = 1'b0;
    dec_respond_data = 1'b0;
    dec_grant = STATE_I;
    dec_err = 1'b0;
    dec_victim = 1'b0;
    dec_trk = 1'b0;
    dec_trk_index = c_tracker_reg;
    dec_trk_state = T_FREE;
    dec_trk_op = c_op_reg;
    dec_snoop_mask = {NUM_CORES{1'b0}};
    dec_snoop_down = 1'b0;
    dec_link_valid = c_link_valid_reg;
    dec_fwd = 1'b0;
    dec_fwd_flit = ctrl_flit(LANE_REQ, bank_ep(stale_bank_wide), c_op_reg, c_core_reg, c_txn_reg,
                             c_addr_reg, stale_cpn, c_aux_reg);
    dec_rsp = 1'b0;
    dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_RETRY, c_core_reg, c_txn_reg, c_addr_reg,
                             c_cpn_reg, {CTRL_AUX_W{1'b0}});
    dec_action = A_FREE;
    dec_wait = {TRK_W{1'b0}};
    dec_fill_code = RES_REPLAY;
    dec_local_hit = 1'b0;
    dec_remote_hit = 1'b0;
    dec_miss = 1'b0;
    dec_ecc_done = 1'b0;
    dec_ecc_retry = 1'b0;
    plru_touch = 1'b0;
    plru_touch_way = hit_way;

    if (c_valid_reg) begin
      case (c_kind_reg)
        K_REQ: begin
          if (c_op_reg == OP_REMAP_LOOKUP) begin
            dec_rsp = 1'b1;
            dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_REMAP_FILL, c_core_reg, c_txn_reg,
                                     c_addr_reg, lk_rsp_fwd_cpn,
                                     lk_rsp_error ? err_aux : {CTRL_AUX_W{1'b0}});
          end else if (lk_rsp_error) begin
            serve_error();
          end else if (stale) begin
            if (fwd_push_ready) begin
              dec_fwd = 1'b1;
            end else begin
              dec_rsp = 1'b1;
            end
          end else if (set_bad) begin
            serve_error();
          end else if (trk_look_match && trk_look_miss_record && is_writeback) begin
            dec_rsp = 1'b1;
            dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_WB_ACK, c_core_reg, c_txn_reg,
                                     c_addr_reg, c_cpn_reg, {CTRL_AUX_W{1'b0}});
          end else if (trk_look_match && trk_look_miss_record) begin
            if (fwd_push_ready) begin
              dec_fwd = 1'b1;
              dec_fwd_flit = ctrl_flit(LANE_REQ, bank_ep(home_wide), OP_MERGE, c_core_reg,
                                       c_txn_reg, c_addr_reg, c_cpn_reg, kind_aux);
            end else begin
              dec_rsp = 1'b1;
            end
          end else if (trk_look_match) begin
            dec_action = A_WAIT_LINE;
            dec_wait = trk_look_index;
          end else if (ev_look_match) begin
            dec_action = A_WAIT_EVICT;
            dec_wait = {{(TRK_W - EV_W) {1'b0}}, ev_look_index};
          end else if (hit) begin
            serve_hit();
          end else if (is_writeback) begin
            dec_rsp = 1'b1;
            dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_WB_ACK, c_core_reg, c_txn_reg,
                                     c_addr_reg, c_cpn_reg, {CTRL_AUX_W{1'b0}});
          end else if (!trk_free_valid) begin
            dec_action = A_WAIT_ANY;
          end else if (fwd_push_ready) begin
            dec_fwd = 1'b1;
            dec_fwd_flit = ctrl_flit(LANE_REQ, bank_ep(home_wide), OP_MISS, c_core_reg,
                                     c_txn_reg, c_addr_reg, c_cpn_reg, kind_aux);
            dec_trk = 1'b1;
            dec_trk_index = trk_free_index;
            dec_trk_state = T_MISS;
            dec_miss = 1'b1;
          end else begin
            dec_rsp = 1'b1;
          end

          // Resource check
          if (dec_trk && dec_trk_state != T_MISS && !trk_free_valid) begin
            dec_action = A_WAIT_ANY;
          end
          if (dec_rsp && !rsp_push_ready) begin
            dec_action = A_READY;
          end
        end

        K_MERGED: begin
          if (set_bad || !hit || (trk_look_match && !own_line)) begin
            serve_error();
          end else begin
            serve_hit();
          end
          dec_fill_code = RES_MERGED;
          if (dec_rsp && !rsp_push_ready) begin
            dec_fill_code = RES_REPLAY;
          end
        end

        K_INSTALL: begin
          dec_trk_index = trk_look_index;
          dec_link_valid = c_flag_reg;
          if (stale || !record_matches || hit) begin
            dec_fill_code = RES_NACK;
          end else if (c_err_reg || set_bad) begin
            dec_trk = 1'b1;
            dec_trk_state = T_ACK_WAIT;
            dec_respond_data = 1'b1;
            dec_err = 1'b1;
            dec_grant = STATE_S;
            dec_fill_code = RES_INSTALLED;
          end else if (!victim_found || (victim_needs_evict && !ev_free_valid)) begin
            dec_fill_code = RES_REPLAY;
          end else begin
            dec_victim = victim_needs_evict;
            dec_data_read = victim_needs_evict;
            dec_data_way = victim_way;
            dec_data_write = 1'b1;
            dec_from_land = 1'b1;
            dec_entry_write = 1'b1;
            dec_entry_way = victim_way;
            dec_entry = {ENTRY_W{1'b0}};
            dec_entry[E_VALID] = 1'b1;
            dec_entry[E_TAG_LSB+:TAG_W] = c_tag;
            dec_entry[E_SHARERS_LSB+:NUM_CORES] = req_bit;
            dec_entry[E_OWNER] = 1'b1;
            plru_touch = 1'b1;
            plru_touch_way = victim_way;
            dec_trk = 1'b1;
            dec_trk_state = T_ACK_WAIT;
            dec_respond_data = 1'b1;
            dec_grant = (c_op_reg[REQ_KIND_W-1:0] == KIND_RD_SHARED) ? STATE_E : STATE_M;
            dec_fill_code = RES_INSTALLED;
          end
        end

        K_COMPLETE: begin
          dec_trk = 1'b1;
          dec_entry_way = c_way_reg;
          dec_trk_state = T_ACK_WAIT;
          dec_grant = c_grant_reg;
          if (c_flag_reg) begin
            dec_entry_write = 1'b1;
            dec_entry[E_DIRTY] = 1'b1;
            dec_entry[E_POISON] = 1'b0;
            dec_data_write = 1'b1;
            dec_from_land = 1'b1;
          end
          if (c_op_reg == OP_UPGRADE) begin
            dec_rsp = 1'b1;
            dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_GRANT, c_core_reg, c_txn_reg,
                                     c_addr_reg, c_cpn_reg, {CTRL_AUX_W{1'b0}});
          end else begin
            dec_respond_data = 1'b1;
            dec_data_read = !c_flag_reg;
          end
          if (dec_rsp && !rsp_push_ready) begin
            dec_trk_state = T_DONE;
            dec_entry_write = 1'b0;
            dec_data_write = 1'b0;
            dec_data_read = 1'b0;
            dec_respond_data = 1'b0;
            dec_rsp = 1'b0;
          end
        end

        K_WBDATA: begin
          dec_trk = 1'b1;
          dec_trk_state = T_FREE;
          dec_entry_way = c_way_reg;
          dec_entry_write = 1'b1;
          dec_entry[E_SHARERS_LSB+:NUM_CORES] = line_sharers & ~req_bit;
          dec_entry[E_OWNER] = 1'b0;
          dec_entry[E_DIRTY] = 1'b1;
          dec_entry[E_POISON] = 1'b0;
          dec_data_write = 1'b1;
          dec_from_land = 1'b1;
        end

        default: begin
          // Repair after an uncorrectable read. A dirty line is poisoned. A
          // clean one leaves through the eviction buffer, which invalidates
          // every copy, and the read that found it is answered with RETRY and
          // misses when it comes back.
          dec_trk_index = ecc_tracker_reg;
          dec_trk_state = ecc_link_reg ? T_HANDOFF : T_FREE;
          dec_link_valid = ecc_link_reg;
          if (!way_valid[c_way_reg] || way_entry[c_way_reg][E_TAG_LSB+:TAG_W] != c_tag
              || set_bad) begin
            dec_ecc_done = 1'b1;
          end else if (trk_look_match && !(ecc_requester_reg && trk_look_index == ecc_tracker_reg)) begin
            dec_ecc_retry = 1'b1;
          end else if (line_dirty) begin
            dec_entry_write = 1'b1;
            dec_entry[E_POISON] = 1'b1;
            dec_ecc_done = 1'b1;
          end else if (!ev_free_valid) begin
            dec_ecc_retry = 1'b1;
          end else begin
            dec_victim = 1'b1;
            dec_data_read = 1'b1;
            dec_data_way = c_way_reg;
            dec_entry_write = 1'b1;
            dec_entry = {ENTRY_W{1'b0}};
            dec_ecc_done = 1'b1;
          end
          if (ecc_requester_reg && dec_ecc_done) begin
            dec_trk = 1'b1;
            dec_rsp = 1'b1;
            if (!rsp_push_ready) begin
              dec_ecc_done = 1'b0;
              dec_ecc_retry = 1'b1;
            end
          end
        end
      endcase

      // Write back any change
      if (dec_entry_write || plru_touch) begin
        dec_tag_write = 1'b1;
      end
    end
  end

  // Set word to write back
  reg [SET_WORD_W-1:0] new_word;
  reg [ENTRY_W-1:0] entry_with_parity;

  always @(*) begin
    entry_with_parity = dec_entry;
    entry_with_parity[E_PARITY] = 1'b0;
    entry_with_parity[E_PARITY] = ^entry_with_parity;
    new_word = c_word;
    if (dec_entry_write) begin
      new_word[dec_entry_way*ENTRY_W+:ENTRY_W] = entry_with_parity;
    end
    new_word[PLRU_LSB+:PLRU_W] = plru_next;
  end

  wire slot_op = c_valid_reg && is_req;
  wire slot_done = slot_op && dec_action == A_FREE;
  wire fill_op = c_valid_reg && (c_kind_reg == K_INSTALL || is_merged);
  wire fill_done = fill_op && dec_fill_code != RES_REPLAY;
  wire commit = c_valid_reg && (!slot_op || slot_done) && (!fill_op || fill_done)
      && !dec_ecc_retry;
  wire nack = fill_op && dec_fill_code == RES_NACK;
  wire go = commit && !nack;

  assign tag_wr_valid = go && dec_tag_write;
  assign tag_wr_set = c_set;
  assign tag_wr_word = new_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_wr_valid_reg <= 1'b0;
    end else begin
      last_wr_valid_reg <= tag_wr_valid;
    end
    last_wr_set_reg <= c_set;
    last_wr_word_reg <= new_word;
  end

  // Any parity error found in a set read quarantines that set
  wire parity_new = c_valid_reg && parity_error && !set_quarantined;

  always @(posedge clk) begin
    if (!rst_n) begin
      quarantine_reg <= {SETS{1'b0}};
    end else if (parity_new) begin
      quarantine_reg[c_set] <= 1'b1;
    end
  end

  assign quarantined = |quarantine_reg;

  // Tracker write. A replayed tracker pass goes back to T_DONE or T_WB_READY.
  wire trk_replay = c_valid_reg && (c_kind_reg == K_COMPLETE) && dec_trk_state == T_DONE;
  assign trk_cmd_valid = (go && dec_trk) || trk_replay;
  assign trk_cmd_index = dec_trk_index;
  assign trk_cmd_state = dec_trk_state;
  assign trk_cmd_set = c_set;
  assign trk_cmd_tag = c_tag;
  assign trk_cmd_way = (c_kind_reg == K_INSTALL) ? victim_way : line_way;
  assign trk_cmd_addr = c_addr_reg;
  assign trk_cmd_cpn = c_cpn_reg;
  assign trk_cmd_core = c_core_reg;
  assign trk_cmd_txn = c_txn_reg;
  assign trk_cmd_op = dec_trk_op;
  assign trk_cmd_grant = dec_grant;
  assign trk_cmd_err = dec_err;
  assign trk_cmd_snoop_mask = dec_snoop_mask;
  assign trk_cmd_snoop_down = dec_snoop_down;
  assign trk_cmd_link_valid = dec_link_valid;
  assign trk_cmd_link_fill = fill_op ? c_src_reg[FILL_IDX_W-1:0] : c_link_fill_reg;

  assign ev_alloc_valid = go && dec_victim;
  assign ev_alloc_index = ev_free_index;
  assign ev_alloc_set = c_set;
  wire [ENTRY_W-1:0] leaving_entry = (c_kind_reg == K_INSTALL) ? victim_entry : line_entry;
  assign ev_alloc_tag = leaving_entry[E_TAG_LSB+:TAG_W];
  assign ev_alloc_sharers = leaving_entry[E_SHARERS_LSB+:NUM_CORES];
  assign ev_alloc_dirty = leaving_entry[E_DIRTY];

  assign fwd_push_valid = go && dec_fwd;
  assign fwd_push_flit = dec_fwd_flit;
  assign rsp_push_valid = go && dec_rsp;
  assign rsp_push_flit = dec_rsp_flit;

  assign res_slot_valid = slot_op;
  assign res_slot_index = c_src_reg[SLOT_W-1:0];
  assign res_slot_action = dec_action;
  assign res_slot_wait = dec_wait;

  assign fill_res_valid = fill_op;
  assign fill_res_index = c_src_reg[FILL_IDX_W-1:0];
  assign fill_res_code = dec_fill_code;
  assign fill_res_tracker = dec_trk_index;

  assign rd_valid = go && dec_data_read;
  assign rd_set = c_set;
  assign rd_way = dec_data_way;

  // Fill data for an install lives at the fill entry, other data at the
  // tracker entry.
  assign land_rd_valid = go && dec_from_land;
  assign land_rd_index = (c_kind_reg == K_INSTALL)
      ? TRACKER_ENTRIES[LAND_W-1:0] + {{(LAND_W - FILL_IDX_W) {1'b0}}, c_src_reg[FILL_IDX_W-1:0]}
      : {{(LAND_W - TRK_W) {1'b0}}, c_tracker_reg};

  // ECC repair register. A clean line read for a requester is taken over
  // with the requester, whose read data is then held back.
  wire ecc_capture = e_valid_reg && e_check_ecc_reg && rd_rsp_uncorrectable && !ecc_valid_reg;
  wire ecc_takes_requester = ecc_capture && !e_dirty_reg && e_data_reg;

  // One repair pass at a time. A second pass picked before the first has
  // decided would find the line gone and answer the requester twice.
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_pass_reg <= 1'b0;
    end else if (pick_ecc) begin
      ecc_pass_reg <= 1'b1;
    end else if (c_valid_reg && c_kind_reg == K_ECC) begin
      ecc_pass_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_valid_reg <= 1'b0;
      ecc_armed_reg <= 1'b0;
    end else begin
      if (pick_ecc) begin
        ecc_armed_reg <= 1'b0;
      end
      if (c_valid_reg && c_kind_reg == K_ECC && dec_ecc_done) begin
        ecc_valid_reg <= 1'b0;
      end
      if (|trk_retire || |ev_release) begin
        ecc_armed_reg <= 1'b1;
      end
      if (ecc_capture) begin
        ecc_valid_reg <= 1'b1;
        ecc_armed_reg <= 1'b1;
      end
    end
    if (ecc_capture) begin
      ecc_way_reg <= e_way_reg;
      ecc_addr_reg <= e_addr_reg;
      ecc_cpn_reg <= e_cpn_reg;
      ecc_requester_reg <= ecc_takes_requester;
      ecc_core_reg <= e_core_reg;
      ecc_txn_reg <= e_txn_reg;
      ecc_tracker_reg <= e_tracker_reg;
      ecc_link_reg <= e_link_reg;
    end
  end

  // D: data write

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= go;
    end
    d_data_reg <= dec_respond_data;
    d_write_reg <= dec_data_write;
    d_from_land_reg <= dec_from_land;
    d_victim_reg <= dec_victim;
    d_victim_index_reg <= ev_free_index;
    d_set_reg <= c_set;
    d_way_reg <= dec_data_way;
    d_core_reg <= c_core_reg;
    d_txn_reg <= c_txn_reg;
    d_addr_reg <= c_addr_reg;
    d_cpn_reg <= c_cpn_reg;
    d_grant_reg <= dec_grant;
    d_err_reg <= dec_err;
    d_check_ecc_reg <= dec_data_read && !dec_victim;
    d_dirty_reg <= line_dirty;
    d_tracker_reg <= dec_trk_index;
    d_link_reg <= dec_link_valid;
  end

  assign wr_valid = d_valid_reg && d_write_reg;
  assign wr_set = d_set_reg;
  assign wr_way = d_way_reg;
  assign wr_data = land_rd_line;

  // E: read data and response

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
    end
    e_data_reg <= d_data_reg;
    e_from_land_reg <= d_from_land_reg;
    e_victim_reg <= d_victim_reg;
    e_victim_index_reg <= d_victim_index_reg;
    e_way_reg <= d_way_reg;
    e_core_reg <= d_core_reg;
    e_txn_reg <= d_txn_reg;
    e_addr_reg <= d_addr_reg;
    e_cpn_reg <= d_cpn_reg;
    e_grant_reg <= d_grant_reg;
    e_err_reg <= d_err_reg;
    e_check_ecc_reg <= d_check_ecc_reg;
    e_dirty_reg <= d_dirty_reg;
    e_tracker_reg <= d_tracker_reg;
    e_link_reg <= d_link_reg;
    e_land_line_reg <= land_rd_line;
  end

  wire e_uncorrectable = e_check_ecc_reg && rd_rsp_uncorrectable;
  wire [LINE_BITS-1:0] e_line = e_from_land_reg ? e_land_line_reg : rd_rsp_data;

  assign dat_push_valid = e_valid_reg && e_data_reg && !ecc_takes_requester;
  assign dat_push_entry = {e_core_reg, e_txn_reg, e_addr_reg, e_cpn_reg, e_grant_reg,
                           e_err_reg || e_uncorrectable, e_line};

  assign ev_data_valid = e_valid_reg && e_victim_reg;
  assign ev_data_index = e_victim_index_reg;
  assign ev_data_line = rd_rsp_data;

  // Events
  assign event_local_hit = go && dec_local_hit;
  assign event_remote_hit = go && dec_remote_hit;
  assign event_miss = go && dec_miss;
  assign event_parity = parity_new;

  assign err_valid = event_parity || (e_valid_reg && e_uncorrectable);
  assign err_cause = event_parity ? 4'd1 : 4'd0;
  assign err_addr = event_parity ? c_addr_reg : e_addr_reg;

endmodule
