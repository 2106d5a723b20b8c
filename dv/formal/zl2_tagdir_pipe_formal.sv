// Proof harness of zl2_tagdir_pipe: both lanes write back only legal set words
module zl2_tagdir_pipe_formal #(
    parameter NUM_BANKS = 2,
    parameter BANK_BYTES = 65536,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 16,
    parameter BANK_ID = 0
) (
    input clk,
    input rst_n
);

  `include "zl2_defs.vh"

  localparam SET_WORD_W = WAYS * TAG_ENTRY_W + 15;
  localparam WBUF_DEPTH = 12;
  localparam SLOT_W = 3;
  localparam LAND_W = $clog2(TRACKER_ENTRIES + NUM_BANKS);
  localparam DAT_DEPTH = 7;
  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;
  localparam EV_W = 3;
  localparam FILL_IDX_W = BANK_W;
  localparam WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);
  localparam DAT_COUNT_W = $clog2(DAT_DEPTH + 1);
  localparam DAT_ENTRY_W = CORE_W + TXN_W + LINE_ADDR_W + CPN_W + STATE_W + 1 + LINE_BITS;

  // Every input is free unless an assumption below constrains it
  (* anyseq *) reg array_ready;
  (* anyseq *) reg slot_valid;
  (* anyseq *) reg [SLOT_W-1:0] slot_index;
  (* anyseq *) reg [CF_W-1:0] slot_flit;
  wire slot_take;
  wire res_slot_valid;
  wire [SLOT_W-1:0] res_slot_index;
  wire [2:0] res_slot_action;
  wire [TRK_W-1:0] res_slot_wait;
  (* anyseq *) reg trk_op_valid;
  (* anyseq *) reg [TRK_W-1:0] trk_op_index;
  (* anyseq *) reg trk_op_wbdata;
  (* anyseq *) reg [WAY_W-1:0] trk_op_way;
  (* anyseq *) reg [LINE_ADDR_W-1:0] trk_op_addr;
  (* anyseq *) reg [CPN_W-1:0] trk_op_cpn;
  (* anyseq *) reg [CORE_W-1:0] trk_op_core;
  (* anyseq *) reg [TXN_W-1:0] trk_op_txn;
  (* anyseq *) reg [OP_W-1:0] trk_op_op;
  (* anyseq *) reg [STATE_W-1:0] trk_op_grant;
  (* anyseq *) reg trk_op_err;
  (* anyseq *) reg trk_op_dirty_data;
  (* anyseq *) reg trk_op_link_valid;
  (* anyseq *) reg [FILL_IDX_W-1:0] trk_op_link_fill;
  wire trk_op_take;
  wire [SET_W-1:0] trk_look_set;
  wire [TAG_W-1:0] trk_look_tag;
  (* anyseq *) reg trk_look_match;
  (* anyseq *) reg [TRK_W-1:0] trk_look_index;
  (* anyseq *) reg trk_look_miss_record;
  (* anyseq *) reg [CORE_W-1:0] trk_look_core;
  (* anyseq *) reg [TXN_W-1:0] trk_look_txn;
  (* anyseq *) reg [REQ_KIND_W-1:0] trk_look_kind;
  (* anyseq *) reg [2*WAYS-1:0] trk_busy_ways;
  wire [2*SET_W-1:0] trk_busy_set;
  (* anyseq *) reg trk_look_store;
  (* anyseq *) reg trk_take_valid;
  (* anyseq *) reg [TRK_W-1:0] trk_take_index;
  (* anyseq *) reg trk_store_free_valid;
  (* anyseq *) reg [TRK_W-1:0] trk_store_free_index;
  (* anyseq *) reg trk_free_valid;
  (* anyseq *) reg [TRK_W-1:0] trk_free_index;
  (* anyseq *) reg trk_resv_valid;
  (* anyseq *) reg [TRK_W-1:0] trk_resv_index;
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
  (* anyseq *) reg [TRACKER_ENTRIES-1:0] trk_retire;
  (* anyseq *) reg [EVICT_ENTRIES-1:0] ev_release;
  wire [SET_W-1:0] ev_look_set;
  wire [TAG_W-1:0] ev_look_tag;
  (* anyseq *) reg ev_look_match;
  (* anyseq *) reg [EV_W-1:0] ev_look_index;
  (* anyseq *) reg ev_held_valid;
  (* anyseq *) reg [CPN_W-1:0] ev_held_cpn;
  (* anyseq *) reg ev_free_valid;
  (* anyseq *) reg [EV_W-1:0] ev_free_index;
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
  (* anyseq *) reg fill_op_valid;
  (* anyseq *) reg [FILL_IDX_W-1:0] fill_op_index;
  (* anyseq *) reg fill_op_merged;
  (* anyseq *) reg [LINE_ADDR_W-1:0] fill_op_addr;
  (* anyseq *) reg [CPN_W-1:0] fill_op_cpn;
  (* anyseq *) reg [CORE_W-1:0] fill_op_core;
  (* anyseq *) reg [TXN_W-1:0] fill_op_txn;
  (* anyseq *) reg [REQ_KIND_W-1:0] fill_op_kind;
  (* anyseq *) reg fill_op_err;
  (* anyseq *) reg [TRK_W-1:0] fill_op_tracker;
  (* anyseq *) reg fill_op_more;
  wire fill_op_take;
  wire fill_res_valid;
  wire [FILL_IDX_W-1:0] fill_res_index;
  wire [1:0] fill_res_code;
  wire [TRK_W-1:0] fill_res_tracker;
  wire land_rd_valid;
  wire [LAND_W-1:0] land_rd_index;
  (* anyseq *) reg [LINE_BITS-1:0] land_rd_line;
  wire tag_rd_valid;
  wire [SET_W-1:0] tag_rd_set;
  wire tag_wr_valid;
  wire [SET_W-1:0] tag_wr_set;
  wire [SET_WORD_W-1:0] tag_wr_word;
  wire tag_le_rd_valid;
  wire [SET_W-1:0] tag_le_rd_set;
  wire tag_le_wr_valid;
  wire [SET_W-1:0] tag_le_wr_set;
  wire [SET_WORD_W-1:0] tag_le_wr_word;
  (* anyseq *) reg [WBUF_COUNT_W-1:0] wbuf_count;
  wire lk_valid;
  wire [PAGE_W-1:0] lk_page;
  wire [CPN_W-1:0] lk_cpn;
  wire lk_fwd;
  (* anyseq *) reg lk_rsp_valid;
  (* anyseq *) reg lk_rsp_stale;
  (* anyseq *) reg [CPN_W-1:0] lk_rsp_fwd_cpn;
  (* anyseq *) reg lk_rsp_error;
  (* anyseq *) reg [PAGE_W-1:0] lk_rsp_occupant;
  (* anyseq *) reg lk_rsp_no_occupant;
  wire rd_valid;
  wire [SET_W-1:0] rd_set;
  wire [WAY_W-1:0] rd_way;
  (* anyseq *) reg rd_rsp_valid;
  (* anyseq *) reg [LINE_BITS-1:0] rd_rsp_data;
  (* anyseq *) reg rd_rsp_uncorrectable;
  wire le_rd_valid;
  wire [SET_W-1:0] le_rd_set;
  wire [WAY_W-1:0] le_rd_way;
  wire le_rd_poisoned;
  (* anyseq *) reg [LINE_BITS-1:0] le_rd_rsp_data;
  (* anyseq *) reg le_rd_rsp_uncorrectable;
  wire le_wr_valid;
  wire [SET_W-1:0] le_wr_set;
  wire [WAY_W-1:0] le_wr_way;
  wire [LINE_BITS-1:0] le_wr_data;
  wire wr_valid;
  wire [SET_W-1:0] wr_set;
  wire [WAY_W-1:0] wr_way;
  wire [LINE_BITS-1:0] wr_data;
  (* anyseq *) reg scrub_pending;
  wire fwd_push_valid;
  (* anyseq *) reg fwd_push_ready;
  wire [CF_W-1:0] fwd_push_flit;
  wire home_push_valid;
  (* anyseq *) reg home_push_ready;
  wire [CF_W-1:0] home_push_flit;
  wire rsp_push_valid;
  (* anyseq *) reg rsp_push_ready;
  wire [CF_W-1:0] rsp_push_flit;
  wire dat_push_valid;
  wire [DAT_ENTRY_W-1:0] dat_push_entry;
  (* anyseq *) reg [DAT_COUNT_W-1:0] dat_count;
  wire event_local_hit;
  wire event_remote_hit;
  wire event_miss;
  wire acc_valid;
  wire [CPN_W-1:0] acc_cpn;
  wire [CORE_W-1:0] acc_core;
  wire acc_hit;
  wire event_parity;
  wire quarantined;
  wire err_valid;
  wire [3:0] err_cause;
  wire [LINE_ADDR_W-1:0] err_addr;
  wire ecc_err_valid;
  wire [LINE_ADDR_W-1:0] ecc_err_addr;
  (* anyseq *) reg [1:0] lock_valid;
  (* anyseq *) reg [2*CPN_W-1:0] lock_frame;
  (* anyseq *) reg [1:0] lock_busy;
  (* anyseq *) reg [2*LOCK_RECORDS_W-1:0] lock_records;
  (* anyseq *) reg [TRACKER_ENTRIES-1:0] trk_reserved;
  (* anyseq *) reg [EVICT_ENTRIES-1:0] ev_busy;
  (* anyseq *) reg err_port_busy;
  wire park_valid;
  (* anyseq *) reg park_ready;
  wire [CF_W-1:0] park_flit;
  wire [SET_W-1:0] rsv_set;
  (* anyseq *) reg [WAYS-1:0] rsv_ways;
  (* anyseq *) reg eop_valid;
  wire eop_ready;
  (* anyseq *) reg [EOP_KIND_W-1:0] eop_kind;
  (* anyseq *) reg [EOP_ID_W-1:0] eop_id;
  (* anyseq *) reg [SET_W-1:0] eop_set;
  (* anyseq *) reg [WAY_W-1:0] eop_way;
  (* anyseq *) reg [LINE_ADDR_W-1:0] eop_addr;
  (* anyseq *) reg [CPN_W-1:0] eop_cpn;
  (* anyseq *) reg [NUM_CORES-1:0] eop_sharers;
  (* anyseq *) reg eop_owner;
  (* anyseq *) reg eop_dirty;
  (* anyseq *) reg eop_poison;
  (* anyseq *) reg eop_record_valid;
  (* anyseq *) reg [REQ_KIND_W-1:0] eop_record_kind;
  (* anyseq *) reg [CORE_W-1:0] eop_record_core;
  (* anyseq *) reg [TXN_W-1:0] eop_record_txn;
  (* anyseq *) reg eop_line_valid;
  (* anyseq *) reg [LINE_BITS-1:0] eop_line;
  (* anyseq *) reg [CF_W-1:0] eop_flit;
  (* anyseq *) reg [LINE_ADDR_W-1:0] eop_install_addr;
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
  // The second engine port never offers an operation here. Installs from
  // the first port still take lane D and answer on the second channel.
  wire eop2_ready;
  wire eop2_rsp_valid;
  wire [EOP_KIND_W-1:0] eop2_rsp_kind;
  wire [EOP_ID_W-1:0] eop2_rsp_id;
  wire eop2_rsp_retry;
  wire eop2_rsp_ok;
  wire [WAY_W-1:0] eop2_rsp_way;
  wire eop2_rsp_quarantined;
  wire maint_valid;
  wire [1:0] maint_code;
  wire maint_found;
  wire maint_poisoned;
  wire [MAINT_CAUSE_W-1:0] maint_cause;
  wire [LINE_ADDR_W-1:0] maint_addr;
  wire [CPN_W-1:0] maint_cpn;
  wire [CTRL_AUX_W-1:0] maint_aux;
  wire maint_way_valid;
  wire [TAG_W-1:0] maint_way_tag;
  wire [PAGE_W-1:0] maint_occupant;
  wire maint_no_occupant;
  (* anyseq *) reg [SET_WORD_W-1:0] tag_rd_word;
  (* anyseq *) reg [SET_WORD_W-1:0] tag_le_rd_word;

  `include "zl2_tagdir_legal.vh"

  // Reset in the first cycle only
  reg first_reg = 1'b1;
  reg second_reg = 1'b0;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    second_reg <= first_reg;
  end

  always @(*) begin
    if (first_reg) assume (!rst_n);
    else assume (rst_n);
  end

  // The array is not ready in the cycle after reset, stays ready once it is,
  // and gives back a legal word in the cycle after a read (the array task)
  reg ready_reg;
  reg rd_valid_reg;
  reg le_rd_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg <= 1'b0;
      rd_valid_reg <= 1'b0;
      le_rd_valid_reg <= 1'b0;
    end else begin
      ready_reg <= array_ready;
      rd_valid_reg <= tag_rd_valid;
      le_rd_valid_reg <= tag_le_rd_valid;
    end
  end

  // Cores, and the directory states that the mover carries, are legal
  always @(*) begin
    if (second_reg) assume (!array_ready);
    if (ready_reg) assume (array_ready);
    if (rd_valid_reg) assume (word_legal(tag_rd_word));
    if (le_rd_valid_reg) assume (word_legal(tag_le_rd_word));
    assume (slot_flit[CF_CORE_LSB+:CORE_W] < NUM_CORES);
    assume (eop_flit[CF_CORE_LSB+:CORE_W] < NUM_CORES);
    assume (trk_op_core < NUM_CORES);
    assume (fill_op_core < NUM_CORES);
    assume (entry_legal({{(TAG_ENTRY_W - E_OWNER - 1) {1'b0}}, eop_owner, eop_sharers,
                         {TAG_W{1'b0}}, 1'b1}));
  end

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
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(BANK_ID[BANK_W-1:0]),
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
      .trk_look_lane(),
      .trk_look_store(trk_look_store),
      .trk_busy_set(trk_busy_set),
      .trk_busy_tag(),
      .trk_busy_ways(trk_busy_ways),
      .trk_free_valid(trk_free_valid),
      .trk_free_index(trk_free_index),
      .trk_take_valid(trk_take_valid),
      .trk_take_index(trk_take_index),
      .trk_store_free_valid(trk_store_free_valid),
      .trk_store_free_index(trk_store_free_index),
      .trk_resv_valid(trk_resv_valid),
      .trk_resv_index(trk_resv_index),
      .trk_cmd_valid(trk_cmd_valid),
      .trk_cmd_store(),
      .trk_cmd_take(),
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
      .ev_release(ev_release),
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
      .wr_valid(wr_valid),
      .wr_set(wr_set),
      .wr_way(wr_way),
      .wr_data(wr_data),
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
      .acc_valid(acc_valid),
      .acc_cpn(acc_cpn),
      .acc_core(acc_core),
      .acc_hit(acc_hit),
      .event_parity(event_parity),
      .quarantined(quarantined),
      .err_valid(err_valid),
      .err_cause(err_cause),
      .err_addr(err_addr),
      .ecc_err_valid(ecc_err_valid),
      .ecc_err_addr(ecc_err_addr),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .lock_busy(lock_busy),
      .lock_records(lock_records),
      .trk_reserved(trk_reserved),
      .ev_busy(ev_busy),
      .err_port_busy(err_port_busy),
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
      .eop2_valid(1'b0),
      .eop2_ready(eop2_ready),
      .eop2_id({EOP_ID_W{1'b0}}),
      .eop2_set({SET_W{1'b0}}),
      .eop2_way({WAY_W{1'b0}}),
      .eop2_addr({LINE_ADDR_W{1'b0}}),
      .eop2_cpn({CPN_W{1'b0}}),
      .eop2_sharers({NUM_CORES{1'b0}}),
      .eop2_owner(1'b0),
      .eop2_dirty(1'b0),
      .eop2_poison(1'b0),
      .eop2_record_valid(1'b0),
      .eop2_record_kind({REQ_KIND_W{1'b0}}),
      .eop2_record_core({CORE_W{1'b0}}),
      .eop2_record_txn({TXN_W{1'b0}}),
      .eop2_line_valid(1'b0),
      .eop2_line({LINE_BITS{1'b0}}),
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
      .maint_no_occupant(maint_no_occupant)
  );

  // Properties
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      lane_d_word_legal : assert (!tag_wr_valid || word_legal(tag_wr_word));
      lane_e_word_legal : assert (!tag_le_wr_valid || word_legal(tag_le_wr_word));
      reads_after_init : assert (!(tag_rd_valid || tag_le_rd_valid) || array_ready);
      writes_after_init : assert (!(tag_wr_valid || tag_le_wr_valid) || array_ready);
    end
  end

  // Reachability: an owned entry written by each lane, and a set written in
  // two cycles in a row, whose second write starts from the first through
  // the stage B bypass
  function automatic word_owned;
    input [SET_WORD_W-1:0] word;
    integer w;
    begin
      word_owned = 1'b0;
      for (w = 0; w < WAYS; w = w + 1) begin
        if (word[w*TAG_ENTRY_W+E_VALID] && word[w*TAG_ENTRY_W+E_OWNER]) word_owned = 1'b1;
      end
    end
  endfunction

  reg wr_valid_reg;
  reg [SET_W-1:0] wr_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= tag_wr_valid;
    end
    wr_set_reg <= tag_wr_set;
  end

  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      lane_d_writes_owner : cover (tag_wr_valid && word_owned(tag_wr_word));
      lane_e_writes_owner : cover (tag_le_wr_valid && word_owned(tag_le_wr_word));
      lane_d_bypass : cover (wr_valid_reg && tag_wr_valid && tag_wr_set == wr_set_reg);
      lane_e_bypass : cover (wr_valid_reg && tag_le_wr_valid && tag_le_wr_set == wr_set_reg);
    end
  end

endmodule
