// Tag pipeline behind the scheduler, in two lanes. In lane D, B reads the tag
// word, C decodes the ways and picks a victim (zl2_tagdir_victim), makes the
// directory decision (zl2_tagdir_decide) and writes the tags, and D to F move
// the line data (zl2_tagdir_readout). Lane E runs the line mover's operations
// beside it in zl2_tagdir_engine, and we give it the shared ports that lane D
// leaves free. Nothing stalls after the pick, so C hands anything it cannot
// finish back to its source, which offers it again later.
module zl2_tagdir_pipe #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SET_WORD_W = 736,
    parameter WBUF_DEPTH = 12,
    parameter SLOT_W = 5,
    parameter LAND_W = 5,
    parameter DAT_DEPTH = 6
) (
    clk,
    rst_n,
    bank_id,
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
    trk_look_lane,
    trk_look_store,
    trk_busy_set,
    trk_busy_tag,
    trk_busy_ways,
    trk_free_valid,
    trk_free_index,
    trk_take_valid,
    trk_take_index,
    trk_store_free_valid,
    trk_store_free_index,
    trk_resv_valid,
    trk_resv_index,
    trk_cmd_valid,
    trk_cmd_store,
    trk_cmd_take,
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
    ev_held_valid,
    ev_held_cpn,
    ev_free_valid,
    ev_free_index,
    ev_alloc_valid,
    ev_alloc_index,
    ev_alloc_set,
    ev_alloc_tag,
    ev_alloc_sharers,
    ev_alloc_dirty,
    ev_alloc_poison,
    ev_alloc_addr_valid,
    ev_alloc_addr,
    ev_alloc_maint,
    ev_alloc_drop,
    ev_alloc_nodata,
    ev_alloc_wake_valid,
    ev_alloc_wake_index,
    ev_data_valid,
    ev_data_index,
    ev_data_line,
    ev_data_bad,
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
    tag_le_rd_valid,
    tag_le_rd_set,
    tag_le_rd_word,
    tag_le_wr_valid,
    tag_le_wr_set,
    tag_le_wr_word,
    wbuf_count,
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
    fwd_push_valid,
    fwd_push_ready,
    fwd_push_flit,
    home_push_valid,
    home_push_ready,
    home_push_flit,
    rsp_push_valid,
    rsp_push_ready,
    rsp_push_flit,
    dat_push_valid,
    dat_push_entry,
    dat_count,
    event_local_hit,
    event_remote_hit,
    event_miss,
    acc_valid,
    acc_cpn,
    acc_core,
    acc_hit,
    event_parity,
    quarantined,
    err_valid,
    err_cause,
    err_addr,
    ecc_err_valid,
    ecc_err_addr,
    lock_valid,
    lock_frame,
    lock_busy,
    lock_records,
    trk_reserved,
    ev_busy,
    err_port_busy,
    park_valid,
    park_ready,
    park_flit,
    rsv_set,
    rsv_ways,
    eop_valid,
    eop_ready,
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
    maint_kept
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
  input [BANK_W-1:0] bank_id;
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
  output trk_look_lane;
  input trk_look_store;
  // Busy ways of each lane's set at B (lane D low), registered for C, and
  // each lane's line at B for the record store search
  output [2*SET_W-1:0] trk_busy_set;
  output [2*TAG_W-1:0] trk_busy_tag;
  input [2*WAYS-1:0] trk_busy_ways;
  input trk_free_valid;
  input [TRK_W-1:0] trk_free_index;
  input trk_take_valid;
  input [TRK_W-1:0] trk_take_index;
  input trk_store_free_valid;
  input [TRK_W-1:0] trk_store_free_index;
  input trk_resv_valid;
  input [TRK_W-1:0] trk_resv_index;
  output trk_cmd_valid;
  output trk_cmd_store;
  output trk_cmd_take;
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
  input ev_held_valid;
  // Only the inverse set bits of a held frame are kept
  // verilator lint_off UNUSEDSIGNAL
  input [CPN_W-1:0] ev_held_cpn;
  // verilator lint_on UNUSEDSIGNAL
  input ev_free_valid;
  input [EV_W-1:0] ev_free_index;
  output ev_alloc_valid;
  output [EV_W-1:0] ev_alloc_index;
  output [SET_W-1:0] ev_alloc_set;
  output [TAG_W-1:0] ev_alloc_tag;
  output [NUM_CORES-1:0] ev_alloc_sharers;
  output ev_alloc_dirty;
  output ev_alloc_poison;
  output ev_alloc_addr_valid;
  output [LINE_ADDR_W-1:0] ev_alloc_addr;
  output ev_alloc_maint;
  output ev_alloc_drop;
  output ev_alloc_nodata;
  output ev_alloc_wake_valid;
  output [TRK_W-1:0] ev_alloc_wake_index;
  output ev_data_valid;
  output [EV_W-1:0] ev_data_index;
  output [LINE_BITS-1:0] ev_data_line;
  output ev_data_bad;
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
  output tag_le_rd_valid;
  output [SET_W-1:0] tag_le_rd_set;
  input [SET_WORD_W-1:0] tag_le_rd_word;
  output tag_le_wr_valid;
  output [SET_W-1:0] tag_le_wr_set;
  output [SET_WORD_W-1:0] tag_le_wr_word;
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
  input [PAGE_W-1:0] lk_rsp_occupant;
  input lk_rsp_no_occupant;
  // Data array
  output rd_valid;
  output [SET_W-1:0] rd_set;
  output [WAY_W-1:0] rd_way;
  // verilator lint_off UNUSEDSIGNAL
  input rd_rsp_valid;
  // verilator lint_on UNUSEDSIGNAL
  input [LINE_BITS-1:0] rd_rsp_data;
  input rd_rsp_uncorrectable;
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
  output wr_valid;
  output [SET_W-1:0] wr_set;
  output [WAY_W-1:0] wr_way;
  output [LINE_BITS-1:0] wr_data;
  input scrub_pending;
  // Outputs
  output fwd_push_valid;
  input fwd_push_ready;
  output [CF_W-1:0] fwd_push_flit;
  output home_push_valid;
  input home_push_ready;
  output [CF_W-1:0] home_push_flit;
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
  output acc_valid;
  output [CPN_W-1:0] acc_cpn;
  output [CORE_W-1:0] acc_core;
  output acc_hit;
  output event_parity;
  output quarantined;
  output err_valid;
  output [3:0] err_cause;
  output [LINE_ADDR_W-1:0] err_addr;
  output ecc_err_valid;
  output [LINE_ADDR_W-1:0] ecc_err_addr;
  // Line mover
  input [1:0] lock_valid;
  input [2*CPN_W-1:0] lock_frame;
  input [1:0] lock_busy;
  input [2*LOCK_RECORDS_W-1:0] lock_records;
  input [TRACKER_ENTRIES-1:0] trk_reserved;
  input [EVICT_ENTRIES-1:0] ev_busy;
  input err_port_busy;
  output park_valid;
  input park_ready;
  output [CF_W-1:0] park_flit;
  // Reserved ways of the set at B
  output [SET_W-1:0] rsv_set;
  input [WAYS-1:0] rsv_ways;
  // Engine operations
  input eop_valid;
  output eop_ready;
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
  // Maintenance outcome of an operation that left stage C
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
  // A maintenance command waits in an ingress slot, and an eviction entry is
  // free and kept for a refused one
  input maint_waiting;
  output maint_kept;

  localparam SRC_W = 6;
  localparam MAINT_AUX_WAY_LSB = 4;

  // Set word: ways, then pseudo-LRU
  localparam PLRU_LSB = WAYS * TAG_ENTRY_W;
  localparam PLRU_W = 15;

  // Operation types
  localparam [2:0] K_REQ = 3'd0;
  localparam [2:0] K_INSTALL = 3'd1;
  localparam [2:0] K_MERGED = 3'd2;
  localparam [2:0] K_COMPLETE = 3'd3;
  localparam [2:0] K_ECC = 3'd5;

  // Slot outcomes
  localparam [2:0] A_FREE = 3'd0;

  // Tracker states written here
  localparam [TRK_STATE_W-1:0] T_DONE = 4'd3;

  // Fill outcomes
  localparam [1:0] RES_REPLAY = 2'd0;
  localparam [1:0] RES_NACK = 2'd1;

  // Cache set and tag of a line in a frame. The shifts keep these legal when
  // a page set is a single set (PAGE_SET_W of 0), and leave some input bits
  // unused.
  // verilator lint_off UNUSEDSIGNAL
  function automatic [SET_W-1:0] set_of;
    input [LINE_ADDR_W-1:0] addr;
    input [CPN_W-1:0] cpn;
    reg [CPN_W+LINE_IN_PAGE_W-1:0] wide;
    begin
      wide   = {cpn >> BANK_W, addr[LINE_IN_PAGE_W-1:0]};
      set_of = wide[SET_W-1:0];
    end
  endfunction

  function automatic [TAG_W-1:0] tag_of;
    input [CPN_W-1:0] cpn;
    reg [CPN_W-1:0] wide;
    begin
      wide   = cpn >> (BANK_W + PAGE_SET_W);
      tag_of = wide[TAG_W-1:0];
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
  // Repair register and data stages
  wire d_data;
  wire e_data;
  wire f_data;
  wire f_err_valid;
  wire [LINE_ADDR_W-1:0] f_err_addr;
  wire ecc_valid;
  wire [WAY_W-1:0] ecc_way;
  wire [LINE_ADDR_W-1:0] ecc_addr;
  wire [CPN_W-1:0] ecc_cpn;
  wire [CORE_W-1:0] ecc_core;
  wire [TXN_W-1:0] ecc_txn;
  wire ecc_requester;
  wire ecc_reader;
  wire ecc_room;
  wire ecc_line_queued;
  wire [TRK_W-1:0] ecc_tracker;
  wire ecc_link;

  // Replays in lane D, and lane E beside it
  wire eng_valid;
  wire eng_replay;
  wire [CF_W-1:0] eng_flit;
  wire eng_take;
  wire c_replay;
  wire le_valid;
  wire [LINE_ADDR_W-1:0] le_addr;
  wire [CPN_W-1:0] le_cpn;
  wire [3:0] le_sub_busy;
  wire [3:0] le_d_sub;
  wire le_room;
  wire le_b_valid;
  wire le_b_may_write;
  wire [1:0] le_b_sub;
  wire le_c_valid;
  wire le_take;
  wire le_quarantine;
  wire [SET_W-1:0] le_b_set;
  wire [TAG_W-1:0] le_b_tag;
  wire le_c_wr_valid;
  wire [SET_W-1:0] le_c_wr_set;
  wire [SET_WORD_W-1:0] le_c_wr_word;
  wire [SET_W-1:0] le_c_set;
  wire [TAG_W-1:0] le_c_tag;
  wire le_look;
  wire le_trk_valid;
  wire [TRK_W-1:0] le_trk_index;
  wire [TRK_STATE_W-1:0] le_trk_state;
  wire le_trk_store;
  wire [WAY_W-1:0] le_trk_way;
  wire [LINE_ADDR_W-1:0] le_trk_addr;
  wire [CPN_W-1:0] le_trk_cpn;
  wire [CORE_W-1:0] le_trk_core;
  wire [TXN_W-1:0] le_trk_txn;
  wire [OP_W-1:0] le_trk_op;
  wire le_ev_valid;
  wire [TAG_W-1:0] le_ev_tag;
  wire [NUM_CORES-1:0] le_ev_sharers;
  wire le_ev_dirty;
  wire le_ev_poison;
  wire le_ev_addr_valid;
  wire [LINE_ADDR_W-1:0] le_ev_addr;
  wire le_ev_data_valid;
  wire [EV_W-1:0] le_ev_data_index;
  wire [LINE_BITS-1:0] le_ev_data_line;
  wire le_ev_data_bad;
  wire [WAYS-1:0] eng_held_ways;
  wire le_err_valid;
  wire [3:0] le_err_cause;
  wire [LINE_ADDR_W-1:0] le_err_addr;
  wire le_err_take;
  // Installs in lane D
  wire ld_valid;
  wire [LINE_ADDR_W-1:0] ld_addr;
  wire [CPN_W-1:0] ld_cpn;
  wire ld_take;
  wire ld_b_valid;
  wire ld_b_may_write;
  wire [1:0] ld_b_sub;
  wire ld_c_valid;
  wire ld_tag_wr_valid;
  wire [SET_W-1:0] ld_tag_wr_set;
  wire [SET_WORD_W-1:0] ld_tag_wr_word;
  wire ld_quarantine;
  wire [SET_W-1:0] ld_c_set;
  wire ld_trk_valid;
  wire [TRK_W-1:0] ld_trk_index;
  wire [TRK_STATE_W-1:0] ld_trk_state;
  wire ld_trk_store;
  wire [WAY_W-1:0] ld_trk_way;
  wire [LINE_ADDR_W-1:0] ld_trk_addr;
  wire [CPN_W-1:0] ld_trk_cpn;
  wire [CORE_W-1:0] ld_trk_core;
  wire [TXN_W-1:0] ld_trk_txn;
  wire [OP_W-1:0] ld_trk_op;
  wire ld_ev_valid;
  wire [TAG_W-1:0] ld_ev_tag;
  wire [NUM_CORES-1:0] ld_ev_sharers;
  wire ld_ev_dirty;
  wire ld_ev_poison;
  wire ld_ev_addr_valid;
  wire [LINE_ADDR_W-1:0] ld_ev_addr;
  wire ld_ev_data_valid;
  wire [EV_W-1:0] ld_ev_data_index;
  wire [LINE_BITS-1:0] ld_ev_data_line;
  wire ld_ev_data_bad;
  wire ld_wr_valid;
  wire [SET_W-1:0] ld_wr_set;
  wire [WAY_W-1:0] ld_wr_way;
  wire [LINE_BITS-1:0] ld_wr_data;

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
      .WBUF_DEPTH(WBUF_DEPTH),
      .SLOT_W(SLOT_W),
      .DAT_DEPTH(DAT_DEPTH)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .array_ready(array_ready),
      .scrub_pending(scrub_pending),
      .maint_kept(maint_kept),
      .wbuf_count(wbuf_count),
      .dat_count(dat_count),
      .c_tag_writer(c_valid_reg && c_writes_tag_reg),
      .c_data(c_valid_reg && c_may_data_reg),
      .d_data(d_data),
      .e_data(e_data),
      .f_data(f_data),
      .ecc_valid(ecc_valid),
      .ecc_addr(ecc_addr),
      .ecc_cpn(ecc_cpn),
      .ecc_way(ecc_way),
      .ecc_core(ecc_core),
      .ecc_txn(ecc_txn),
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
      .eng_valid(eng_valid),
      .eng_replay(eng_replay),
      .eng_flit(eng_flit),
      .eng_take(eng_take),
      .le_valid(le_valid),
      .le_addr(le_addr),
      .le_cpn(le_cpn),
      .le_sub_busy(le_sub_busy),
      .le_d_sub(le_d_sub),
      .le_room(le_room),
      .le_b_valid(le_b_valid),
      .le_b_may_write(le_b_may_write),
      .le_b_sub(le_b_sub),
      .le_c_valid(le_c_valid),
      .le_take(le_take),
      .le_rd_valid(tag_le_rd_valid),
      .le_rd_set(tag_le_rd_set),
      .ld_valid(ld_valid),
      .ld_addr(ld_addr),
      .ld_cpn(ld_cpn),
      .ld_b_valid(ld_b_valid),
      .ld_b_may_write(ld_b_may_write),
      .ld_b_sub(ld_b_sub),
      .ld_c_valid(ld_c_valid),
      .ld_take(ld_take),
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

  // The op one cycle ahead wrote its set after this op read the buffer. The
  // sets are compared while this op is at B, because a compare at C would sit
  // in front of the whole decision.
  wire last_wr_hit;
  reg [SET_WORD_W-1:0] last_wr_word_reg;
  wire [SET_WORD_W-1:0] c_word;

  wire [SET_W-1:0] c_set = set_of(c_addr_reg, c_cpn_reg);
  wire [SET_W-1:0] b_set = set_of(b_addr, b_cpn);
  wire [TAG_W-1:0] c_tag = tag_of(c_cpn_reg);

  // The select of the set word is registered once per way and once for the
  // pseudo-LRU bits. A single flop took about 460 ps of buffers to reach all
  // 736 bits before the tag compare. The keep attribute stops synthesis from
  // merging the copies again.
  genvar word_part;
  generate
    for (word_part = 0; word_part <= WAYS; word_part = word_part + 1) begin : g_word_select
      localparam PART_LSB = word_part * TAG_ENTRY_W;
      localparam PART_W = (word_part == WAYS) ? SET_WORD_W - PLRU_LSB : TAG_ENTRY_W;
      reg hit_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) begin
          hit_reg <= 1'b0;
        end else begin
          hit_reg <= last_wr_hit;
        end
      end

      assign c_word[PART_LSB+:PART_W] = hit_reg ? last_wr_word_reg[PART_LSB+:PART_W]
          : c_word_reg[PART_LSB+:PART_W];
    end
  endgenerate

  // Quarantine flags
  reg [SETS-1:0] quarantine_reg;
  wire set_quarantined = quarantine_reg[c_set];
  wire parity_error;
  wire set_bad = set_quarantined || parity_error;

  // Lane E takes the tracker lookup when lane D has nothing at C
  assign trk_look_set  = le_look ? le_c_set : c_set;
  assign trk_look_tag  = le_look ? le_c_tag : c_tag;
  assign trk_look_lane = le_look;
  assign ev_look_set   = c_set;
  assign ev_look_tag   = c_tag;

  // Inverse sets of held victims. Their frames are never chosen again, so each
  // parity error costs at most a few eviction entries.
  reg [REMAP_SETS-1:0] held_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_set_reg <= {REMAP_SETS{1'b0}};
    end else if (ev_held_valid) begin
      held_set_reg[ev_held_cpn[BANK_W+:REMAP_SET_W]] <= 1'b1;
    end
  end

  // Lines of a locked frame are never victims. After the commit the inverse
  // table names the arriving page, so such a line would be written back to
  // the wrong OS address.
  reg [WAYS-1:0] locked_ways;

  // The lock frames are compared with the operation's frame and set at B,
  // and their tags registered, so C only compares the way tags with flops. A
  // lock set while the operation is at B is missed, as if the operation had
  // passed C before it, which the drain wait covers. Parking still checks
  // the lock valid at C, so nothing parks after an unlock.
  reg [1:0] c_lock_frame_reg;
  reg [1:0] c_lock_set_reg;
  reg [TAG_W-1:0] c_lock_tag_reg[0:1];

  always @(posedge clk) begin : lock_compare
    integer f;
    reg [CPN_W-1:0] frame;
    reg [LINE_ADDR_W-1:0] index_addr;
    index_addr = {LINE_ADDR_W{1'b0}};
    index_addr[LINE_IN_PAGE_W-1:0] = b_set[LINE_IN_PAGE_W-1:0];
    for (f = 0; f < 2; f = f + 1) begin
      frame = lock_frame[f*CPN_W+:CPN_W];
      c_lock_frame_reg[f] <= b_cpn == frame;
      c_lock_set_reg[f] <= lock_valid[f] && frame[BANK_W-1:0] == bank_id && set_of(
          index_addr, frame
      ) == b_set;
      c_lock_tag_reg[f] <= tag_of(frame);
    end
  end

  always @(*) begin : locked_lines
    integer f;
    integer w;
    locked_ways = {WAYS{1'b0}};
    for (f = 0; f < 2; f = f + 1) begin
      if (c_lock_set_reg[f]) begin
        for (w = 0; w < WAYS; w = w + 1) begin
          if (c_word[w*TAG_ENTRY_W] && c_word[w*TAG_ENTRY_W+E_TAG_LSB+:TAG_W] == c_lock_tag_reg[f]) begin
            locked_ways[w] = 1'b1;
          end
        end
      end
    end
  end

  // The busy and reserved ways are looked up at B, so that C starts the
  // victim choice from flops. The tracker counts in its command of the same
  // cycle, and the engine holds the way that the mover's table gains in the
  // cycle between, so C still skips every way it did before.
  reg [WAYS-1:0] c_rsv_ways_reg;

  always @(posedge clk) begin
    c_rsv_ways_reg <= rsv_ways;
  end

  assign rsv_set = b_set;
  assign trk_busy_set = {le_b_set, b_set};
  assign trk_busy_tag = {le_b_tag, tag_of(b_cpn)};

  // Busy ways of each lane's set, registered here rather than in the
  // tracker so that their path through the victim entry to the eviction
  // allocation starts from a flop of this unit. A line only turns busy
  // through a tracker command, so the command of this cycle is added.
  localparam [TRK_STATE_W-1:0] T_FREE = 4'd0;
  localparam [TRK_STATE_W-1:0] T_MISS = 4'd1;
  localparam [TRK_STATE_W-1:0] T_RESV = 4'd9;

  wire cmd_busy = trk_cmd_valid && trk_cmd_state != T_FREE && trk_cmd_state != T_RESV
      && trk_cmd_state != T_MISS;
  reg [2*WAYS-1:0] c_busy_ways_reg;

  always @(posedge clk) begin : busy_ways_at_c
    integer p;
    reg [WAYS-1:0] ways;
    for (p = 0; p < 2; p = p + 1) begin
      ways = trk_busy_ways[p*WAYS+:WAYS];
      if (cmd_busy && trk_cmd_set == trk_busy_set[p*SET_W+:SET_W]) begin
        ways[trk_cmd_way] = 1'b1;
      end
      c_busy_ways_reg[p*WAYS+:WAYS] <= ways;
    end
  end

  // Way decode and victim choice
  wire [WAYS-1:0] way_valid;
  wire hit;
  wire [WAY_W-1:0] hit_way;
  wire [WAYS-1:0] hit_select;
  wire victim_found;
  wire [WAY_W-1:0] victim_way;
  wire [TAG_ENTRY_W-1:0] victim_entry;
  wire victim_needs_evict;
  wire victim_stuck;
  wire [PLRU_W-1:0] plru_next;
  wire plru_touch;
  wire [WAY_W-1:0] plru_touch_way;

  zl2_tagdir_victim #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W)
  ) u_victim (
      .word(c_word),
      .set(c_set),
      .tag(c_tag),
      .held_sets(held_set_reg),
      .busy_ways(c_busy_ways_reg[0+:WAYS]),
      .reserved_ways(c_rsv_ways_reg | eng_held_ways | locked_ways),
      .touch_valid(plru_touch),
      .touch_way(plru_touch_way),
      .way_valid(way_valid),
      .hit(hit),
      .hit_way(hit_way),
      .hit_select(hit_select),
      .parity_error(parity_error),
      .victim_found(victim_found),
      .victim_way(victim_way),
      .victim_entry(victim_entry),
      .victim_needs_evict(victim_needs_evict),
      .victim_stuck(victim_stuck),
      .plru_next(plru_next)
  );

  // Directory decision
  wire lock_hit;
  wire [WAY_W-1:0] line_way;
  wire [TAG_ENTRY_W-1:0] line_entry;
  wire dec_tag_write;
  wire [TAG_ENTRY_W-1:0] dec_entry;
  wire dec_entry_write;
  wire [WAY_W-1:0] dec_entry_way;
  wire dec_data_read;
  wire [WAY_W-1:0] dec_data_way;
  wire dec_data_write;
  wire dec_from_land;
  wire dec_respond_data;
  wire [STATE_W-1:0] dec_grant;
  wire dec_err;
  wire dec_victim;
  wire dec_trk;
  wire [TRK_W-1:0] dec_trk_index;
  wire dec_trk_take;
  wire [TRK_STATE_W-1:0] dec_trk_state;
  wire [OP_W-1:0] dec_trk_op;
  wire [NUM_CORES-1:0] dec_snoop_mask;
  wire dec_snoop_down;
  wire dec_link_valid;
  wire dec_fwd;
  wire dec_home;
  wire [CF_W-1:0] dec_fwd_flit;
  wire dec_rsp;
  wire [CF_W-1:0] dec_rsp_flit;
  // dec_park is read only by the bound checker, which compares it with the
  // early dec_park_go
  // verilator lint_off UNUSEDSIGNAL
  wire dec_park;
  // verilator lint_on UNUSEDSIGNAL
  wire dec_park_go;
  wire [2:0] dec_action;
  wire [TRK_W-1:0] dec_wait;
  wire [1:0] dec_fill_code;
  wire dec_local_hit;
  wire dec_remote_hit;
  wire dec_miss;
  wire dec_access;
  wire dec_access_hit;
  wire dec_ecc_done;
  wire dec_ecc_retry;
  wire dec_maint;
  wire [1:0] dec_maint_code;
  wire dec_maint_found;
  wire dec_maint_poisoned;
  wire [MAINT_CAUSE_W-1:0] dec_maint_cause;
  wire dec_maint_copy;
  wire dec_maint_drop;
  wire dec_maint_way_valid;
  wire dec_victim_nodata;
  wire [TAG_W-1:0] dec_maint_way_tag;
  wire dec_maint_ev_full;

  // While a maintenance command waits in a slot, and from a pass that a full
  // buffer sent back until its next pass, every other operation sees a free
  // eviction entry only when two are free, so the command gets the next entry
  // that frees. A command sent back to its slot is also put first by stage A
  // and the slots. A replayed one is not, because it has no slot.
  reg ev_keep_reg;
  reg ev_keep_slot_reg;
  reg ev_free_two;
  wire maint_pass = c_valid_reg && c_kind_reg == K_REQ && c_op_reg == OP_MAINT;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_keep_reg <= 1'b0;
      ev_keep_slot_reg <= 1'b0;
    end else if (maint_pass) begin
      ev_keep_reg <= dec_maint_ev_full;
      ev_keep_slot_reg <= dec_maint_ev_full && !c_replay;
    end
  end

  always @(*) begin : free_entries
    integer i;
    integer free;
    free = 0;
    for (i = 0; i < EVICT_ENTRIES; i = i + 1) begin
      free = free + (ev_busy[i] ? 0 : 1);
    end
    ev_free_two = free >= 2;
  end

  wire ev_free_demand = ev_free_valid && (!(maint_waiting || ev_keep_reg) || ev_free_two);
  assign maint_kept = ev_keep_slot_reg && ev_free_valid;

  zl2_tagdir_decide #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W)
  ) u_decide (
      .bank_id(bank_id),
      .c_valid_reg(c_valid_reg),
      .c_kind_reg(c_kind_reg),
      .c_op_reg(c_op_reg),
      .c_core_reg(c_core_reg),
      .c_txn_reg(c_txn_reg),
      .c_addr_reg(c_addr_reg),
      .c_cpn_reg(c_cpn_reg),
      .c_aux_reg(c_aux_reg),
      .c_way_reg(c_way_reg),
      .c_grant_reg(c_grant_reg),
      .c_err_reg(c_err_reg),
      .c_flag_reg(c_flag_reg),
      .c_link_valid_reg(c_link_valid_reg),
      .c_tracker_reg(c_tracker_reg),
      .c_tag(c_tag),
      .c_word(c_word),
      .way_valid(way_valid),
      .hit(hit),
      .hit_way(hit_way),
      .hit_select(hit_select),
      .victim_found(victim_found),
      .victim_way(victim_way),
      .victim_needs_evict(victim_needs_evict),
      .victim_stuck(victim_stuck),
      .set_bad(set_bad),
      .trk_look_match(trk_look_match),
      .trk_look_index(trk_look_index),
      .trk_look_miss_record(trk_look_miss_record),
      .trk_look_core(trk_look_core),
      .trk_look_txn(trk_look_txn),
      .trk_look_kind(trk_look_kind),
      .trk_look_store(trk_look_store),
      .trk_take_valid(trk_take_valid),
      .trk_take_index(trk_take_index),
      .trk_free_valid(trk_free_valid),
      .trk_free_index(trk_free_index),
      .ev_look_match(ev_look_match),
      .ev_look_index(ev_look_index),
      .ev_free_valid(ev_free_demand),
      .ev_free_maint(ev_free_valid),
      .lk_rsp_stale(lk_rsp_stale),
      .lk_rsp_fwd_cpn(lk_rsp_fwd_cpn),
      .lk_rsp_error(lk_rsp_error),
      .lock_hit(lock_hit),
      .park_ready(park_ready),
      .fwd_push_ready(fwd_push_ready),
      .home_push_ready(home_push_ready),
      .rsp_push_ready(rsp_push_ready),
      .ecc_requester_reg(ecc_requester),
      .ecc_reader_reg(ecc_reader),
      .ecc_room(ecc_room),
      .ecc_line_queued(ecc_line_queued),
      .ecc_tracker_reg(ecc_tracker),
      .ecc_link_reg(ecc_link),
      .line_way(line_way),
      .line_entry(line_entry),
      .plru_touch(plru_touch),
      .plru_touch_way(plru_touch_way),
      .dec_tag_write(dec_tag_write),
      .dec_entry(dec_entry),
      .dec_entry_write(dec_entry_write),
      .dec_entry_way(dec_entry_way),
      .dec_data_read(dec_data_read),
      .dec_data_way(dec_data_way),
      .dec_data_write(dec_data_write),
      .dec_from_land(dec_from_land),
      .dec_respond_data(dec_respond_data),
      .dec_grant(dec_grant),
      .dec_err(dec_err),
      .dec_victim(dec_victim),
      .dec_trk(dec_trk),
      .dec_trk_index(dec_trk_index),
      .dec_trk_take(dec_trk_take),
      .dec_trk_state(dec_trk_state),
      .dec_trk_op(dec_trk_op),
      .dec_snoop_mask(dec_snoop_mask),
      .dec_snoop_down(dec_snoop_down),
      .dec_link_valid(dec_link_valid),
      .dec_fwd(dec_fwd),
      .dec_home(dec_home),
      .dec_fwd_flit(dec_fwd_flit),
      .dec_rsp(dec_rsp),
      .dec_rsp_flit(dec_rsp_flit),
      .dec_park(dec_park),
      .dec_park_go(dec_park_go),
      .dec_action(dec_action),
      .dec_wait(dec_wait),
      .dec_fill_code(dec_fill_code),
      .dec_local_hit(dec_local_hit),
      .dec_remote_hit(dec_remote_hit),
      .dec_miss(dec_miss),
      .dec_access(dec_access),
      .dec_access_hit(dec_access_hit),
      .dec_ecc_done(dec_ecc_done),
      .dec_ecc_retry(dec_ecc_retry),
      .dec_maint(dec_maint),
      .dec_maint_code(dec_maint_code),
      .dec_maint_found(dec_maint_found),
      .dec_maint_poisoned(dec_maint_poisoned),
      .dec_maint_cause(dec_maint_cause),
      .dec_maint_copy(dec_maint_copy),
      .dec_maint_drop(dec_maint_drop),
      .dec_maint_way_valid(dec_maint_way_valid),
      .dec_maint_way_tag(dec_maint_way_tag),
      .dec_victim_nodata(dec_victim_nodata),
      .dec_maint_ev_full(dec_maint_ev_full)
  );

  // Set word to write back
  reg [ SET_WORD_W-1:0] new_word;
  reg [TAG_ENTRY_W-1:0] entry_with_parity;

  always @(*) begin
    entry_with_parity = dec_entry;
    entry_with_parity[E_PARITY] = 1'b0;
    entry_with_parity[E_PARITY] = ^entry_with_parity;
    new_word = c_word;
    if (dec_entry_write) begin
      new_word[dec_entry_way*TAG_ENTRY_W+:TAG_ENTRY_W] = entry_with_parity;
    end
    new_word[PLRU_LSB+:PLRU_W] = plru_next;
  end

  wire is_req = c_kind_reg == K_REQ;
  wire is_merged = c_kind_reg == K_MERGED;
  wire slot_op = c_valid_reg && is_req && !c_replay;
  wire slot_done = slot_op && dec_action == A_FREE;
  wire fill_op = c_valid_reg && (c_kind_reg == K_INSTALL || is_merged);
  wire fill_done = fill_op && dec_fill_code != RES_REPLAY;
  wire replay_op = c_valid_reg && c_replay;
  wire replay_done = replay_op && dec_action == A_FREE;
  wire commit = c_valid_reg && (!slot_op || slot_done) && (!fill_op || fill_done)
      && (!replay_op || replay_done) && !dec_ecc_retry;
  wire nack = fill_op && dec_fill_code == RES_NACK;
  wire go = commit && !nack;

  wire c_wr_valid = go && dec_tag_write;

  // Lane D's tag write at C comes from demand or from an install, never both
  wire d_writer_valid = c_wr_valid || ld_tag_wr_valid;
  wire [SET_W-1:0] d_writer_set = ld_tag_wr_valid ? ld_tag_wr_set : c_set;
  wire [SET_WORD_W-1:0] d_writer_word = ld_tag_wr_valid ? ld_tag_wr_word : new_word;

  assign last_wr_hit = (c_wr_valid && b_set == c_set)
      || (ld_tag_wr_valid && b_set == ld_tag_wr_set) || (le_c_wr_valid && b_set == le_c_wr_set);

  always @(posedge clk) begin
    last_wr_word_reg <= (c_wr_valid && b_set == c_set) ? new_word
        : (ld_tag_wr_valid && b_set == ld_tag_wr_set) ? ld_tag_wr_word : le_c_wr_word;
  end

  // Tag writes of both lanes, registered here and placed in the write buffer
  // in the next cycle. The set word is the last thing stage C builds, so it
  // ends at a flop and not in the array.
  reg tag_wr_valid_reg;
  reg [SET_W-1:0] tag_wr_set_reg;
  reg [SET_WORD_W-1:0] tag_wr_word_reg;
  reg tag_le_wr_valid_reg;
  reg [SET_W-1:0] tag_le_wr_set_reg;
  reg [SET_WORD_W-1:0] tag_le_wr_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_wr_valid_reg <= 1'b0;
      tag_le_wr_valid_reg <= 1'b0;
    end else begin
      tag_wr_valid_reg <= d_writer_valid;
      tag_le_wr_valid_reg <= le_c_wr_valid;
    end
    tag_wr_set_reg <= d_writer_set;
    tag_wr_word_reg <= d_writer_word;
    tag_le_wr_set_reg <= le_c_wr_set;
    tag_le_wr_word_reg <= le_c_wr_word;
  end

  assign tag_wr_valid = tag_wr_valid_reg;
  assign tag_wr_set = tag_wr_set_reg;
  assign tag_wr_word = tag_wr_word_reg;
  assign tag_le_wr_valid = tag_le_wr_valid_reg;
  assign tag_le_wr_set = tag_le_wr_set_reg;
  assign tag_le_wr_word = tag_le_wr_word_reg;

  // Any parity error found in a set read quarantines that set
  wire parity_new = c_valid_reg && parity_error && !set_quarantined;

  always @(posedge clk) begin
    if (!rst_n) begin
      quarantine_reg <= {SETS{1'b0}};
    end else begin
      if (parity_new) begin
        quarantine_reg[c_set] <= 1'b1;
      end
      if (le_quarantine) begin
        quarantine_reg[le_c_set] <= 1'b1;
      end
      if (ld_quarantine) begin
        quarantine_reg[ld_c_set] <= 1'b1;
      end
    end
  end

  assign quarantined = |quarantine_reg;

  // Requests to a locked frame park, and reserved ways of the set are skipped
  wire [STOP_W-1:0] own_bank_wide = widen_bank(bank_id);
  wire [  EP_W-1:0] own_ep = bank_ep(own_bank_wide);

  assign lock_hit = |(lock_valid & c_lock_frame_reg);

  assign park_valid = dec_park_go;
  assign park_flit = {
    LANE_REQ, own_ep, own_ep, c_op_reg, c_core_reg, c_txn_reg, c_addr_reg, c_cpn_reg, c_aux_reg
  };

  // Tracker write. A replayed tracker pass goes back to T_DONE or T_WB_READY.
  wire trk_replay = c_valid_reg && (c_kind_reg == K_COMPLETE) && dec_trk_state == T_DONE;
  // Lane E writes the tracker only in a cycle in which lane D has nothing
  // at C, so le_trk_valid never meets a lane-D command. An install in lane D
  // has lane D's command port, and demand has nothing at C beside it. The
  // two engine commands are merged first, so demand's late fields pass one
  // mux as before.
  wire eng_trk = le_trk_valid || ld_trk_valid;
  wire [SET_W-1:0] eng_trk_set = le_trk_valid ? le_c_set : ld_c_set;
  wire [TAG_W-1:0] eng_trk_tag = le_trk_valid ? le_c_tag : tag_of(ld_trk_cpn);
  wire [TRK_W-1:0] eng_trk_index = le_trk_valid ? le_trk_index : ld_trk_index;
  wire [TRK_STATE_W-1:0] eng_trk_state = le_trk_valid ? le_trk_state : ld_trk_state;
  wire [WAY_W-1:0] eng_trk_way = le_trk_valid ? le_trk_way : ld_trk_way;
  wire [LINE_ADDR_W-1:0] eng_trk_addr = le_trk_valid ? le_trk_addr : ld_trk_addr;
  wire [CPN_W-1:0] eng_trk_cpn = le_trk_valid ? le_trk_cpn : ld_trk_cpn;
  wire [CORE_W-1:0] eng_trk_core = le_trk_valid ? le_trk_core : ld_trk_core;
  wire [TXN_W-1:0] eng_trk_txn = le_trk_valid ? le_trk_txn : ld_trk_txn;
  wire [OP_W-1:0] eng_trk_op = le_trk_valid ? le_trk_op : ld_trk_op;

  assign trk_cmd_valid = (go && dec_trk) || trk_replay || eng_trk;
  assign trk_cmd_index = eng_trk ? eng_trk_index : dec_trk_index;
  assign trk_cmd_state = eng_trk ? eng_trk_state : dec_trk_state;
  assign trk_cmd_store = (le_trk_valid && le_trk_store) || (ld_trk_valid && ld_trk_store);
  assign trk_cmd_take = !eng_trk && dec_trk_take;
  assign trk_cmd_set = eng_trk ? eng_trk_set : c_set;
  assign trk_cmd_tag = eng_trk ? eng_trk_tag : c_tag;
  assign trk_cmd_way = eng_trk ? eng_trk_way : (c_kind_reg == K_INSTALL) ? victim_way : line_way;
  assign trk_cmd_addr = eng_trk ? eng_trk_addr : c_addr_reg;
  assign trk_cmd_cpn = eng_trk ? eng_trk_cpn : c_cpn_reg;
  assign trk_cmd_core = eng_trk ? eng_trk_core : c_core_reg;
  assign trk_cmd_txn = eng_trk ? eng_trk_txn : c_txn_reg;
  assign trk_cmd_op = eng_trk ? eng_trk_op : dec_trk_op;
  assign trk_cmd_grant = eng_trk ? STATE_I : dec_grant;
  assign trk_cmd_err = dec_err && !eng_trk;
  assign trk_cmd_snoop_mask = eng_trk ? {NUM_CORES{1'b0}} : dec_snoop_mask;
  assign trk_cmd_snoop_down = dec_snoop_down && !eng_trk;
  assign trk_cmd_link_valid = dec_link_valid && !eng_trk;
  assign trk_cmd_link_fill = fill_op ? c_src_reg[FILL_IDX_W-1:0] : c_link_fill_reg;

  // Lane E allocates only in a cycle in which lane D has nothing at C, and
  // an install in lane D allocates as lane D's operation
  wire eng_ev = le_ev_valid || ld_ev_valid;
  wire [SET_W-1:0] eng_ev_set = le_ev_valid ? le_c_set : ld_c_set;
  wire [TAG_W-1:0] eng_ev_tag = le_ev_valid ? le_ev_tag : ld_ev_tag;
  wire [NUM_CORES-1:0] eng_ev_sharers = le_ev_valid ? le_ev_sharers : ld_ev_sharers;
  wire eng_ev_dirty = le_ev_valid ? le_ev_dirty : ld_ev_dirty;
  wire [LINE_ADDR_W-1:0] eng_ev_addr = le_ev_valid ? le_ev_addr : ld_ev_addr;

  assign ev_alloc_valid = (go && dec_victim) || eng_ev;
  assign ev_alloc_index = ev_free_index;
  assign ev_alloc_set = eng_ev ? eng_ev_set : c_set;
  wire [TAG_ENTRY_W-1:0] leaving_entry = (c_kind_reg == K_INSTALL) ? victim_entry : line_entry;
  assign ev_alloc_tag = eng_ev ? eng_ev_tag : leaving_entry[E_TAG_LSB+:TAG_W];
  assign ev_alloc_sharers = eng_ev ? eng_ev_sharers
      : dec_maint_copy ? {NUM_CORES{1'b0}} : leaving_entry[E_SHARERS_LSB+:NUM_CORES];
  assign ev_alloc_dirty = eng_ev ? eng_ev_dirty : leaving_entry[E_DIRTY];
  assign ev_alloc_poison = (le_ev_valid && le_ev_poison) || (ld_ev_valid && ld_ev_poison);
  assign ev_alloc_addr_valid = (le_ev_valid && le_ev_addr_valid)
      || (ld_ev_valid && ld_ev_addr_valid) || dec_maint;
  assign ev_alloc_addr = eng_ev ? eng_ev_addr : c_addr_reg;
  assign ev_alloc_maint = dec_maint && !eng_ev;
  assign ev_alloc_drop = dec_maint_drop && !eng_ev;
  assign ev_alloc_nodata = dec_victim_nodata && !eng_ev;
  assign ev_alloc_wake_valid = dec_maint_copy && !eng_ev;
  assign ev_alloc_wake_index = dec_trk_index;

  assign fwd_push_valid = go && dec_fwd && !dec_home;
  assign fwd_push_flit = dec_fwd_flit;
  assign home_push_valid = go && dec_fwd && dec_home;
  assign home_push_flit = dec_fwd_flit;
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

  wire [WAY_W-1:0] data_way = dec_data_way;

  assign rd_valid = go && dec_data_read;
  assign rd_set = c_set;
  assign rd_way = data_way;

  // Fill data for an install lives at the fill entry, other data at the
  // tracker entry.
  assign land_rd_valid = go && dec_from_land;
  assign land_rd_index = (c_kind_reg == K_INSTALL)
      ? TRACKER_ENTRIES[LAND_W-1:0] + {{(LAND_W - FILL_IDX_W) {1'b0}}, c_src_reg[FILL_IDX_W-1:0]}
      : {{(LAND_W - TRK_W) {1'b0}}, c_tracker_reg};

  // D, E and F stages. Lane E's eviction data comes at F only after a
  // lane-E allocation, which lane D did not make in the same cycle.
  wire [LINE_BITS-1:0] land_wr_data;
  wire read_ev_valid;
  wire [EV_W-1:0] read_ev_index;
  wire [LINE_BITS-1:0] read_ev_line;
  wire read_ev_bad;

  // An install in lane D writes at D and sends its eviction line at F in
  // the slot that demand left empty
  wire read_wr_valid;
  wire [SET_W-1:0] read_wr_set;
  wire [WAY_W-1:0] read_wr_way;

  assign wr_valid = read_wr_valid || ld_wr_valid;
  assign wr_set = ld_wr_valid ? ld_wr_set : read_wr_set;
  assign wr_way = ld_wr_valid ? ld_wr_way : read_wr_way;
  assign wr_data = ld_wr_valid ? ld_wr_data : land_wr_data;
  assign ev_data_valid = read_ev_valid || le_ev_data_valid || ld_ev_data_valid;
  assign ev_data_index = le_ev_data_valid ? le_ev_data_index
      : ld_ev_data_valid ? ld_ev_data_index : read_ev_index;
  assign ev_data_line = le_ev_data_valid ? le_ev_data_line
      : ld_ev_data_valid ? ld_ev_data_line : read_ev_line;
  assign ev_data_bad = le_ev_data_valid ? le_ev_data_bad
      : ld_ev_data_valid ? ld_ev_data_bad : read_ev_bad;

  // Uncorrectable errors logged without a repair pass of the readout
  wire log_ecc = dec_maint && dec_victim && !dec_maint_copy && !line_entry[E_POISON];

  zl2_tagdir_readout #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_readout (
      .clk(clk),
      .rst_n(rst_n),
      .c_go(go),
      .c_data(dec_respond_data),
      .c_write(dec_data_write),
      .c_from_land(dec_from_land),
      .c_victim(dec_victim && !dec_victim_nodata),
      .c_victim_index(ev_free_index),
      .c_set(c_set),
      .c_way(data_way),
      .c_core(c_core_reg),
      .c_txn(c_txn_reg),
      .c_addr(c_addr_reg),
      .c_cpn(c_cpn_reg),
      .c_grant(dec_grant),
      .c_err(dec_err),
      .c_check_ecc(dec_data_read && (!dec_victim || dec_maint_copy)),
      .c_log_ecc(log_ecc),
      .c_dirty(line_entry[E_DIRTY]),
      .c_tracker(dec_trk_index),
      .c_link(dec_link_valid),
      .d_data(d_data),
      .e_data(e_data),
      .f_data(f_data),
      .ecc_take(pick_ecc),
      .ecc_decided(c_valid_reg && c_kind_reg == K_ECC),
      .ecc_done(c_valid_reg && c_kind_reg == K_ECC && dec_ecc_done),
      .trk_retire(trk_retire),
      .ev_release(ev_release),
      .ecc_valid(ecc_valid),
      .ecc_way(ecc_way),
      .ecc_addr(ecc_addr),
      .ecc_cpn(ecc_cpn),
      .ecc_requester(ecc_requester),
      .ecc_reader(ecc_reader),
      .ecc_core(ecc_core),
      .ecc_txn(ecc_txn),
      .ecc_tracker(ecc_tracker),
      .ecc_link(ecc_link),
      .ecc_room(ecc_room),
      .ecc_line_queued(ecc_line_queued),
      .land_rd_line(land_rd_line),
      .rd_rsp_data(rd_rsp_data),
      .rd_rsp_uncorrectable(rd_rsp_uncorrectable),
      .wr_valid(read_wr_valid),
      .wr_set(read_wr_set),
      .wr_way(read_wr_way),
      .wr_data(land_wr_data),
      .dat_push_valid(dat_push_valid),
      .dat_push_entry(dat_push_entry),
      .ev_data_valid(read_ev_valid),
      .ev_data_index(read_ev_index),
      .ev_data_line(read_ev_line),
      .ev_data_bad(read_ev_bad),
      .f_err_valid(f_err_valid),
      .f_err_addr(f_err_addr)
  );

  // Engine operations
  zl2_tagdir_engine #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .eop_valid(eop_valid),
      .eop_ready(eop_ready),
      .eop_kind(eop_kind),
      .eop_id(eop_id),
      .eop_set(eop_set),
      .eop_way(eop_way),
      .eop_addr(eop_addr),
      .eop_install_addr(eop_install_addr),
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
      .eop2_rsp_valid(eop2_rsp_valid),
      .eop2_rsp_kind(eop2_rsp_kind),
      .eop2_rsp_id(eop2_rsp_id),
      .eop2_rsp_retry(eop2_rsp_retry),
      .eop2_rsp_ok(eop2_rsp_ok),
      .eop2_rsp_way(eop2_rsp_way),
      .eop2_rsp_quarantined(eop2_rsp_quarantined),
      .eng_valid(eng_valid),
      .eng_replay(eng_replay),
      .eng_flit(eng_flit),
      .eng_take(eng_take),
      .c_replay(c_replay),
      .replay_free(dec_action == A_FREE),
      .le_valid(le_valid),
      .le_addr(le_addr),
      .le_cpn(le_cpn),
      .le_sub_busy(le_sub_busy),
      .le_d_sub(le_d_sub),
      .le_room(le_room),
      .le_b_valid(le_b_valid),
      .le_b_may_write(le_b_may_write),
      .le_b_sub(le_b_sub),
      .le_c_valid(le_c_valid),
      .le_take(le_take),
      .le_tag_rd_word(tag_le_rd_word),
      .ld_valid(ld_valid),
      .ld_addr(ld_addr),
      .ld_cpn(ld_cpn),
      .ld_take(ld_take),
      .ld_b_valid(ld_b_valid),
      .ld_b_may_write(ld_b_may_write),
      .ld_b_sub(ld_b_sub),
      .ld_c_valid(ld_c_valid),
      .ld_tag_rd_word(tag_rd_word),
      .ld_tag_wr_valid(ld_tag_wr_valid),
      .ld_tag_wr_set(ld_tag_wr_set),
      .ld_tag_wr_word(ld_tag_wr_word),
      .ld_quarantine(ld_quarantine),
      .ld_c_set(ld_c_set),
      .ld_trk_valid(ld_trk_valid),
      .ld_trk_index(ld_trk_index),
      .ld_trk_state(ld_trk_state),
      .ld_trk_store(ld_trk_store),
      .ld_trk_way(ld_trk_way),
      .ld_trk_addr(ld_trk_addr),
      .ld_trk_cpn(ld_trk_cpn),
      .ld_trk_core(ld_trk_core),
      .ld_trk_txn(ld_trk_txn),
      .ld_trk_op(ld_trk_op),
      .ld_ev_valid(ld_ev_valid),
      .ld_ev_tag(ld_ev_tag),
      .ld_ev_sharers(ld_ev_sharers),
      .ld_ev_dirty(ld_ev_dirty),
      .ld_ev_poison(ld_ev_poison),
      .ld_ev_addr_valid(ld_ev_addr_valid),
      .ld_ev_addr(ld_ev_addr),
      .ld_ev_data_valid(ld_ev_data_valid),
      .ld_ev_data_index(ld_ev_data_index),
      .ld_ev_data_line(ld_ev_data_line),
      .ld_ev_data_bad(ld_ev_data_bad),
      .ld_wr_valid(ld_wr_valid),
      .ld_wr_set(ld_wr_set),
      .ld_wr_way(ld_wr_way),
      .ld_wr_data(ld_wr_data),
      .d_c_valid(c_valid_reg),
      .d_c_set(c_set),
      .d_tag_wr_valid(c_wr_valid),
      .d_tag_wr_set(c_set),
      .d_tag_wr_word(new_word),
      .le_tag_wr_valid(le_c_wr_valid),
      .le_tag_wr_set(le_c_wr_set),
      .le_tag_wr_word(le_c_wr_word),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .lock_busy(lock_busy),
      .lock_records(lock_records),
      .quarantine(quarantine_reg),
      .held_sets(held_set_reg),
      .le_quarantine(le_quarantine),
      .le_b_set(le_b_set),
      .le_b_tag(le_b_tag),
      .le_c_set(le_c_set),
      .le_c_tag(le_c_tag),
      .le_look(le_look),
      .trk_look_match(trk_look_match),
      .trk_look_miss_record(trk_look_miss_record),
      .trk_look_index(trk_look_index),
      .trk_look_store(trk_look_store),
      .trk_look_core(trk_look_core),
      .trk_look_txn(trk_look_txn),
      .trk_look_kind(trk_look_kind),
      .trk_busy_ways(c_busy_ways_reg[WAYS+:WAYS]),
      .store_free_valid(trk_store_free_valid),
      .store_free_index(trk_store_free_index),
      .trk_resv_valid(trk_resv_valid),
      .trk_resv_index(trk_resv_index),
      .trk_reserved(trk_reserved),
      .ev_free_valid(ev_free_demand),
      .ev_free_index(ev_free_index),
      .ev_all_held(1'b0),
      .ev_busy(ev_busy),
      .le_trk_valid(le_trk_valid),
      .le_trk_index(le_trk_index),
      .le_trk_state(le_trk_state),
      .le_trk_store(le_trk_store),
      .le_trk_way(le_trk_way),
      .le_trk_addr(le_trk_addr),
      .le_trk_cpn(le_trk_cpn),
      .le_trk_core(le_trk_core),
      .le_trk_txn(le_trk_txn),
      .le_trk_op(le_trk_op),
      .le_ev_valid(le_ev_valid),
      .le_ev_tag(le_ev_tag),
      .le_ev_sharers(le_ev_sharers),
      .le_ev_dirty(le_ev_dirty),
      .le_ev_poison(le_ev_poison),
      .le_ev_addr_valid(le_ev_addr_valid),
      .le_ev_addr(le_ev_addr),
      .le_ev_data_valid(le_ev_data_valid),
      .le_ev_data_index(le_ev_data_index),
      .le_ev_data_line(le_ev_data_line),
      .le_ev_data_bad(le_ev_data_bad),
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
      .held_ways(eng_held_ways),
      .le_err_valid(le_err_valid),
      .le_err_cause(le_err_cause),
      .le_err_addr(le_err_addr),
      .le_err_take(le_err_take)
  );

  // Events
  // The local hit only feeds a counter, so it leaves a cycle late to keep
  // the decision off the unit's output
  reg event_local_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_local_hit_reg <= 1'b0;
    end else begin
      event_local_hit_reg <= go && dec_local_hit;
    end
  end

  assign event_local_hit = event_local_hit_reg;
  assign event_remote_hit = go && dec_remote_hit;
  assign event_miss = go && dec_miss;

  // Demand access served here as the live bank, for the page counters
  assign acc_valid = go && slot_op && dec_access;
  assign acc_cpn = c_cpn_reg;
  assign acc_core = c_core_reg;
  assign acc_hit = dec_access_hit;
  // A lane-E parity error counts when its event leaves the holding register
  assign event_parity = parity_new || (le_err_take && le_err_cause == 4'd1);

  // Maintenance outcome, registered for the bank's maintenance unit
  reg maint_valid_reg;
  reg [1:0] maint_code_reg;
  reg maint_found_reg;
  reg maint_poisoned_reg;
  reg [MAINT_CAUSE_W-1:0] maint_cause_reg;
  reg [LINE_ADDR_W-1:0] maint_addr_reg;
  reg [CPN_W-1:0] maint_cpn_reg;
  reg [CTRL_AUX_W-1:0] maint_aux_reg;
  reg maint_way_valid_reg;
  reg [TAG_W-1:0] maint_way_tag_reg;
  reg [PAGE_W-1:0] maint_occupant_reg;
  reg maint_no_occupant_reg;
  reg [1:0] maint_lock_set_reg;
  reg maint_way_held_reg;
  reg maint_set_locked_reg;

  // Swap state of a probe's way, for zl2_maint
  wire [WAY_W-1:0] maint_way = c_aux_reg[MAINT_AUX_WAY_LSB+:WAY_W];
  wire [WAYS-1:0] mover_ways = c_rsv_ways_reg | eng_held_ways;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_valid_reg <= 1'b0;
    end else begin
      maint_valid_reg <= go && dec_maint;
    end
    maint_code_reg <= dec_maint_code;
    maint_found_reg <= dec_maint_found;
    maint_poisoned_reg <= dec_maint_poisoned;
    maint_cause_reg <= dec_maint_cause;
    maint_addr_reg <= c_addr_reg;
    maint_cpn_reg <= c_cpn_reg;
    maint_aux_reg <= c_aux_reg;
    maint_way_valid_reg <= dec_maint_way_valid;
    maint_way_tag_reg <= dec_maint_way_tag;
    maint_occupant_reg <= lk_rsp_occupant;
    maint_no_occupant_reg <= lk_rsp_no_occupant;
    maint_lock_set_reg <= c_lock_set_reg & lock_valid;
    maint_way_held_reg <= mover_ways[maint_way];
    maint_set_locked_reg <= |locked_ways;
  end

  assign maint_valid = maint_valid_reg;
  assign maint_code = maint_code_reg;
  assign maint_found = maint_found_reg;
  assign maint_poisoned = maint_poisoned_reg;
  assign maint_cause = maint_cause_reg;
  assign maint_addr = maint_addr_reg;
  assign maint_cpn = maint_cpn_reg;
  assign maint_aux = maint_aux_reg;
  assign maint_way_valid = maint_way_valid_reg;
  assign maint_way_tag = maint_way_tag_reg;
  assign maint_occupant = maint_occupant_reg;
  assign maint_no_occupant = maint_no_occupant_reg;
  assign maint_lock_set = maint_lock_set_reg;
  assign maint_way_held = maint_way_held_reg;
  assign maint_set_locked = maint_set_locked_reg;

  // Lane-E events wait for a cycle in which no demand event and nothing else
  // uses the error port, so every lane-E event gets a log entry of its own
  assign le_err_take = le_err_valid && !parity_new && !f_err_valid && !err_port_busy;
  assign err_valid = parity_new || le_err_take;
  assign err_cause = parity_new ? 4'd1 : le_err_cause;
  assign err_addr = parity_new ? c_addr_reg : le_err_addr;
  assign ecc_err_valid = f_err_valid;
  assign ecc_err_addr = f_err_addr;

endmodule
