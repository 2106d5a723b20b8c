// Busy-line tracker. Every line with an action in flight holds one entry:
// snoops outstanding, writeback data awaited, a completion ack awaited, or a
// pending-miss record. The pipeline writes whole entries, and the entry then
// moves on by itself as acks and data land, asking the pipeline for a pass
// when it is ready to finish. Records that a swap brings in go to a record
// store beside the entries, whose slots the line mover alone reserves, and
// which drains into free entries once their frame is unlocked. We search the
// entries and the store at B and register the hits, so stage C only picks
// from flops.
module zl2_tracker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    free_valid,
    free_index,
    take_valid,
    take_index,
    store_free_valid,
    store_free_index,
    resv_valid,
    resv_index,
    store_empty,
    look_set,
    look_tag,
    look_lane,
    look_match,
    look_store,
    look_index,
    look_miss_record,
    look_core,
    look_txn,
    look_kind,
    busy_set,
    busy_tag,
    busy_ways,
    cmd_valid,
    cmd_store,
    cmd_take,
    cmd_index,
    cmd_state,
    cmd_set,
    cmd_tag,
    cmd_way,
    cmd_addr,
    cmd_cpn,
    cmd_core,
    cmd_txn,
    cmd_op,
    cmd_grant,
    cmd_err,
    cmd_snoop_mask,
    cmd_snoop_down,
    cmd_link_valid,
    cmd_link_fill,
    op_valid,
    op_index,
    op_wbdata,
    op_way,
    op_addr,
    op_cpn,
    op_core,
    op_txn,
    op_op,
    op_grant,
    op_err,
    op_dirty_data,
    op_link_valid,
    op_link_fill,
    op_take,
    ack_valid,
    ack_comp,
    ack_core,
    ack_txn,
    wb_core,
    wb_txn,
    wb_match,
    wb_index,
    land_valid,
    land_index,
    land_core,
    land_snoop,
    snoop_credit,
    snoop_valid,
    snoop_index,
    snoop_core,
    snoop_down,
    snoop_addr,
    snoop_take,
    handoff,
    retire,
    busy,
    reserved,
    lock_valid,
    lock_frame,
    lock_busy,
    lock_records,
    wake_valid,
    wake_index,
    wake_err
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;
  localparam STORE_STATE_W = 2;
  localparam FILL_IDX_W = BANK_W;

  input clk;
  input rst_n;
  // Free entry
  output free_valid;
  output [TRK_W-1:0] free_index;
  // Entry for a fill whose record is in the store
  output take_valid;
  output [TRK_W-1:0] take_index;
  // Record store slots, free and reserved for an incoming record
  output store_free_valid;
  output [TRK_W-1:0] store_free_index;
  output resv_valid;
  output [TRK_W-1:0] resv_index;
  output store_empty;
  // Line lookup from the decide stage, lane E's when look_lane is set
  input [SET_W-1:0] look_set;
  input [TAG_W-1:0] look_tag;
  input look_lane;
  output look_match;
  output look_store;
  output [TRK_W-1:0] look_index;
  output look_miss_record;
  output [CORE_W-1:0] look_core;
  output [TXN_W-1:0] look_txn;
  output [REQ_KIND_W-1:0] look_kind;
  // Busy ways of each lane's set at B, ready at C. The entries and the
  // store are searched for each lane's line at B too, and look_set must
  // then carry the same line at C.
  input [2*SET_W-1:0] busy_set;
  input [2*TAG_W-1:0] busy_tag;
  output [2*WAYS-1:0] busy_ways;
  // Whole-entry write from the decide stage. With cmd_store it writes the
  // store slot cmd_index, and with cmd_take the entry takes the record
  // that the lookup found in the store.
  input cmd_valid;
  input cmd_store;
  input cmd_take;
  input [TRK_W-1:0] cmd_index;
  input [TRK_STATE_W-1:0] cmd_state;
  input [SET_W-1:0] cmd_set;
  input [TAG_W-1:0] cmd_tag;
  input [WAY_W-1:0] cmd_way;
  input [LINE_ADDR_W-1:0] cmd_addr;
  input [CPN_W-1:0] cmd_cpn;
  input [CORE_W-1:0] cmd_core;
  input [TXN_W-1:0] cmd_txn;
  input [OP_W-1:0] cmd_op;
  input [STATE_W-1:0] cmd_grant;
  input cmd_err;
  input [NUM_CORES-1:0] cmd_snoop_mask;
  input cmd_snoop_down;
  input cmd_link_valid;
  input [FILL_IDX_W-1:0] cmd_link_fill;
  // Pass request to the scheduler
  output op_valid;
  output [TRK_W-1:0] op_index;
  output op_wbdata;
  output [WAY_W-1:0] op_way;
  output [LINE_ADDR_W-1:0] op_addr;
  output [CPN_W-1:0] op_cpn;
  output [CORE_W-1:0] op_core;
  output [TXN_W-1:0] op_txn;
  output [OP_W-1:0] op_op;
  output [STATE_W-1:0] op_grant;
  output op_err;
  output op_dirty_data;
  output op_link_valid;
  output [FILL_IDX_W-1:0] op_link_fill;
  input op_take;
  // Responses from agents, up to two a cycle
  input [1:0] ack_valid;
  input [1:0] ack_comp;
  input [2*CORE_W-1:0] ack_core;
  input [2*TXN_W-1:0] ack_txn;
  // Writeback data owner lookup, one per data port
  input [2*CORE_W-1:0] wb_core;
  input [2*TXN_W-1:0] wb_txn;
  output [1:0] wb_match;
  output [2*TRK_W-1:0] wb_index;
  // Lines landed for tracker entries
  input [1:0] land_valid;
  input [2*TRK_W-1:0] land_index;
  input [2*CORE_W-1:0] land_core;
  input [1:0] land_snoop;
  // Snoop issue
  input [NUM_CLUSTERS-1:0] snoop_credit;
  output snoop_valid;
  output [TRK_W-1:0] snoop_index;
  output [CORE_W-1:0] snoop_core;
  output snoop_down;
  output [LINE_ADDR_W-1:0] snoop_addr;
  input snoop_take;
  output [TRACKER_ENTRIES-1:0] handoff;
  output [TRACKER_ENTRIES-1:0] retire;
  output [TRACKER_ENTRIES-1:0] busy;
  output [TRACKER_ENTRIES-1:0] reserved;
  input [1:0] lock_valid;
  input [2*CPN_W-1:0] lock_frame;
  output [1:0] lock_busy;
  output [2*LOCK_RECORDS_W-1:0] lock_records;
  // A maintenance write of this entry's line has finished
  input wake_valid;
  input [TRK_W-1:0] wake_index;
  input wake_err;


  localparam [TRK_STATE_W-1:0] T_FREE = 4'd0;
  localparam [TRK_STATE_W-1:0] T_MISS = 4'd1;
  localparam [TRK_STATE_W-1:0] T_SNOOP = 4'd2;
  localparam [TRK_STATE_W-1:0] T_DONE = 4'd3;
  localparam [TRK_STATE_W-1:0] T_WB_WAIT = 4'd4;
  localparam [TRK_STATE_W-1:0] T_WB_READY = 4'd5;
  localparam [TRK_STATE_W-1:0] T_ACK_WAIT = 4'd6;
  localparam [TRK_STATE_W-1:0] T_HANDOFF = 4'd7;
  localparam [TRK_STATE_W-1:0] T_PASS = 4'd8;
  localparam [TRK_STATE_W-1:0] T_RESV = 4'd9;
  localparam [TRK_STATE_W-1:0] T_MAINT = 4'd10;

  localparam CORE_IDX_W = $clog2(NUM_CORES);
  localparam N = TRACKER_ENTRIES;

  reg [TRK_STATE_W-1:0] state_reg[0:N-1];
  reg [SET_W-1:0] set_reg[0:N-1];
  reg [TAG_W-1:0] tag_reg[0:N-1];
  reg [WAY_W-1:0] way_reg[0:N-1];
  reg [LINE_ADDR_W-1:0] addr_reg[0:N-1];
  reg [CPN_W-1:0] cpn_reg[0:N-1];
  reg [CORE_W-1:0] core_reg[0:N-1];
  reg [TXN_W-1:0] txn_reg[0:N-1];
  reg [OP_W-1:0] op_reg[0:N-1];
  reg [STATE_W-1:0] grant_reg[0:N-1];
  reg err_reg[0:N-1];
  reg [NUM_CORES-1:0] to_send_reg[0:N-1];
  reg [NUM_CORES-1:0] pending_reg[0:N-1];
  reg down_reg[0:N-1];
  reg dirty_data_reg[0:N-1];
  reg link_valid_reg[0:N-1];
  reg [FILL_IDX_W-1:0] link_fill_reg[0:N-1];


  // Free entry and state vectors
  reg [N-1:0] free_vec;
  reg [N-1:0] op_ready_vec;
  reg [N-1:0] handoff_vec;
  reg [N-1:0] busy_vec;
  reg [N-1:0] line_vec;

  always @(*) begin : state_vectors
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      free_vec[i] = state_reg[i] == T_FREE;
      line_vec[i] = state_reg[i] != T_FREE;
      op_ready_vec[i] = state_reg[i] == T_DONE || state_reg[i] == T_WB_READY;
      handoff_vec[i] = state_reg[i] == T_HANDOFF;
      busy_vec[i] = state_reg[i] != T_FREE;
    end
  end

  // Demand takes the lowest free entry and a drain the highest, and a drain
  // goes first for the last one
  reg [TRK_W-1:0] free_pick;
  reg [TRK_W-1:0] drain_entry;
  always @(*) begin : free_scan
    integer i;
    free_pick   = {TRK_W{1'b0}};
    drain_entry = {TRK_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (free_vec[i]) begin
        free_pick = i[TRK_W-1:0];
      end
    end
    for (i = 0; i < N; i = i + 1) begin
      if (free_vec[i]) begin
        drain_entry = i[TRK_W-1:0];
      end
    end
  end

  wire drain_ready;
  wire entry_cmd = cmd_valid && !cmd_store;
  wire any_free = |free_vec;
  wire demand_free = any_free && !(drain_ready && free_pick == drain_entry);

  assign free_valid = demand_free;
  assign free_index = free_pick;

  assign handoff = handoff_vec;
  assign busy = busy_vec;

  // Line lookup at C, from the entry matches of each lane registered at B
  reg [2*N-1:0] line_hit_reg;
  reg match_found;
  reg [TRK_W-1:0] match_pick;
  wire [N-1:0] line_hit = look_lane ? line_hit_reg[N+:N] : line_hit_reg[0+:N];

  always @(*) begin : line_lookup
    integer i;
    match_found = |line_hit;
    match_pick  = {TRK_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (line_hit[i]) begin
        match_pick = i[TRK_W-1:0];
      end
    end
  end

  // Entry a fill takes for a record in the store: a free one, or else one
  // whose record trades places with it
  reg [N-1:0] miss_vec;
  reg [TRK_W-1:0] miss_pick;

  always @(*) begin : miss_scan
    integer i;
    miss_pick = {TRK_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      miss_vec[i] = state_reg[i] == T_MISS;
      if (miss_vec[i]) begin
        miss_pick = i[TRK_W-1:0];
      end
    end
  end

  wire [TRK_W-1:0] take_pick = demand_free ? free_pick : miss_pick;
  wire take_trade = !demand_free;

  assign take_valid = demand_free || |miss_vec;
  assign take_index = take_pick;

  // Record store
  localparam [STORE_STATE_W-1:0] S_FREE = 2'd0;
  localparam [STORE_STATE_W-1:0] S_RESV = 2'd1;
  localparam [STORE_STATE_W-1:0] S_RECORD = 2'd2;

  reg [STORE_STATE_W-1:0] store_state_reg[0:N-1];
  reg [SET_W-1:0] store_set_reg[0:N-1];
  reg [TAG_W-1:0] store_tag_reg[0:N-1];
  reg [WAY_W-1:0] store_way_reg[0:N-1];
  reg [LINE_ADDR_W-1:0] store_addr_reg[0:N-1];
  reg [CPN_W-1:0] store_cpn_reg[0:N-1];
  reg [CORE_W-1:0] store_core_reg[0:N-1];
  reg [TXN_W-1:0] store_txn_reg[0:N-1];
  reg [OP_W-1:0] store_op_reg[0:N-1];

  reg [N-1:0] store_free_vec;
  reg [N-1:0] store_resv_vec;
  reg [N-1:0] store_record_vec;
  reg [N-1:0] store_drain_vec;
  reg [N-1:0] store_locked_reg;
  reg [TRK_W-1:0] store_free_pick;
  reg [TRK_W-1:0] store_resv_pick;
  reg [TRK_W-1:0] drain_pick;

  always @(*) begin : store_vectors
    integer k;
    store_free_pick = {TRK_W{1'b0}};
    store_resv_pick = {TRK_W{1'b0}};
    drain_pick = {TRK_W{1'b0}};
    for (k = N - 1; k >= 0; k = k - 1) begin
      store_free_vec[k]   = store_state_reg[k] == S_FREE;
      store_resv_vec[k]   = store_state_reg[k] == S_RESV;
      store_record_vec[k] = store_state_reg[k] == S_RECORD;
      store_drain_vec[k]  = store_record_vec[k] && !store_locked_reg[k];
      if (store_free_vec[k]) begin
        store_free_pick = k[TRK_W-1:0];
      end
      if (store_resv_vec[k]) begin
        store_resv_pick = k[TRK_W-1:0];
      end
      if (store_drain_vec[k]) begin
        drain_pick = k[TRK_W-1:0];
      end
    end
  end

  assign store_free_valid = |store_free_vec;
  assign store_free_index = store_free_pick;
  assign resv_valid = |store_resv_vec;
  assign resv_index = store_resv_pick;
  assign reserved = store_resv_vec;
  assign store_empty = ~|(store_record_vec | store_resv_vec);

  // Registered store hit of the line at C, per lane
  reg store_hit_reg[0:1];
  reg [TRK_W-1:0] store_slot_reg[0:1];
  wire store_hit = look_lane ? store_hit_reg[1] : store_hit_reg[0];
  wire [TRK_W-1:0] store_slot = look_lane ? store_slot_reg[1] : store_slot_reg[0];

  // Store writes. A record of a locked frame stays in the store, because
  // its fill is refused until the unlock and the entry would be lost to
  // demand for the whole lock. The lock compare is registered to keep it off
  // the fill's entry choice, and a slot written in the cycle before counts
  // as locked. A drain runs beside a command that writes neither its entry
  // nor its slot.
  wire store_cmd = cmd_valid && cmd_store;
  wire store_take = cmd_valid && cmd_take;
  assign drain_ready = |store_drain_vec;
  // cmd_valid comes late, so it picks between the two outcomes last
  wire drain_free = any_free && drain_ready;
  wire drain_with_cmd = drain_free && !(!cmd_store && cmd_index == drain_entry)
      && !(cmd_store && cmd_index == drain_pick) && !(cmd_take && store_slot == drain_pick);
  wire drain = cmd_valid ? drain_with_cmd : drain_free;

  // Busy ways of the two sets at B, one set per lane. zl2_tagdir_pipe
  // registers them for C and adds its own command of the same cycle, so the
  // register is timed inside the pipe.
  reg [WAYS-1:0] busy_ways_look[0:1];

  always @(*) begin : busy_lookup
    integer p;
    integer i;
    for (p = 0; p < 2; p = p + 1) begin
      busy_ways_look[p] = {WAYS{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (line_vec[i] && state_reg[i] != T_MISS && set_reg[i] == busy_set[p*SET_W+:SET_W]) begin
          busy_ways_look[p][way_reg[i]] = 1'b1;
        end
      end
    end
  end

  assign busy_ways = {busy_ways_look[1], busy_ways_look[0]};

  // Entries on a line of a frame being swapped. An open pending-miss record
  // travels with the frame, so it does not count as busy. The records are
  // counted instead, so that the partner can reserve a tracker entry for
  // each before the stream.
  reg [1:0] lock_busy_vec;

  always @(*) begin : lock_lookup
    integer f;
    integer i;
    lock_busy_vec = 2'b00;
    for (f = 0; f < 2; f = f + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (line_vec[i] && state_reg[i] != T_MISS && cpn_reg[i] == lock_frame[f*CPN_W+:CPN_W]) begin
          lock_busy_vec[f] = 1'b1;
        end
      end
    end
  end

  // Records are counted from a registered mark per entry and lock, so the
  // count starts at flops and not at the lock frame compare. A record opens
  // and closes only through a command, so the mark takes the command's entry
  // in the same cycle and the count is exact. Only a new lock frame shows a
  // cycle late, well within the eight cycles the line mover waits after
  // setting a lock.
  reg [N-1:0] record_mark_reg[0:1];
  reg [LOCK_RECORDS_W-1:0] lock_records_count[0:1];
  wire cmd_record = entry_cmd && cmd_state == T_MISS;

  always @(posedge clk) begin : record_marks
    integer f;
    integer i;
    reg cmd_frame;
    for (f = 0; f < 2; f = f + 1) begin
      cmd_frame = cmd_cpn == lock_frame[f*CPN_W+:CPN_W];
      for (i = 0; i < N; i = i + 1) begin
        if (!rst_n) begin
          record_mark_reg[f][i] <= 1'b0;
        end else if (entry_cmd && cmd_index == i[TRK_W-1:0]) begin
          record_mark_reg[f][i] <= cmd_record && cmd_frame;
        end else if (drain && drain_entry == i[TRK_W-1:0]) begin
          record_mark_reg[f][i] <= store_cpn_reg[drain_pick] == lock_frame[f*CPN_W+:CPN_W];
        end else begin
          record_mark_reg[f][i] <= state_reg[i] == T_MISS
              && cpn_reg[i] == lock_frame[f*CPN_W+:CPN_W];
        end
      end
    end
  end

  always @(*) begin : record_count
    integer f;
    integer i;
    for (f = 0; f < 2; f = f + 1) begin
      lock_records_count[f] = {LOCK_RECORDS_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        lock_records_count[f] = lock_records_count[f] + {{(LOCK_RECORDS_W - 1) {1'b0}}, record_mark_reg[f][i]};
      end
    end
  end

  assign lock_busy = lock_busy_vec;
  assign lock_records = {lock_records_count[1], lock_records_count[0]};
  // A line has at most one record, in the entries or in the store
  assign look_match = match_found || store_hit;
  assign look_store = store_hit;
  assign look_index = store_hit ? store_slot : match_pick;
  assign look_miss_record = store_hit || (match_found && state_reg[match_pick] == T_MISS);
  assign look_core = store_hit ? store_core_reg[store_slot] : core_reg[match_pick];
  assign look_txn = store_hit ? store_txn_reg[store_slot] : txn_reg[match_pick];
  assign look_kind = store_hit ? store_op_reg[store_slot][REQ_KIND_W-1:0]
      : op_reg[match_pick][REQ_KIND_W-1:0];

  // Pass request. The entry to pass is chosen a cycle ahead into a
  // candidate register, so the arbiter stays off the scheduler's pick. The
  // choice looks at the states of the next cycle without the pipeline's
  // command, so an entry that acks or data make ready is offered in its
  // first ready cycle, and one that a command makes ready a cycle later.
  // The offer checks the entry's state again and reads its fields through
  // the registered index.
  reg [N-1:0] ready_soon;
  reg cand_valid_reg;
  reg [TRK_W-1:0] cand_index_reg;
  reg [N-1:0] cand_mask;

  wire op_offer = cand_valid_reg && op_ready_vec[cand_index_reg];
  wire cand_load = !op_offer || op_take;

  always @(*) begin : candidate_mask
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      cand_mask[i] = cand_valid_reg && cand_index_reg == i[TRK_W-1:0];
    end
  end

  wire [N-1:0] pick_request = ready_soon & ~cand_mask;
  wire [N-1:0] op_grant_vec;

  zl2_rr_arb #(
      .N(N)
  ) u_op_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(pick_request),
      .accept(cand_load),
      .grant(op_grant_vec)
  );

  reg [TRK_W-1:0] op_pick;
  always @(*) begin : pass_index
    integer i;
    op_pick = {TRK_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (op_grant_vec[i]) begin
        op_pick = i[TRK_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
      cand_index_reg <= {TRK_W{1'b0}};
    end else if (cand_load) begin
      cand_valid_reg <= |pick_request;
      cand_index_reg <= op_pick;
    end
  end

  assign op_valid = op_offer;
  assign op_index = cand_index_reg;
  assign op_wbdata = state_reg[cand_index_reg] == T_WB_READY;
  assign op_way = way_reg[cand_index_reg];
  assign op_addr = addr_reg[cand_index_reg];
  assign op_cpn = cpn_reg[cand_index_reg];
  assign op_core = core_reg[cand_index_reg];
  assign op_txn = txn_reg[cand_index_reg];
  assign op_op = op_reg[cand_index_reg];
  assign op_grant = grant_reg[cand_index_reg];
  assign op_err = err_reg[cand_index_reg];
  assign op_dirty_data = dirty_data_reg[cand_index_reg];
  assign op_link_valid = link_valid_reg[cand_index_reg];
  assign op_link_fill = link_fill_reg[cand_index_reg];

  // Writeback data owner lookup
  reg [1:0] wb_found;
  reg [TRK_W-1:0] wb_pick[0:1];

  always @(*) begin : writeback_lookup
    integer i;
    integer p;
    for (p = 0; p < 2; p = p + 1) begin
      wb_found[p] = 1'b0;
      wb_pick[p]  = {TRK_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (state_reg[i] == T_WB_WAIT && core_reg[i] == wb_core[p*CORE_W+:CORE_W]
            && txn_reg[i] == wb_txn[p*TXN_W+:TXN_W]) begin
          wb_found[p] = 1'b1;
          wb_pick[p]  = i[TRK_W-1:0];
        end
      end
    end
  end

  assign wb_match = wb_found;
  assign wb_index = {wb_pick[1], wb_pick[0]};

  // Snoop choice, first entry with a core whose agent holds a credit
  reg [NUM_CORES-1:0] core_credit;
  reg [NUM_CORES-1:0] eligible[0:N-1];
  reg [N-1:0] snoop_ready_vec;

  always @(*) begin : snoop_eligible
    integer i;
    integer c;
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      core_credit[c] = snoop_credit[c/2];
    end
    for (i = 0; i < N; i = i + 1) begin
      eligible[i] = (state_reg[i] == T_SNOOP) ? (to_send_reg[i] & core_credit) : {NUM_CORES{1'b0}};
      snoop_ready_vec[i] = |eligible[i];
    end
  end

  wire [N-1:0] snoop_grant_vec;

  zl2_rr_arb #(
      .N(N)
  ) u_snoop_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(snoop_ready_vec),
      .accept(snoop_take),
      .grant(snoop_grant_vec)
  );

  // Each entry's first eligible core is found beside the arbiter, so the
  // grant only selects it
  reg [CORE_W-1:0] first_core[0:N-1];

  always @(*) begin : snoop_first_core
    integer i;
    integer c;
    for (i = 0; i < N; i = i + 1) begin
      first_core[i] = {CORE_W{1'b0}};
      for (c = NUM_CORES - 1; c >= 0; c = c - 1) begin
        if (eligible[i][c]) begin
          first_core[i] = c[CORE_W-1:0];
        end
      end
    end
  end

  reg [TRK_W-1:0] snoop_pick;
  reg [CORE_W-1:0] snoop_core_pick;
  reg snoop_down_pick;
  reg [LINE_ADDR_W-1:0] snoop_addr_pick;

  always @(*) begin : snoop_pick_index
    integer i;
    snoop_pick = {TRK_W{1'b0}};
    snoop_core_pick = {CORE_W{1'b0}};
    snoop_down_pick = 1'b0;
    snoop_addr_pick = {LINE_ADDR_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (snoop_grant_vec[i]) begin
        snoop_pick = i[TRK_W-1:0];
      end
      snoop_core_pick = snoop_core_pick | (first_core[i] & {CORE_W{snoop_grant_vec[i]}});
      snoop_down_pick = snoop_down_pick | (down_reg[i] & snoop_grant_vec[i]);
      snoop_addr_pick = snoop_addr_pick | (addr_reg[i] & {LINE_ADDR_W{snoop_grant_vec[i]}});
    end
  end

  assign snoop_valid = |snoop_ready_vec;
  assign snoop_index = snoop_pick;
  assign snoop_core  = snoop_core_pick;
  assign snoop_down  = snoop_down_pick;
  assign snoop_addr  = snoop_addr_pick;

  // Entry updates
  reg [N-1:0] retire_vec;
  reg [NUM_CORES-1:0] pending_next[0:N-1];
  reg [NUM_CORES-1:0] to_send_next[0:N-1];
  reg [TRK_STATE_W-1:0] state_next[0:N-1];
  reg dirty_data_next[0:N-1];

  always @(*) begin : entry_next
    integer i;
    integer p;
    reg [NUM_CORES-1:0] pending_acked;
    reg wb_landed;
    retire_vec = {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      pending_acked = pending_reg[i];
      wb_landed = 1'b0;
      pending_next[i] = pending_reg[i];
      to_send_next[i] = to_send_reg[i];
      state_next[i] = state_reg[i];
      dirty_data_next[i] = dirty_data_reg[i];

      if (snoop_take && snoop_pick == i[TRK_W-1:0]) begin
        to_send_next[i][snoop_core_pick[CORE_IDX_W-1:0]] = 1'b0;
        pending_next[i][snoop_core_pick[CORE_IDX_W-1:0]] = 1'b1;
      end

      for (p = 0; p < 2; p = p + 1) begin
        if (ack_valid[p] && !ack_comp[p] && ack_txn[p*TXN_W+:TRK_W] == i[TRK_W-1:0]) begin
          pending_next[i][ack_core[p*CORE_W+:CORE_IDX_W]] = 1'b0;
          pending_acked[ack_core[p*CORE_W+:CORE_IDX_W]]   = 1'b0;
        end
        if (land_valid[p] && land_index[p*TRK_W+:TRK_W] == i[TRK_W-1:0]) begin
          if (land_snoop[p]) begin
            pending_next[i][land_core[p*CORE_W+:CORE_IDX_W]] = 1'b0;
            pending_acked[land_core[p*CORE_W+:CORE_IDX_W]] = 1'b0;
            dirty_data_next[i] = 1'b1;
          end else if (state_reg[i] == T_WB_WAIT) begin
            state_next[i] = T_WB_READY;
            wb_landed = 1'b1;
          end
        end
        if (ack_valid[p] && ack_comp[p] && state_reg[i] == T_ACK_WAIT
            && core_reg[i] == ack_core[p*CORE_W+:CORE_W]
            && txn_reg[i] == ack_txn[p*TXN_W+:TXN_W]) begin
          if (link_valid_reg[i]) begin
            state_next[i] = T_HANDOFF;
          end else begin
            state_next[i] = T_FREE;
            retire_vec[i] = 1'b1;
          end
        end
      end

      if (state_reg[i] == T_SNOOP && to_send_next[i] == {NUM_CORES{1'b0}}
          && pending_next[i] == {NUM_CORES{1'b0}}) begin
        state_next[i] = T_DONE;
      end

      if (wake_valid && wake_index == i[TRK_W-1:0] && state_reg[i] == T_MAINT) begin
        state_next[i] = T_DONE;
      end

      // The candidate choice leaves out the snoop pick of this cycle, which
      // comes late from the credits. An entry whose snoop leaves now has a
      // core pending, so it is not done in the next cycle either.
      ready_soon[i] = state_reg[i] == T_DONE || state_reg[i] == T_WB_READY
          || (state_reg[i] == T_WB_WAIT && wb_landed)
          || (state_reg[i] == T_MAINT && wake_valid && wake_index == i[TRK_W-1:0])
          || (state_reg[i] == T_SNOOP && to_send_reg[i] == {NUM_CORES{1'b0}}
              && pending_acked == {NUM_CORES{1'b0}});
      if (op_take && cand_index_reg == i[TRK_W-1:0]) begin
        state_next[i] = T_PASS;
      end
    end
  end

  // Store slot writes. A slot's record leaves when its slot is written, and
  // the slot then retires its index a cycle later, as a freed entry does.
  reg [N-1:0] store_write_vec;
  reg [STORE_STATE_W-1:0] store_state_new[0:N-1];
  reg [STORE_STATE_W-1:0] command_state;
  reg [N-1:0] store_left_reg;

  always @(*) begin : store_write_select
    integer k;
    case (cmd_state)
      T_MISS:  command_state = S_RECORD;
      T_RESV:  command_state = S_RESV;
      default: command_state = S_FREE;
    endcase
    for (k = 0; k < N; k = k + 1) begin
      store_write_vec[k] = 1'b1;
      if (store_cmd && cmd_index == k[TRK_W-1:0]) begin
        store_state_new[k] = command_state;
      end else if (store_take && store_slot == k[TRK_W-1:0]) begin
        store_state_new[k] = take_trade ? S_RECORD : S_FREE;
      end else if (drain && drain_pick == k[TRK_W-1:0]) begin
        store_state_new[k] = S_FREE;
      end else begin
        store_write_vec[k] = 1'b0;
        store_state_new[k] = store_state_reg[k];
      end
    end
  end

  always @(posedge clk) begin : store_entry_state
    integer k;
    for (k = 0; k < N; k = k + 1) begin
      if (!rst_n) begin
        store_state_reg[k]  <= S_FREE;
        store_left_reg[k]   <= 1'b0;
        store_locked_reg[k] <= 1'b0;
      end else begin
        store_left_reg[k] <= store_write_vec[k] && store_record_vec[k];
        store_locked_reg[k] <= store_write_vec[k]
            || (lock_valid[0] && store_cpn_reg[k] == lock_frame[0+:CPN_W])
            || (lock_valid[1] && store_cpn_reg[k] == lock_frame[CPN_W+:CPN_W]);
        if (store_write_vec[k]) begin
          store_state_reg[k] <= store_state_new[k];
        end
      end
    end
  end

  // A trade moves the taken entry's record into the fill's slot
  always @(posedge clk) begin : store_entry_fields
    integer k;
    for (k = 0; k < N; k = k + 1) begin
      if (store_cmd && cmd_index == k[TRK_W-1:0]) begin
        store_set_reg[k]  <= cmd_set;
        store_tag_reg[k]  <= cmd_tag;
        store_way_reg[k]  <= cmd_way;
        store_addr_reg[k] <= cmd_addr;
        store_cpn_reg[k]  <= cmd_cpn;
        store_core_reg[k] <= cmd_core;
        store_txn_reg[k]  <= cmd_txn;
        store_op_reg[k]   <= cmd_op;
      end else if (store_take && store_slot == k[TRK_W-1:0]) begin
        store_set_reg[k]  <= set_reg[take_pick];
        store_tag_reg[k]  <= tag_reg[take_pick];
        store_way_reg[k]  <= way_reg[take_pick];
        store_addr_reg[k] <= addr_reg[take_pick];
        store_cpn_reg[k]  <= cpn_reg[take_pick];
        store_core_reg[k] <= core_reg[take_pick];
        store_txn_reg[k]  <= txn_reg[take_pick];
        store_op_reg[k]   <= op_reg[take_pick];
      end
    end
  end

  // Store search at B. A slot written in this cycle is compared with what
  // it will hold, so the registered hit is current at C. A store command
  // comes from the operation that owns the lookup, so its line is the
  // lookup's line. cmd_valid comes at the end of stage C, so the search is
  // made for both of its values and cmd_valid picks one at the flops. A
  // line has one record at most, so the slot is the OR of the hit indexes.
  reg store_hit_next[0:1];
  reg [TRK_W-1:0] store_slot_next[0:1];

  wire record_from_cmd = command_state == S_RECORD;

  always @(*) begin : store_search
    integer p;
    integer k;
    reg [SET_W-1:0] line_set;
    reg [TAG_W-1:0] line_tag;
    reg new_line;
    reg held_hit;
    reg idle_hit;
    reg cmd_hit;
    reg idle_any;
    reg cmd_any;
    reg [TRK_W-1:0] idle_slot;
    reg [TRK_W-1:0] cmd_slot;
    for (p = 0; p < 2; p = p + 1) begin
      line_set = busy_set[p*SET_W+:SET_W];
      line_tag = busy_tag[p*TAG_W+:TAG_W];
      new_line = cmd_store ? look_set == line_set && look_tag == line_tag
          : set_reg[take_pick] == line_set && tag_reg[take_pick] == line_tag;
      idle_any = 1'b0;
      cmd_any = 1'b0;
      idle_slot = {TRK_W{1'b0}};
      cmd_slot = {TRK_W{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        held_hit = store_record_vec[k] && store_set_reg[k] == line_set
            && store_tag_reg[k] == line_tag;
        idle_hit = held_hit && !(drain_free && drain_pick == k[TRK_W-1:0]);
        if (cmd_store && cmd_index == k[TRK_W-1:0]) begin
          cmd_hit = record_from_cmd && new_line;
        end else if (cmd_take && store_slot == k[TRK_W-1:0]) begin
          cmd_hit = take_trade && new_line;
        end else begin
          cmd_hit = held_hit && !(drain_with_cmd && drain_pick == k[TRK_W-1:0]);
        end
        idle_any  = idle_any || idle_hit;
        cmd_any   = cmd_any || cmd_hit;
        idle_slot = idle_slot | (k[TRK_W-1:0] & {TRK_W{idle_hit}});
        cmd_slot  = cmd_slot | (k[TRK_W-1:0] & {TRK_W{cmd_hit}});
      end
      store_hit_next[p]  = cmd_valid ? cmd_any : idle_any;
      store_slot_next[p] = cmd_valid ? cmd_slot : idle_slot;
    end
  end

  always @(posedge clk) begin : store_search_regs
    integer p;
    for (p = 0; p < 2; p = p + 1) begin
      if (!rst_n) begin
        store_hit_reg[p]  <= 1'b0;
        store_slot_reg[p] <= {TRK_W{1'b0}};
      end else begin
        store_hit_reg[p]  <= store_hit_next[p];
        store_slot_reg[p] <= store_slot_next[p];
      end
    end
  end

  // Entry search at B. Each lane's line is compared with what every entry
  // will hold at C: the line of the command or the drain that writes it,
  // or else its own line unless an ack retires it. As in the store search,
  // both values of cmd_valid are searched and cmd_valid picks at the flops.
  reg [2*N-1:0] line_hit_next;

  always @(*) begin : line_search
    integer p;
    integer i;
    reg [SET_W-1:0] line_set;
    reg [TAG_W-1:0] line_tag;
    reg cmd_line;
    reg drain_line;
    reg stay_hit;
    reg idle_hit;
    reg cmd_hit;
    for (p = 0; p < 2; p = p + 1) begin
      line_set   = busy_set[p*SET_W+:SET_W];
      line_tag   = busy_tag[p*TAG_W+:TAG_W];
      cmd_line   = cmd_state != T_FREE && cmd_set == line_set && cmd_tag == line_tag;
      drain_line = store_set_reg[drain_pick] == line_set && store_tag_reg[drain_pick] == line_tag;
      for (i = 0; i < N; i = i + 1) begin
        stay_hit = line_vec[i] && !retire_vec[i] && set_reg[i] == line_set
            && tag_reg[i] == line_tag;
        idle_hit = (drain_free && drain_entry == i[TRK_W-1:0]) ? drain_line : stay_hit;
        if (!cmd_store && cmd_index == i[TRK_W-1:0]) begin
          cmd_hit = cmd_line;
        end else if (drain_with_cmd && drain_entry == i[TRK_W-1:0]) begin
          cmd_hit = drain_line;
        end else begin
          cmd_hit = stay_hit;
        end
        line_hit_next[p*N+i] = cmd_valid ? cmd_hit : idle_hit;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      line_hit_reg <= {2 * N{1'b0}};
    end else begin
      line_hit_reg <= line_hit_next;
    end
  end

  // Entries the pipeline frees retire too, a cycle later. The free comes at
  // the end of stage C, and a waiting slot or repair only wakes later for it.
  reg [N-1:0] freed_reg;
  always @(posedge clk) begin : freed_entries
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        freed_reg[i] <= 1'b0;
      end else begin
        freed_reg[i] <= entry_cmd && cmd_index == i[TRK_W-1:0] && cmd_state == T_FREE;
      end
    end
  end

  assign retire = retire_vec | freed_reg | store_left_reg;

  // Entry writes. cmd_valid comes at the end of stage C, so each entry's next
  // value is built for both of its values and cmd_valid picks one at the
  // flops, after the index decode and the drain choice.
  localparam FIELDS_W = SET_W + TAG_W + WAY_W + LINE_ADDR_W + CPN_W + CORE_W + TXN_W + OP_W
      + STATE_W + 1;
  localparam PROGRESS_W = TRK_STATE_W + 2 * NUM_CORES + 2;

  wire [FIELDS_W-1:0] cmd_fields = {
    cmd_set, cmd_tag, cmd_way, cmd_addr, cmd_cpn, cmd_core, cmd_txn, cmd_op, cmd_grant, cmd_err
  };
  wire [FIELDS_W-1:0] drain_fields = {
    store_set_reg[drain_pick],
    store_tag_reg[drain_pick],
    store_way_reg[drain_pick],
    store_addr_reg[drain_pick],
    store_cpn_reg[drain_pick],
    store_core_reg[drain_pick],
    store_txn_reg[drain_pick],
    store_op_reg[drain_pick],
    {STATE_W{1'b0}},
    1'b0
  };
  wire [PROGRESS_W-1:0] drain_progress = {T_MISS, {(2 * NUM_CORES + 2) {1'b0}}};

  reg [FIELDS_W-1:0] fields_with_cmd[0:N-1];
  reg [FIELDS_W-1:0] fields_without_cmd[0:N-1];
  reg [PROGRESS_W-1:0] progress_with_cmd[0:N-1];
  reg [PROGRESS_W-1:0] progress_without_cmd[0:N-1];
  reg [N-1:0] cmd_entry_vec;

  always @(*) begin : entry_writes
    integer i;
    reg [FIELDS_W-1:0] kept_fields;
    reg [PROGRESS_W-1:0] kept_progress;
    reg [PROGRESS_W-1:0] cmd_progress;
    for (i = 0; i < N; i = i + 1) begin
      cmd_entry_vec[i] = !cmd_store && cmd_index == i[TRK_W-1:0];

      kept_fields = {
        set_reg[i],
        tag_reg[i],
        way_reg[i],
        addr_reg[i],
        cpn_reg[i],
        core_reg[i],
        txn_reg[i],
        op_reg[i],
        grant_reg[i],
        (wake_valid && wake_index == i[TRK_W-1:0]) ? wake_err : err_reg[i]
      };
      kept_progress = {
        state_next[i], to_send_next[i], pending_next[i], dirty_data_next[i], link_valid_reg[i]
      };
      cmd_progress = {
        cmd_state,
        cmd_snoop_mask,
        {NUM_CORES{1'b0}},
        (cmd_state == T_DONE) && dirty_data_reg[i],
        cmd_link_valid
      };

      if (cmd_entry_vec[i]) begin
        fields_with_cmd[i]   = cmd_fields;
        progress_with_cmd[i] = cmd_progress;
      end else if (drain_with_cmd && drain_entry == i[TRK_W-1:0]) begin
        fields_with_cmd[i]   = drain_fields;
        progress_with_cmd[i] = drain_progress;
      end else begin
        fields_with_cmd[i]   = kept_fields;
        progress_with_cmd[i] = kept_progress;
      end

      if (drain_free && drain_entry == i[TRK_W-1:0]) begin
        fields_without_cmd[i]   = drain_fields;
        progress_without_cmd[i] = drain_progress;
      end else begin
        fields_without_cmd[i]   = kept_fields;
        progress_without_cmd[i] = kept_progress;
      end
    end
  end

  always @(posedge clk) begin : entry_state
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        state_reg[i] <= T_FREE;
        to_send_reg[i] <= {NUM_CORES{1'b0}};
        pending_reg[i] <= {NUM_CORES{1'b0}};
        dirty_data_reg[i] <= 1'b0;
        link_valid_reg[i] <= 1'b0;
      end else begin
        {state_reg[i], to_send_reg[i], pending_reg[i], dirty_data_reg[i], link_valid_reg[i]} <=
            cmd_valid ? progress_with_cmd[i] : progress_without_cmd[i];
      end
    end
  end

  always @(posedge clk) begin : entry_fields
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      {set_reg[i], tag_reg[i], way_reg[i], addr_reg[i], cpn_reg[i], core_reg[i], txn_reg[i],
          op_reg[i], grant_reg[i], err_reg[i]} <=
          cmd_valid ? fields_with_cmd[i] : fields_without_cmd[i];
      if (cmd_valid && cmd_entry_vec[i]) begin
        down_reg[i] <= cmd_snoop_down;
        link_fill_reg[i] <= cmd_link_fill;
      end
    end
  end

endmodule
