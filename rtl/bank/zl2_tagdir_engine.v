// Engine operations of the line mover. An operation waits in a six-entry
// queue, and replays of parked requests go from there down lane D while
// every other operation runs in lane E beside demand, which takes the oldest
// one that fits. In a cycle without demand lane D may also take an install,
// which zl2_tagdir_install runs and answers on the second channel. Lane E
// reads its own
// set word, is decided at stage C by zl2_tagdir_engine_decide and answered at
// stage F with the read data of its own corrector. A lane-E operation that
// needs a port that lane D holds at C is answered retry before it changes
// anything. A clean line whose extraction reads an uncorrectable error is
// evicted by a second pass of our own before its answer goes out. Stages D
// to F, the repair register and the held ways are in zl2_tagdir_engine_answer.
module zl2_tagdir_engine #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SET_WORD_W = 736
) (
    clk,
    rst_n,
    bank_id,
    eop_valid,
    eop_ready,
    eop_kind,
    eop_id,
    eop_set,
    eop_way,
    eop_addr,
    eop_install_addr,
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
    eop2_rsp_valid,
    eop2_rsp_kind,
    eop2_rsp_id,
    eop2_rsp_retry,
    eop2_rsp_ok,
    eop2_rsp_way,
    eop2_rsp_quarantined,
    eng_valid,
    eng_replay,
    eng_flit,
    eng_take,
    c_replay,
    replay_free,
    le_valid,
    le_addr,
    le_cpn,
    le_sub_busy,
    le_d_sub,
    le_room,
    le_b_valid,
    le_b_may_write,
    le_b_sub,
    le_c_valid,
    le_take,
    le_tag_rd_word,
    ld_valid,
    ld_addr,
    ld_cpn,
    ld_take,
    ld_b_valid,
    ld_b_may_write,
    ld_b_sub,
    ld_c_valid,
    ld_tag_rd_word,
    ld_tag_wr_valid,
    ld_tag_wr_set,
    ld_tag_wr_word,
    ld_quarantine,
    ld_c_set,
    ld_trk_valid,
    ld_trk_index,
    ld_trk_state,
    ld_trk_store,
    ld_trk_way,
    ld_trk_addr,
    ld_trk_cpn,
    ld_trk_core,
    ld_trk_txn,
    ld_trk_op,
    ld_ev_valid,
    ld_ev_tag,
    ld_ev_sharers,
    ld_ev_dirty,
    ld_ev_poison,
    ld_ev_addr_valid,
    ld_ev_addr,
    ld_ev_data_valid,
    ld_ev_data_index,
    ld_ev_data_line,
    ld_ev_data_bad,
    ld_wr_valid,
    ld_wr_set,
    ld_wr_way,
    ld_wr_data,
    d_c_valid,
    d_c_set,
    d_tag_wr_valid,
    d_tag_wr_set,
    d_tag_wr_word,
    le_tag_wr_valid,
    le_tag_wr_set,
    le_tag_wr_word,
    lock_valid,
    lock_frame,
    lock_busy,
    lock_records,
    quarantine,
    held_sets,
    le_quarantine,
    le_b_set,
    le_b_tag,
    le_c_set,
    le_c_tag,
    le_look,
    trk_look_match,
    trk_look_miss_record,
    trk_look_index,
    trk_look_store,
    trk_look_core,
    trk_look_txn,
    trk_look_kind,
    trk_busy_ways,
    store_free_valid,
    store_free_index,
    trk_resv_valid,
    trk_resv_index,
    trk_reserved,
    ev_free_valid,
    ev_free_index,
    ev_all_held,
    ev_busy,
    le_trk_valid,
    le_trk_index,
    le_trk_state,
    le_trk_store,
    le_trk_way,
    le_trk_addr,
    le_trk_cpn,
    le_trk_core,
    le_trk_txn,
    le_trk_op,
    le_ev_valid,
    le_ev_tag,
    le_ev_sharers,
    le_ev_dirty,
    le_ev_poison,
    le_ev_addr_valid,
    le_ev_addr,
    le_ev_data_valid,
    le_ev_data_index,
    le_ev_data_line,
    le_ev_data_bad,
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
    held_ways,
    le_err_valid,
    le_err_cause,
    le_err_addr,
    le_err_take
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;
  localparam EV_W = $clog2(EVICT_ENTRIES);
  localparam TRK_COUNT_W = $clog2(TRACKER_ENTRIES + 1);
  localparam REC_W = 1 + REQ_KIND_W + CORE_W + TXN_W;
  localparam PAGE_PART_W = LINE_ADDR_W - LINE_IN_PAGE_W;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  // Operations from the line mover
  input eop_valid;
  output eop_ready;
  input [EOP_KIND_W-1:0] eop_kind;
  input [EOP_ID_W-1:0] eop_id;
  // The frame gives the set bits above the line bits
  // verilator lint_off UNUSEDSIGNAL
  input [SET_W-1:0] eop_set;
  // verilator lint_on UNUSEDSIGNAL
  input [WAY_W-1:0] eop_way;
  // The line bits come from the set
  // verilator lint_off UNUSEDSIGNAL
  input [LINE_ADDR_W-1:0] eop_addr;
  input [LINE_ADDR_W-1:0] eop_install_addr;
  // verilator lint_on UNUSEDSIGNAL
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
  // Second port, installs only
  input eop2_valid;
  output eop2_ready;
  input [EOP_ID_W-1:0] eop2_id;
  // verilator lint_off UNUSEDSIGNAL
  input [SET_W-1:0] eop2_set;
  input [LINE_ADDR_W-1:0] eop2_addr;
  // verilator lint_on UNUSEDSIGNAL
  input [WAY_W-1:0] eop2_way;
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
  output eop2_rsp_valid;
  output [EOP_KIND_W-1:0] eop2_rsp_kind;
  output [EOP_ID_W-1:0] eop2_rsp_id;
  output eop2_rsp_retry;
  output eop2_rsp_ok;
  output [WAY_W-1:0] eop2_rsp_way;
  output eop2_rsp_quarantined;
  // Replays in lane D
  output eng_valid;
  output eng_replay;
  output [CF_W-1:0] eng_flit;
  input eng_take;
  output c_replay;
  input replay_free;
  // Lane E pick
  output le_valid;
  output [LINE_ADDR_W-1:0] le_addr;
  output [CPN_W-1:0] le_cpn;
  input [3:0] le_sub_busy;
  input [3:0] le_d_sub;
  output le_room;
  output le_b_valid;
  output le_b_may_write;
  output [1:0] le_b_sub;
  output le_c_valid;
  input le_take;
  input [SET_WORD_W-1:0] le_tag_rd_word;
  // Installs in lane D, picked when no demand source is offered
  output ld_valid;
  output [LINE_ADDR_W-1:0] ld_addr;
  output [CPN_W-1:0] ld_cpn;
  input ld_take;
  output ld_b_valid;
  output ld_b_may_write;
  output [1:0] ld_b_sub;
  output ld_c_valid;
  input [SET_WORD_W-1:0] ld_tag_rd_word;
  output ld_tag_wr_valid;
  output [SET_W-1:0] ld_tag_wr_set;
  output [SET_WORD_W-1:0] ld_tag_wr_word;
  output ld_quarantine;
  output [SET_W-1:0] ld_c_set;
  output ld_trk_valid;
  output [TRK_W-1:0] ld_trk_index;
  output [TRK_STATE_W-1:0] ld_trk_state;
  output ld_trk_store;
  output [WAY_W-1:0] ld_trk_way;
  output [LINE_ADDR_W-1:0] ld_trk_addr;
  output [CPN_W-1:0] ld_trk_cpn;
  output [CORE_W-1:0] ld_trk_core;
  output [TXN_W-1:0] ld_trk_txn;
  output [OP_W-1:0] ld_trk_op;
  output ld_ev_valid;
  output [TAG_W-1:0] ld_ev_tag;
  output [NUM_CORES-1:0] ld_ev_sharers;
  output ld_ev_dirty;
  output ld_ev_poison;
  output ld_ev_addr_valid;
  output [LINE_ADDR_W-1:0] ld_ev_addr;
  output ld_ev_data_valid;
  output [EV_W-1:0] ld_ev_data_index;
  output [LINE_BITS-1:0] ld_ev_data_line;
  output ld_ev_data_bad;
  output ld_wr_valid;
  output [SET_W-1:0] ld_wr_set;
  output [WAY_W-1:0] ld_wr_way;
  output [LINE_BITS-1:0] ld_wr_data;
  // Lane D at C
  input d_c_valid;
  input [SET_W-1:0] d_c_set;
  input d_tag_wr_valid;
  input [SET_W-1:0] d_tag_wr_set;
  input [SET_WORD_W-1:0] d_tag_wr_word;
  // Lane E tag write
  output le_tag_wr_valid;
  output [SET_W-1:0] le_tag_wr_set;
  output [SET_WORD_W-1:0] le_tag_wr_word;
  // Locks, quarantine and held sets
  input [1:0] lock_valid;
  input [2*CPN_W-1:0] lock_frame;
  input [1:0] lock_busy;
  input [2*LOCK_RECORDS_W-1:0] lock_records;
  input [SETS-1:0] quarantine;
  input [REMAP_SETS-1:0] held_sets;
  output le_quarantine;
  output [SET_W-1:0] le_b_set;
  output [TAG_W-1:0] le_b_tag;
  output [SET_W-1:0] le_c_set;
  output [TAG_W-1:0] le_c_tag;
  // Shared lookups, ours when lane D has nothing at C
  output le_look;
  input trk_look_match;
  input trk_look_miss_record;
  input [TRK_W-1:0] trk_look_index;
  input trk_look_store;
  input [CORE_W-1:0] trk_look_core;
  input [TXN_W-1:0] trk_look_txn;
  input [REQ_KIND_W-1:0] trk_look_kind;
  // Busy ways of le_b_set, registered in the tracker
  input [WAYS-1:0] trk_busy_ways;
  input store_free_valid;
  input [TRK_W-1:0] store_free_index;
  input trk_resv_valid;
  input [TRK_W-1:0] trk_resv_index;
  input [TRACKER_ENTRIES-1:0] trk_reserved;
  input ev_free_valid;
  input [EV_W-1:0] ev_free_index;
  input ev_all_held;
  input [EVICT_ENTRIES-1:0] ev_busy;
  // Tracker and eviction buffer writes
  output le_trk_valid;
  output [TRK_W-1:0] le_trk_index;
  output [TRK_STATE_W-1:0] le_trk_state;
  output le_trk_store;
  output [WAY_W-1:0] le_trk_way;
  output [LINE_ADDR_W-1:0] le_trk_addr;
  output [CPN_W-1:0] le_trk_cpn;
  output [CORE_W-1:0] le_trk_core;
  output [TXN_W-1:0] le_trk_txn;
  output [OP_W-1:0] le_trk_op;
  output le_ev_valid;
  output [TAG_W-1:0] le_ev_tag;
  output [NUM_CORES-1:0] le_ev_sharers;
  output le_ev_dirty;
  output le_ev_poison;
  output le_ev_addr_valid;
  output [LINE_ADDR_W-1:0] le_ev_addr;
  output le_ev_data_valid;
  output [EV_W-1:0] le_ev_data_index;
  output [LINE_BITS-1:0] le_ev_data_line;
  output le_ev_data_bad;
  // Data array, lane E ports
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
  // Ways that lane D's demand victim choice must skip
  output [WAYS-1:0] held_ways;
  // Error events
  output le_err_valid;
  output [3:0] le_err_cause;
  output [LINE_ADDR_W-1:0] le_err_addr;
  input le_err_take;

  // Cache set and tag of a line in a frame, as in zl2_tagdir_pipe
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

  // Repair pass for a clean line that extraction found uncorrectable
  wire fix_valid;
  wire fix_issued;
  wire [EOP_ID_W-1:0] fix_id;
  wire [EOP_KIND_W-1:0] fix_kind;
  wire [LINE_ADDR_W-1:0] fix_addr;
  wire [CPN_W-1:0] fix_cpn;
  wire [WAY_W-1:0] fix_way;
  wire [NUM_CORES-1:0] fix_sharers;
  wire [REC_W-1:0] fix_record;

  // Operations queue here before the scheduler sees them. Entries stay in
  // place and keep their age order, so lane E can take any entry that fits
  // beside lane D. The ready to the mover comes from the free entries alone,
  // so the mover's state never waits on this cycle's pick.
  localparam QUEUE_W = EOP_KIND_W + EOP_ID_W + 2 * PAGE_PART_W + LINE_IN_PAGE_W + WAY_W + CPN_W
      + NUM_CORES + 3 + REC_W + 1 + LINE_BITS + CF_W;
  localparam QUEUE_N = ENGINE_QUEUE;

  reg [QUEUE_N-1:0] queue_valid_reg;
  reg [QUEUE_W-1:0] queue_data_reg[0:QUEUE_N-1];
  reg [QUEUE_N-1:0] queue_older_reg[0:QUEUE_N-1];
  reg [QUEUE_N-1:0] queue_hold_reg[0:QUEUE_N-1];

  wire [QUEUE_W-1:0] push1_data = {
    eop_kind,
    eop_id,
    eop_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W],
    eop_install_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W],
    eop_set[LINE_IN_PAGE_W-1:0],
    eop_way,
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
    eop_flit
  };

  wire [QUEUE_W-1:0] push2_data = {
    EOP_INSTALL,
    eop2_id,
    eop2_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W],
    eop2_addr[LINE_ADDR_W-1:LINE_IN_PAGE_W],
    eop2_set[LINE_IN_PAGE_W-1:0],
    eop2_way,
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
    {CF_W{1'b0}}
  };

  // Fields of every entry, of which the pick reads a few
  // verilator lint_off UNUSEDSIGNAL
  wire [EOP_KIND_W-1:0] entry_kind[0:QUEUE_N-1];
  wire [EOP_ID_W-1:0] entry_id[0:QUEUE_N-1];
  wire [PAGE_PART_W-1:0] entry_page[0:QUEUE_N-1];
  wire [PAGE_PART_W-1:0] entry_install_page[0:QUEUE_N-1];
  wire [LINE_IN_PAGE_W-1:0] entry_index[0:QUEUE_N-1];
  wire [WAY_W-1:0] entry_way[0:QUEUE_N-1];
  wire [CPN_W-1:0] entry_cpn[0:QUEUE_N-1];
  wire [NUM_CORES-1:0] entry_sharers[0:QUEUE_N-1];
  wire entry_owner[0:QUEUE_N-1];
  wire entry_dirty[0:QUEUE_N-1];
  wire entry_poison[0:QUEUE_N-1];
  wire [REC_W-1:0] entry_record[0:QUEUE_N-1];
  wire entry_line_valid[0:QUEUE_N-1];
  wire [LINE_BITS-1:0] entry_line[0:QUEUE_N-1];
  wire [CF_W-1:0] entry_flit[0:QUEUE_N-1];
  // verilator lint_on UNUSEDSIGNAL

  genvar g;

  generate
    for (g = 0; g < QUEUE_N; g = g + 1) begin : g_entry
      assign {entry_kind[g], entry_id[g], entry_page[g], entry_install_page[g], entry_index[g],
              entry_way[g], entry_cpn[g], entry_sharers[g], entry_owner[g], entry_dirty[g],
              entry_poison[g], entry_record[g], entry_line_valid[g], entry_line[g],
              entry_flit[g]} = queue_data_reg[g];
    end
  endgenerate

  // The lowest free entry takes the first port's push and the next one the
  // second port's, or the lowest when the first port pushes nothing. The
  // first port is ready with one free entry and the second with two, both
  // from the valid bits alone.
  reg [QUEUE_N-1:0] free_first;
  reg [QUEUE_N-1:0] free_second;

  always @(*) begin : push_pick
    integer k;
    free_first  = {QUEUE_N{1'b0}};
    free_second = {QUEUE_N{1'b0}};
    for (k = QUEUE_N - 1; k >= 0; k = k - 1) begin
      if (!queue_valid_reg[k]) begin
        free_second = free_first;
        free_first = {QUEUE_N{1'b0}};
        free_first[k] = 1'b1;
      end
    end
  end

  assign eop_ready = |free_first;
  assign eop2_ready = |free_second;
  wire push1 = eop_valid && eop_ready;
  wire push2 = eop2_valid && eop2_ready;
  wire push = push1 || push2;
  wire [QUEUE_N-1:0] push1_sel = {QUEUE_N{push1}} & free_first;
  wire [QUEUE_N-1:0] push2_sel = {QUEUE_N{push2}} & (push1 ? free_second : free_first);
  wire [QUEUE_N-1:0] push_sel = push1_sel | push2_sel;
  // Replays and the tracker reservations of records keep their place in
  // the queue, because their effect is not bound to one set
  function automatic barrier_kind;
    input [EOP_KIND_W-1:0] kind;
    begin
      barrier_kind = kind == EOP_REPLAY || kind == EOP_TRK_RESERVE || kind == EOP_TRK_RELEASE;
    end
  endfunction

  wire push_barrier = barrier_kind(eop_kind);

  // An entry is held back by older entries of its line index and by older
  // barriers, and a barrier by every older entry. The first port's entry of
  // a cycle is older than the second port's.
  reg [QUEUE_N-1:0] push1_hold;
  reg [QUEUE_N-1:0] push2_hold;
  wire [LINE_IN_PAGE_W-1:0] push1_index = eop_set[LINE_IN_PAGE_W-1:0];
  wire [LINE_IN_PAGE_W-1:0] push2_index = eop2_set[LINE_IN_PAGE_W-1:0];
  wire push2_behind_push1 = push1 && (push1_index == push2_index || push_barrier);

  always @(*) begin : hold_on_push
    integer j;
    for (j = 0; j < QUEUE_N; j = j + 1) begin
      push1_hold[j] = queue_valid_reg[j] && (entry_index[j] == push1_index
          || barrier_kind(entry_kind[j]) || push_barrier);
      push2_hold[j] = (queue_valid_reg[j] && (entry_index[j] == push2_index
          || barrier_kind(entry_kind[j]))) || (push2_behind_push1 && push1_sel[j]);
    end
  end

  // Per-entry readiness. A drained locked frame without open records needs
  // no tracker lookup. Whether an entry's frame is drained is registered, so
  // the lock report stays off lane E's tag read address. The bit lags the
  // report by one cycle. It is stale after an unlock and in the first cycles
  // of a lock, when the mover queues no extraction of the frame, and in the
  // cycle after the report turns busy again under the lock. Only the swap's
  // own work on an index whose line has already left does that, such as a
  // line without a place going to the eviction buffer or a carried record
  // being installed, so an extraction of another index still finds no
  // tracker entry on its line.
  function automatic frame_clear_of;
    input [CPN_W-1:0] cpn;
    integer f;
    begin
      frame_clear_of = 1'b0;
      for (f = 0; f < 2; f = f + 1) begin
        if (lock_valid[f] && lock_frame[f*CPN_W+:CPN_W] == cpn && !lock_busy[f]
            && lock_records[f*LOCK_RECORDS_W+:LOCK_RECORDS_W] == {LOCK_RECORDS_W{1'b0}}) begin
          frame_clear_of = 1'b1;
        end
      end
    end
  endfunction

  reg [QUEUE_N-1:0] frame_clear_reg;

  always @(posedge clk) begin : frame_clear_update
    integer k;
    if (!rst_n) begin
      frame_clear_reg <= {QUEUE_N{1'b0}};
    end else begin
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        frame_clear_reg[k] <= frame_clear_of(push1_sel[k] ? eop_cpn
            : push2_sel[k] ? eop2_cpn : entry_cpn[k]);
      end
    end
  end

  reg [QUEUE_N-1:0] entry_held;
  reg [QUEUE_N-1:0] entry_replay;
  reg [QUEUE_N-1:0] entry_needs_idle;

  always @(*) begin : entry_state
    integer k;
    reg record_valid;
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      entry_held[k] = |(queue_hold_reg[k] & queue_valid_reg);
      entry_replay[k] = entry_kind[k] == EOP_REPLAY;
      record_valid = entry_record[k][REC_W-1];
      case (entry_kind[k])
        EOP_EXTRACT, EOP_EXCHANGE: entry_needs_idle[k] = !frame_clear_reg[k] || record_valid;
        EOP_INSTALL: entry_needs_idle[k] = record_valid;
        default: entry_needs_idle[k] = 1'b1;
      endcase
    end
  end

  // Lane E's choice is made from flops for each sub-bank that lane D may
  // pick in (choices 0 to 3) and for lane D picking nothing (choice 4), and
  // the demand pick only selects one late in the cycle. Choosing after the
  // demand pick put the tag read address of lane E past the cycle.
  localparam CHOICES = 5;

  reg [QUEUE_N-1:0] entry_ready;

  always @(*) begin : entry_free_sub
    integer k;
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      entry_ready[k] = queue_valid_reg[k] && !entry_replay[k] && !entry_held[k]
          && !le_sub_busy[entry_index[k][1:0]];
    end
  end

  reg [QUEUE_N-1:0] choice_sel[0:CHOICES-1];
  reg [CHOICES-1:0] choice_valid;
  reg [LINE_ADDR_W-1:0] choice_addr[0:CHOICES-1];
  reg [CPN_W-1:0] choice_cpn[0:CHOICES-1];

  always @(*) begin : choices
    integer c;
    integer k;
    reg [QUEUE_N-1:0] fits;
    for (c = 0; c < CHOICES; c = c + 1) begin
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        fits[k] = entry_ready[k]
            && (c == CHOICES - 1 || (entry_index[k][1:0] != c[1:0] && !entry_needs_idle[k]));
      end
      choice_valid[c] = |fits;
      choice_addr[c] = {LINE_ADDR_W{1'b0}};
      choice_cpn[c] = {CPN_W{1'b0}};
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        choice_sel[c][k] = fits[k] && !(|(fits & queue_older_reg[k]));
        choice_addr[c] = choice_addr[c]
            | ({LINE_ADDR_W{choice_sel[c][k]}} & {entry_page[k], entry_index[k]});
        choice_cpn[c] = choice_cpn[c] | ({CPN_W{choice_sel[c][k]}} & entry_cpn[k]);
      end
    end
  end

  // Installs in lane D. With no demand offered lane E would take the oldest
  // ready entry (choice 4). When that entry needs a shared port lane D stays
  // empty, or else it takes that entry if it is an install, and otherwise
  // the oldest ready install in another sub-bank. Lane E then takes its
  // choice for the install's sub-bank, which is that oldest entry, so every
  // cycle without demand still takes the oldest ready entry.
  reg [QUEUE_N-1:0] install_sel[0:3];
  reg [3:0] install_valid;

  always @(*) begin : install_choices
    integer c;
    integer k;
    reg [QUEUE_N-1:0] fits;
    for (c = 0; c < 4; c = c + 1) begin
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        fits[k] = entry_ready[k] && entry_kind[k] == EOP_INSTALL
            && entry_index[k][1:0] != c[1:0];
      end
      install_valid[c] = |fits;
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        install_sel[c][k] = fits[k] && !(|(fits & queue_older_reg[k]));
      end
    end
  end

  reg [QUEUE_N-1:0] entry_install;

  always @(*) begin : install_kind
    integer k;
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      entry_install[k] = entry_kind[k] == EOP_INSTALL;
    end
  end

  wire [QUEUE_N-1:0] oldest_sel = choice_sel[CHOICES-1];
  wire oldest_needs_idle = |(oldest_sel & entry_needs_idle);
  wire oldest_install = |(oldest_sel & entry_install);
  wire [1:0] oldest_sub = choice_addr[CHOICES-1][1:0];
  wire [QUEUE_N-1:0] ld_sel = oldest_install ? oldest_sel : install_sel[oldest_sub];
  reg [LINE_ADDR_W-1:0] ld_sel_addr;
  reg [CPN_W-1:0] ld_sel_cpn;

  always @(*) begin : install_mux
    integer k;
    ld_sel_addr = {LINE_ADDR_W{1'b0}};
    ld_sel_cpn  = {CPN_W{1'b0}};
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      ld_sel_addr = ld_sel_addr | ({LINE_ADDR_W{ld_sel[k]}} & {entry_page[k], entry_index[k]});
      ld_sel_cpn  = ld_sel_cpn | ({CPN_W{ld_sel[k]}} & entry_cpn[k]);
    end
  end

  // Oldest entry that fits goes down lane E, and the replay that is oldest
  // of all goes down lane D. The repair pass goes ahead of both.
  wire [CHOICES-1:0] choice_taken = {!(|le_d_sub), le_d_sub};
  reg [QUEUE_N-1:0] le_sel;
  reg le_sel_valid;
  reg [LINE_ADDR_W-1:0] le_sel_addr;
  reg [CPN_W-1:0] le_sel_cpn;
  reg [QUEUE_N-1:0] replay_sel;

  always @(*) begin : replay_pick
    integer k;
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      replay_sel[k] = queue_valid_reg[k] && entry_replay[k] && !entry_held[k];
    end
  end

  always @(*) begin : oldest_pick
    integer c;
    le_sel = {QUEUE_N{1'b0}};
    le_sel_valid = 1'b0;
    le_sel_addr = {LINE_ADDR_W{1'b0}};
    le_sel_cpn = {CPN_W{1'b0}};
    for (c = 0; c < CHOICES; c = c + 1) begin
      le_sel = le_sel | ({QUEUE_N{choice_taken[c]}} & choice_sel[c]);
      le_sel_valid = le_sel_valid || (choice_taken[c] && choice_valid[c]);
      le_sel_addr = le_sel_addr | ({LINE_ADDR_W{choice_taken[c]}} & choice_addr[c]);
      le_sel_cpn = le_sel_cpn | ({CPN_W{choice_taken[c]}} & choice_cpn[c]);
    end
  end

  reg [EOP_ID_W-1:0] replay_id;
  reg [CF_W-1:0] replay_flit;

  always @(*) begin : replay_mux
    integer k;
    replay_id = {EOP_ID_W{1'b0}};
    replay_flit = {CF_W{1'b0}};
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      replay_id = replay_id | ({EOP_ID_W{replay_sel[k]}} & entry_id[k]);
      replay_flit = replay_flit | ({CF_W{replay_sel[k]}} & entry_flit[k]);
    end
  end

  // The picked entry keeps its place until the end of stage B, because a
  // push only takes an entry that was free at A. Stage B therefore reads the
  // entry's wide fields through a registered select, and the pick drives
  // only the address and a few bits. Selecting every field at A put lane E's
  // tag read address past the cycle.
  reg [QUEUE_N-1:0] entry_may_write;

  always @(*) begin : may_write
    integer k;
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      entry_may_write[k] = entry_line_valid[k]
          && (entry_kind[k] == EOP_INSTALL || entry_kind[k] == EOP_EXCHANGE);
    end
  end

  reg [QUEUE_N-1:0] b_sel_reg;
  reg [QUEUE_W-1:0] b_data;

  always @(*) begin : entry_mux
    integer k;
    b_data = {QUEUE_W{1'b0}};
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      b_data = b_data | ({QUEUE_W{b_sel_reg[k]}} & queue_data_reg[k]);
    end
  end

  wire [EOP_KIND_W-1:0] op_kind;
  wire [EOP_ID_W-1:0] op_id;
  // The page and line bits come from the address registered at A
  // verilator lint_off UNUSEDSIGNAL
  wire [PAGE_PART_W-1:0] op_page;
  wire [CPN_W-1:0] op_cpn;
  wire [CF_W-1:0] op_flit;
  // verilator lint_on UNUSEDSIGNAL
  wire [PAGE_PART_W-1:0] op_install_page;
  wire [LINE_IN_PAGE_W-1:0] op_index;
  wire [WAY_W-1:0] op_way;
  wire [NUM_CORES-1:0] op_sharers;
  wire op_owner;
  wire op_dirty;
  wire op_poison;
  wire [REC_W-1:0] op_record;
  wire op_line_valid;
  wire [LINE_BITS-1:0] op_line;

  assign {op_kind, op_id, op_page, op_install_page, op_index, op_way, op_cpn, op_sharers, op_owner,
          op_dirty, op_poison, op_record, op_line_valid, op_line, op_flit} = b_data;

  wire [LINE_ADDR_W-1:0] op_install_addr = {op_install_page, op_index};

  wire fix_offer = fix_valid && !fix_issued;
  wire fix_fits = fix_offer && !le_sub_busy[fix_addr[1:0]] && !(|le_d_sub);

  assign eng_valid  = !fix_valid && (|replay_sel);
  assign eng_replay = 1'b1;
  assign eng_flit   = replay_flit;

  assign le_valid = fix_fits || (!fix_valid && le_sel_valid);
  assign le_addr  = fix_valid ? fix_addr : le_sel_addr;
  assign le_cpn   = fix_valid ? fix_cpn : le_sel_cpn;
  wire le_may_write = !fix_valid && (|(le_sel & entry_may_write));

  assign ld_valid = !fix_valid && choice_valid[CHOICES-1] && !oldest_needs_idle
      && (oldest_install || install_valid[oldest_sub]);
  assign ld_addr = ld_sel_addr;
  assign ld_cpn = ld_sel_cpn;
  wire ld_may_write = |(ld_sel & entry_may_write);

  wire fix_take = le_take && fix_valid;
  wire op_take = le_take && !fix_valid;
  wire [QUEUE_N-1:0] queue_leave = ({QUEUE_N{op_take}} & le_sel)
      | ({QUEUE_N{eng_take}} & replay_sel) | ({QUEUE_N{ld_take}} & ld_sel);

  always @(posedge clk) begin : queue_update
    integer k;
    if (!rst_n) begin
      queue_valid_reg <= {QUEUE_N{1'b0}};
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        queue_older_reg[k] <= {QUEUE_N{1'b0}};
        queue_hold_reg[k]  <= {QUEUE_N{1'b0}};
      end
    end else begin
      queue_valid_reg <= (queue_valid_reg & ~queue_leave) | push_sel;
      for (k = 0; k < QUEUE_N; k = k + 1) begin
        if (push1_sel[k]) begin
          queue_older_reg[k] <= queue_valid_reg;
          queue_hold_reg[k]  <= push1_hold;
        end else if (push2_sel[k]) begin
          queue_older_reg[k] <= queue_valid_reg | push1_sel;
          queue_hold_reg[k]  <= push2_hold;
        end else if (push) begin
          queue_older_reg[k] <= queue_older_reg[k] & ~push_sel;
          queue_hold_reg[k]  <= queue_hold_reg[k] & ~push_sel;
        end
      end
    end
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      if (push1_sel[k]) begin
        queue_data_reg[k] <= push1_data;
      end else if (push2_sel[k]) begin
        queue_data_reg[k] <= push2_data;
      end
    end
  end

  // Replay stages, beside lane D
  reg r_b_valid_reg;
  reg r_c_valid_reg;
  reg r_d_valid_reg;
  reg r_e_valid_reg;
  reg r_f_valid_reg;
  reg [EOP_ID_W-1:0] r_b_id_reg;
  reg [EOP_ID_W-1:0] r_c_id_reg;
  reg [EOP_ID_W-1:0] r_d_id_reg;
  reg [EOP_ID_W-1:0] r_e_id_reg;
  reg [EOP_ID_W-1:0] r_f_id_reg;
  reg [CF_W-1:0] r_b_flit_reg;
  reg [CF_W-1:0] r_c_flit_reg;
  reg [CF_W-1:0] r_d_flit_reg;
  reg [CF_W-1:0] r_e_flit_reg;
  reg [CF_W-1:0] r_f_flit_reg;
  reg r_d_retry_reg;
  reg r_e_retry_reg;
  reg r_f_retry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_b_valid_reg <= 1'b0;
      r_c_valid_reg <= 1'b0;
      r_d_valid_reg <= 1'b0;
      r_e_valid_reg <= 1'b0;
      r_f_valid_reg <= 1'b0;
    end else begin
      r_b_valid_reg <= eng_take;
      r_c_valid_reg <= r_b_valid_reg;
      r_d_valid_reg <= r_c_valid_reg;
      r_e_valid_reg <= r_d_valid_reg;
      r_f_valid_reg <= r_e_valid_reg;
    end
    r_b_id_reg <= replay_id;
    r_c_id_reg <= r_b_id_reg;
    r_d_id_reg <= r_c_id_reg;
    r_e_id_reg <= r_d_id_reg;
    r_f_id_reg <= r_e_id_reg;
    r_b_flit_reg <= replay_flit;
    r_c_flit_reg <= r_b_flit_reg;
    r_d_flit_reg <= r_c_flit_reg;
    r_e_flit_reg <= r_d_flit_reg;
    r_f_flit_reg <= r_e_flit_reg;
    r_d_retry_reg <= !replay_free;
    r_e_retry_reg <= r_d_retry_reg;
    r_f_retry_reg <= r_e_retry_reg;
  end

  assign c_replay = r_c_valid_reg;

  // Lane E, B and C registers
  reg b_valid_reg;
  reg b_fix_reg;
  reg [EOP_KIND_W-1:0] b_kind_reg;
  reg [EOP_ID_W-1:0] b_id_reg;
  reg [LINE_ADDR_W-1:0] b_addr_reg;
  reg [CPN_W-1:0] b_cpn_reg;
  reg [WAY_W-1:0] b_way_reg;
  reg [NUM_CORES-1:0] b_sharers_reg;
  reg [REC_W-1:0] b_record_reg;
  reg b_may_write_reg;

  reg c_valid_reg;
  reg c_fix_reg;
  reg [EOP_KIND_W-1:0] c_kind_reg;
  reg [EOP_ID_W-1:0] c_id_reg;
  reg [LINE_ADDR_W-1:0] c_addr_reg;
  reg [LINE_ADDR_W-1:0] c_install_addr_reg;
  reg [CPN_W-1:0] c_cpn_reg;
  reg [WAY_W-1:0] c_way_reg;
  reg [NUM_CORES-1:0] c_sharers_reg;
  reg c_owner_reg;
  reg c_dirty_reg;
  reg c_poison_reg;
  reg [REC_W-1:0] c_record_reg;
  reg c_line_valid_reg;
  reg [LINE_BITS-1:0] c_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= le_take;
      c_valid_reg <= b_valid_reg;
    end
    b_fix_reg <= fix_take;
    b_sel_reg <= op_take ? le_sel : {QUEUE_N{1'b0}};
    b_may_write_reg <= le_may_write;
    b_addr_reg <= le_addr;
    b_cpn_reg <= le_cpn;
    if (fix_take) begin
      b_kind_reg <= fix_kind;
      b_id_reg <= fix_id;
      b_way_reg <= fix_way;
      b_sharers_reg <= fix_sharers;
      b_record_reg <= fix_record;
    end
    c_fix_reg <= b_fix_reg;
    c_addr_reg <= b_addr_reg;
    c_cpn_reg <= b_cpn_reg;
    if (b_fix_reg) begin
      c_kind_reg <= b_kind_reg;
      c_id_reg <= b_id_reg;
      c_install_addr_reg <= b_addr_reg;
      c_way_reg <= b_way_reg;
      c_sharers_reg <= b_sharers_reg;
      c_owner_reg <= 1'b0;
      c_dirty_reg <= 1'b0;
      c_poison_reg <= 1'b0;
      c_record_reg <= b_record_reg;
      c_line_valid_reg <= 1'b0;
    end else begin
      c_kind_reg <= op_kind;
      c_id_reg <= op_id;
      c_install_addr_reg <= op_install_addr;
      c_way_reg <= op_way;
      c_sharers_reg <= op_sharers;
      c_owner_reg <= op_owner;
      c_dirty_reg <= op_dirty;
      c_poison_reg <= op_poison;
      c_record_reg <= op_record;
      c_line_valid_reg <= op_line_valid;
    end
    c_line_reg <= op_line;
  end

  // Install in lane D, B register. The entry keeps its place until the end
  // of B, as lane E's does.
  reg ld_b_valid_reg;
  reg [QUEUE_N-1:0] ld_b_sel_reg;
  reg [LINE_ADDR_W-1:0] ld_b_addr_reg;
  reg [CPN_W-1:0] ld_b_cpn_reg;
  reg ld_b_may_write_reg;
  reg [QUEUE_W-1:0] ld_b_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_b_valid_reg <= 1'b0;
    end else begin
      ld_b_valid_reg <= ld_take;
    end
    ld_b_sel_reg <= ld_take ? ld_sel : {QUEUE_N{1'b0}};
    ld_b_addr_reg <= ld_addr;
    ld_b_cpn_reg <= ld_cpn;
    ld_b_may_write_reg <= ld_may_write;
  end

  always @(*) begin : ld_entry_mux
    integer k;
    ld_b_data = {QUEUE_W{1'b0}};
    for (k = 0; k < QUEUE_N; k = k + 1) begin
      ld_b_data = ld_b_data | ({QUEUE_W{ld_b_sel_reg[k]}} & queue_data_reg[k]);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [EOP_KIND_W-1:0] ld_op_kind;
  wire [PAGE_PART_W-1:0] ld_op_page;
  wire [PAGE_PART_W-1:0] ld_op_install_page;
  wire [LINE_IN_PAGE_W-1:0] ld_op_index;
  wire [CPN_W-1:0] ld_op_cpn;
  wire [CF_W-1:0] ld_op_flit;
  // verilator lint_on UNUSEDSIGNAL
  wire [EOP_ID_W-1:0] ld_op_id;
  wire [WAY_W-1:0] ld_op_way;
  wire [NUM_CORES-1:0] ld_op_sharers;
  wire ld_op_owner;
  wire ld_op_dirty;
  wire ld_op_poison;
  wire [REC_W-1:0] ld_op_record;
  wire ld_op_line_valid;
  wire [LINE_BITS-1:0] ld_op_line;

  assign {ld_op_kind, ld_op_id, ld_op_page, ld_op_install_page, ld_op_index, ld_op_way, ld_op_cpn,
          ld_op_sharers, ld_op_owner, ld_op_dirty, ld_op_poison, ld_op_record, ld_op_line_valid,
          ld_op_line, ld_op_flit} = ld_b_data;

  assign ld_b_valid = ld_b_valid_reg;
  assign ld_b_may_write = ld_b_may_write_reg;
  assign ld_b_sub = ld_b_addr_reg[1:0];

  wire [SET_W-1:0] b_set = set_of(b_addr_reg, b_cpn_reg);
  wire [SET_W-1:0] c_set = set_of(c_addr_reg, c_cpn_reg);
  wire [TAG_W-1:0] c_tag = tag_of(c_cpn_reg);

  assign le_b_valid = b_valid_reg;
  assign le_b_may_write = b_may_write_reg;
  assign le_b_sub = b_addr_reg[1:0];
  assign le_c_valid = c_valid_reg;
  assign le_b_set = b_set;
  assign le_b_tag = tag_of(b_cpn_reg);
  assign le_c_set = c_set;
  assign le_c_tag = c_tag;

  // The shared lookups are ours only when lane D has nothing at C, neither
  // demand nor an install
  wire ld_c_valid_int;
  wire own_ports = !d_c_valid && !ld_c_valid_int;
  assign le_look = c_valid_reg && own_ports;

  // C: lookups
  wire [WAYS-1:0] way_valid;
  wire hit;
  wire [WAY_W-1:0] hit_way;
  wire [TAG_ENTRY_W-1:0] hit_entry;
  wire victim_found;
  wire [WAY_W-1:0] victim_way;
  wire [TAG_ENTRY_W-1:0] victim_entry;
  wire victim_needs_evict;
  wire victim_stuck;
  wire set_quarantined;
  wire parity_error;
  wire set_bad = set_quarantined || parity_error;
  wire ev_quota_full;
  wire [WAYS-1:0] own_held;
  wire commit;

  wire dec_retry;
  wire dec_ok;
  wire dec_present;
  wire [WAY_W-1:0] dec_way;
  wire dec_quarantined;
  wire dec_holds_way;
  wire dec_read;
  wire dec_ev_line;
  wire [REC_W-1:0] dec_record;
  wire [NUM_CORES-1:0] dec_sharers;
  wire dec_owner;
  wire dec_dirty;
  wire dec_poison;
  wire dec_entry_write;
  wire [WAY_W-1:0] dec_entry_way;
  wire [TAG_ENTRY_W-1:0] dec_entry;
  wire dec_touch;
  wire dec_quarantine;
  wire dec_trk;
  wire [TRK_W-1:0] dec_trk_index;
  wire [TRK_STATE_W-1:0] dec_trk_state;
  wire dec_trk_store;
  wire dec_victim;
  wire [TAG_W-1:0] dec_ev_tag;
  wire [NUM_CORES-1:0] dec_ev_sharers;
  wire dec_ev_dirty;
  wire dec_ev_addr_valid;
  wire dec_ev_carried;
  wire dec_data_read;
  wire dec_data_write;
  wire [WAY_W-1:0] dec_data_way;

  wire le_err_room;
  wire parity_new;
  wire ld_parity_new;
  wire [WAYS-1:0] ld_held_ways;
  wire [WAYS-1:0] ld_held_for_e;
  wire [WAYS-1:0] e_held_for_ld;
  wire [WAYS-1:0] le_held_ways;

  // Lane D's tag write at C, from demand or an install, which never meet
  wire ld_tag_wr_valid_int;
  wire d_writer_valid = d_tag_wr_valid || ld_tag_wr_valid_int;
  wire [SET_W-1:0] d_writer_set = ld_tag_wr_valid_int ? ld_tag_wr_set : d_tag_wr_set;
  wire [SET_WORD_W-1:0] d_writer_word = ld_tag_wr_valid_int ? ld_tag_wr_word : d_tag_wr_word;
  wire f_new_error;
  wire [LINE_ADDR_W-1:0] f_addr;

  zl2_tagdir_lane #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .b_valid(b_valid_reg),
      .b_set(b_set),
      .rd_word(le_tag_rd_word),
      .d_wr_valid(d_writer_valid),
      .d_wr_set(d_writer_set),
      .d_wr_word(d_writer_word),
      .c_valid(c_valid_reg),
      .c_set(c_set),
      .c_tag(c_tag),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .quarantine(quarantine),
      .held_sets(held_sets),
      .busy_ways(own_ports ? trk_busy_ways : {WAYS{1'b0}}),
      .reserved_ways(own_held | ld_held_for_e),
      .entry_write(dec_entry_write),
      .entry_way(dec_entry_way),
      .entry(dec_entry),
      .touch(dec_touch),
      .commit(commit),
      .way_valid(way_valid),
      .hit(hit),
      .hit_way(hit_way),
      .hit_entry(hit_entry),
      .victim_found(victim_found),
      .victim_way(victim_way),
      .victim_entry(victim_entry),
      .victim_needs_evict(victim_needs_evict),
      .victim_stuck(victim_stuck),
      .set_quarantined(set_quarantined),
      .parity_error(parity_error),
      .wr_valid(le_tag_wr_valid),
      .wr_set(le_tag_wr_set),
      .wr_word(le_tag_wr_word),
      .ev_alloc_valid(le_ev_valid || ld_ev_valid),
      .ev_alloc_index(ev_free_index),
      .ev_busy(ev_busy),
      .ev_quota_full(ev_quota_full),
      .err_push_c(parity_new),
      .err_addr_c(c_addr_reg),
      .err_push_f(f_new_error),
      .err_addr_f(f_addr),
      .err_push_install(ld_parity_new),
      .err_addr_install(ld_trk_addr),
      .err_room(le_err_room),
      .err_valid(le_err_valid),
      .err_cause(le_err_cause),
      .err_addr(le_err_addr),
      .err_take(le_err_take)
  );

  assign le_room = le_err_room;

  // C: decide
  zl2_tagdir_engine_decide #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_decide (
      .c_fix(c_fix_reg),
      .c_kind(c_kind_reg),
      .c_way(c_way_reg),
      .c_sharers(c_sharers_reg),
      .c_owner(c_owner_reg),
      .c_dirty(c_dirty_reg),
      .c_poison(c_poison_reg),
      .c_record(c_record_reg),
      .c_line_valid(c_line_valid_reg),
      .c_tag(c_tag),
      .hit(hit),
      .hit_way(hit_way),
      .hit_entry(hit_entry),
      .way_valid(way_valid),
      .victim_found(victim_found),
      .victim_way(victim_way),
      .victim_entry(victim_entry),
      .victim_needs_evict(victim_needs_evict),
      .victim_stuck(victim_stuck),
      .set_bad(set_bad),
      .trk_look_match(own_ports && trk_look_match),
      .trk_look_miss_record(trk_look_miss_record),
      .trk_look_index(trk_look_index),
      .trk_look_store(own_ports && trk_look_store),
      .trk_look_core(trk_look_core),
      .trk_look_txn(trk_look_txn),
      .trk_look_kind(trk_look_kind),
      .store_free_valid(store_free_valid),
      .store_free_index(store_free_index),
      .trk_resv_valid(trk_resv_valid),
      .trk_resv_index(trk_resv_index),
      .ev_free_valid(ev_free_valid),
      .ev_all_held(ev_all_held),
      .replay_free(1'b1),
      .dec_retry(dec_retry),
      .dec_ok(dec_ok),
      .dec_present(dec_present),
      .dec_way(dec_way),
      .dec_quarantined(dec_quarantined),
      .dec_holds_way(dec_holds_way),
      .dec_read(dec_read),
      .dec_ev_line(dec_ev_line),
      .dec_record(dec_record),
      .dec_sharers(dec_sharers),
      .dec_owner(dec_owner),
      .dec_dirty(dec_dirty),
      .dec_poison(dec_poison),
      .dec_entry_write(dec_entry_write),
      .dec_entry_way(dec_entry_way),
      .dec_entry(dec_entry),
      .dec_touch(dec_touch),
      .dec_quarantine(dec_quarantine),
      .dec_trk(dec_trk),
      .dec_trk_index(dec_trk_index),
      .dec_trk_state(dec_trk_state),
      .dec_trk_store(dec_trk_store),
      .dec_victim(dec_victim),
      .dec_ev_tag(dec_ev_tag),
      .dec_ev_sharers(dec_ev_sharers),
      .dec_ev_dirty(dec_ev_dirty),
      .dec_ev_addr_valid(dec_ev_addr_valid),
      .dec_ev_carried(dec_ev_carried),
      .dec_data_read(dec_data_read),
      .dec_data_write(dec_data_write),
      .dec_data_way(dec_data_way)
  );

  // Demand holds the tracker and the eviction buffer first, and lane E keeps
  // to its quotas. Either makes the operation retry before it writes
  // anything.
  reg [TRK_COUNT_W-1:0] trk_reserved_count;

  always @(*) begin : reserved_count
    integer i;
    trk_reserved_count = {TRK_COUNT_W{1'b0}};
    for (i = 0; i < TRACKER_ENTRIES; i = i + 1) begin
      trk_reserved_count = trk_reserved_count + {{(TRK_COUNT_W - 1) {1'b0}}, trk_reserved[i]};
    end
  end

  wire trk_quota_full = trk_reserved_count >= LANE_E_TRK_QUOTA[TRK_COUNT_W-1:0];
  wire port_busy = !own_ports && (dec_trk || dec_victim);
  wire quota_busy = (dec_victim && ev_quota_full)
      || (!c_fix_reg && c_kind_reg == EOP_TRK_RESERVE && trk_quota_full);
  wire c_retry = dec_retry || port_busy || quota_busy;
  wire c_go = c_valid_reg && !c_retry;

  assign commit = !c_retry;

  // Parity errors are logged and quarantine the set whatever the decision
  assign parity_new = c_valid_reg && parity_error && !set_quarantined;
  assign le_quarantine = parity_new || (c_go && dec_quarantine);

  // Tracker and eviction buffer requests
  assign le_trk_valid = c_go && dec_trk;
  assign le_trk_index = dec_trk_index;
  assign le_trk_state = dec_trk_state;
  assign le_trk_store = dec_trk_store;
  assign le_trk_way = dec_way;
  assign le_trk_addr = c_addr_reg;
  assign le_trk_cpn = c_cpn_reg;
  assign le_trk_core = c_record_reg[TXN_W+:CORE_W];
  assign le_trk_txn = c_record_reg[0+:TXN_W];
  assign le_trk_op = {{(OP_W - REQ_KIND_W) {1'b0}}, c_record_reg[CORE_W+TXN_W+:REQ_KIND_W]};

  assign le_ev_valid = c_go && dec_victim;
  assign le_ev_tag = dec_ev_tag;
  assign le_ev_sharers = dec_ev_sharers;
  assign le_ev_dirty = dec_ev_dirty;
  assign le_ev_poison = dec_ev_line && !c_fix_reg && c_poison_reg;
  assign le_ev_addr_valid = dec_ev_addr_valid;
  assign le_ev_addr = dec_ev_carried ? c_install_addr_reg : c_addr_reg;

  // Data read at C
  assign le_rd_valid = c_go && dec_data_read;
  assign le_rd_set = c_set;
  assign le_rd_way = dec_data_way;
  assign le_rd_poisoned = dec_poison;

  // D to F, answers, repair pass and held ways
  zl2_tagdir_engine_answer #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_answer (
      .clk(clk),
      .rst_n(rst_n),
      .c_valid(c_valid_reg),
      .c_fix(c_fix_reg),
      .c_kind(c_kind_reg),
      .c_id(c_id_reg),
      .c_retry(c_retry),
      .c_go(c_go),
      .c_set(c_set),
      .c_addr(c_addr_reg),
      .c_cpn(c_cpn_reg),
      .c_line(c_line_reg),
      .c_rsp_record(dec_record),
      .dec_ok(dec_ok),
      .dec_present(dec_present),
      .dec_way(dec_way),
      .dec_quarantined(dec_quarantined),
      .dec_holds_way(dec_holds_way),
      .dec_read(dec_read),
      .dec_data_write(dec_data_write),
      .dec_data_way(dec_data_way),
      .dec_victim(dec_victim),
      .dec_ev_line(dec_ev_line),
      .dec_sharers(dec_sharers),
      .dec_owner(dec_owner),
      .dec_dirty(dec_dirty),
      .dec_poison(dec_poison),
      .ev_free_index(ev_free_index),
      .fix_take(fix_take),
      .r_f_valid(r_f_valid_reg),
      .r_f_id(r_f_id_reg),
      .r_f_retry(r_f_retry_reg),
      .r_f_flit(r_f_flit_reg),
      .le_rd_rsp_data(le_rd_rsp_data),
      .le_rd_rsp_uncorrectable(le_rd_rsp_uncorrectable),
      .d_c_set(d_c_set),
      .le_wr_valid(le_wr_valid),
      .le_wr_set(le_wr_set),
      .le_wr_way(le_wr_way),
      .le_wr_data(le_wr_data),
      .le_ev_data_valid(le_ev_data_valid),
      .le_ev_data_index(le_ev_data_index),
      .le_ev_data_line(le_ev_data_line),
      .le_ev_data_bad(le_ev_data_bad),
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
      .f_new_error(f_new_error),
      .f_addr(f_addr),
      .fix_valid(fix_valid),
      .fix_issued(fix_issued),
      .fix_id(fix_id),
      .fix_kind(fix_kind),
      .fix_addr(fix_addr),
      .fix_cpn(fix_cpn),
      .fix_way(fix_way),
      .fix_sharers(fix_sharers),
      .fix_record(fix_record),
      .other_set(ld_c_set),
      .held_ways(le_held_ways),
      .own_held(own_held),
      .other_held(e_held_for_ld)
  );

  assign held_ways = le_held_ways | ld_held_ways;

  // Installs in lane D, from B to F
  // verilator lint_off UNUSEDSIGNAL
  wire [TAG_W-1:0] ld_c_tag_unused;
  // verilator lint_on UNUSEDSIGNAL

  zl2_tagdir_install #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W)
  ) u_install (
      .clk(clk),
      .rst_n(rst_n),
      .bank_id(bank_id),
      .b_valid(ld_b_valid_reg),
      .b_addr(ld_b_addr_reg),
      .b_cpn(ld_b_cpn_reg),
      .b_id(ld_op_id),
      .b_way(ld_op_way),
      .b_sharers(ld_op_sharers),
      .b_owner(ld_op_owner),
      .b_dirty(ld_op_dirty),
      .b_poison(ld_op_poison),
      .b_record(ld_op_record),
      .b_line_valid(ld_op_line_valid),
      .b_line(ld_op_line),
      .rd_word(ld_tag_rd_word),
      .d_wr_valid(d_tag_wr_valid),
      .d_wr_set(d_tag_wr_set),
      .d_wr_word(d_tag_wr_word),
      .e_wr_valid(le_tag_wr_valid),
      .e_wr_set(le_tag_wr_set),
      .e_wr_word(le_tag_wr_word),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .quarantine(quarantine),
      .held_sets(held_sets),
      .trk_resv_valid(trk_resv_valid),
      .trk_resv_index(trk_resv_index),
      .ev_free_valid(ev_free_valid),
      .ev_free_index(ev_free_index),
      .ev_quota_full(ev_quota_full),
      .d_c_set(d_c_set),
      .e_c_set(c_set),
      .e_held(e_held_for_ld),
      .c_valid(ld_c_valid_int),
      .c_set(ld_c_set),
      .c_tag(ld_c_tag_unused),
      .wr_valid(ld_tag_wr_valid_int),
      .wr_set(ld_tag_wr_set),
      .wr_word(ld_tag_wr_word),
      .trk_valid(ld_trk_valid),
      .trk_index(ld_trk_index),
      .trk_state(ld_trk_state),
      .trk_store(ld_trk_store),
      .trk_way(ld_trk_way),
      .trk_addr(ld_trk_addr),
      .trk_cpn(ld_trk_cpn),
      .trk_core(ld_trk_core),
      .trk_txn(ld_trk_txn),
      .trk_op(ld_trk_op),
      .ev_valid(ld_ev_valid),
      .ev_tag(ld_ev_tag),
      .ev_sharers(ld_ev_sharers),
      .ev_dirty(ld_ev_dirty),
      .ev_poison(ld_ev_poison),
      .ev_addr_valid(ld_ev_addr_valid),
      .ev_addr(ld_ev_addr),
      .ev_data_valid(ld_ev_data_valid),
      .ev_data_index(ld_ev_data_index),
      .ev_data_line(ld_ev_data_line),
      .ev_data_bad(ld_ev_data_bad),
      .data_wr_valid(ld_wr_valid),
      .data_wr_set(ld_wr_set),
      .data_wr_way(ld_wr_way),
      .data_wr_data(ld_wr_data),
      .rsp_valid(eop2_rsp_valid),
      .rsp_kind(eop2_rsp_kind),
      .rsp_id(eop2_rsp_id),
      .rsp_retry(eop2_rsp_retry),
      .rsp_ok(eop2_rsp_ok),
      .rsp_way(eop2_rsp_way),
      .rsp_quarantined(eop2_rsp_quarantined),
      .parity_new(ld_parity_new),
      .held_ways(ld_held_ways),
      .other_held(ld_held_for_e)
  );

  assign ld_c_valid = ld_c_valid_int;
  assign ld_tag_wr_valid = ld_tag_wr_valid_int;
  assign ld_quarantine = ld_parity_new;

endmodule
