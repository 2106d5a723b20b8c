// Engine install in lane D. In a cycle without demand the scheduler may give
// lane D's tag read to an EOP_INSTALL from the engine queue, and this unit
// carries it from stage B to F with its own set word and victim decode, a
// second lane-E decision built for installs only and its own answer stages.
// Lane D's demand registers are empty in that slot, so at C the install owns
// lane D's tag write, tracker command and eviction allocation, at D its data
// write, and at F it answers on the second answer channel.
module zl2_tagdir_install #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SET_WORD_W = 736
) (
    clk,
    rst_n,
    bank_id,
    b_valid,
    b_addr,
    b_cpn,
    b_id,
    b_way,
    b_sharers,
    b_owner,
    b_dirty,
    b_poison,
    b_record,
    b_line_valid,
    b_line,
    rd_word,
    d_wr_valid,
    d_wr_set,
    d_wr_word,
    e_wr_valid,
    e_wr_set,
    e_wr_word,
    lock_valid,
    lock_frame,
    quarantine,
    held_sets,
    trk_resv_valid,
    trk_resv_index,
    ev_free_valid,
    ev_free_index,
    ev_quota_full,
    d_c_set,
    e_c_set,
    e_held,
    c_valid,
    c_set,
    c_tag,
    wr_valid,
    wr_set,
    wr_word,
    trk_valid,
    trk_index,
    trk_state,
    trk_store,
    trk_way,
    trk_addr,
    trk_cpn,
    trk_core,
    trk_txn,
    trk_op,
    ev_valid,
    ev_tag,
    ev_sharers,
    ev_dirty,
    ev_poison,
    ev_addr_valid,
    ev_addr,
    ev_data_valid,
    ev_data_index,
    ev_data_line,
    ev_data_bad,
    data_wr_valid,
    data_wr_set,
    data_wr_way,
    data_wr_data,
    rsp_valid,
    rsp_kind,
    rsp_id,
    rsp_retry,
    rsp_ok,
    rsp_way,
    rsp_quarantined,
    parity_new,
    held_ways,
    other_held
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;
  localparam EV_W = $clog2(EVICT_ENTRIES);
  localparam REC_W = 1 + REQ_KIND_W + CORE_W + TXN_W;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  // Stage B, the entry picked at A
  input b_valid;
  input [LINE_ADDR_W-1:0] b_addr;
  input [CPN_W-1:0] b_cpn;
  input [EOP_ID_W-1:0] b_id;
  input [WAY_W-1:0] b_way;
  input [NUM_CORES-1:0] b_sharers;
  input b_owner;
  input b_dirty;
  input b_poison;
  input [REC_W-1:0] b_record;
  input b_line_valid;
  input [LINE_BITS-1:0] b_line;
  input [SET_WORD_W-1:0] rd_word;
  // Stage C tag writes of demand and lane E
  input d_wr_valid;
  input [SET_W-1:0] d_wr_set;
  input [SET_WORD_W-1:0] d_wr_word;
  input e_wr_valid;
  input [SET_W-1:0] e_wr_set;
  input [SET_WORD_W-1:0] e_wr_word;
  // Locks, quarantine and held sets
  input [1:0] lock_valid;
  input [2*CPN_W-1:0] lock_frame;
  input [SETS-1:0] quarantine;
  input [REMAP_SETS-1:0] held_sets;
  // Record store slot and eviction entry
  input trk_resv_valid;
  input [TRK_W-1:0] trk_resv_index;
  input ev_free_valid;
  input [EV_W-1:0] ev_free_index;
  input ev_quota_full;
  // Sets of the other decisions at C, and lane E's held ways in ours
  input [SET_W-1:0] d_c_set;
  input [SET_W-1:0] e_c_set;
  input [WAYS-1:0] e_held;
  // Stage C
  output c_valid;
  output [SET_W-1:0] c_set;
  output [TAG_W-1:0] c_tag;
  output wr_valid;
  output [SET_W-1:0] wr_set;
  output [SET_WORD_W-1:0] wr_word;
  output trk_valid;
  output [TRK_W-1:0] trk_index;
  output [TRK_STATE_W-1:0] trk_state;
  output trk_store;
  output [WAY_W-1:0] trk_way;
  output [LINE_ADDR_W-1:0] trk_addr;
  output [CPN_W-1:0] trk_cpn;
  output [CORE_W-1:0] trk_core;
  output [TXN_W-1:0] trk_txn;
  output [OP_W-1:0] trk_op;
  output ev_valid;
  output [TAG_W-1:0] ev_tag;
  output [NUM_CORES-1:0] ev_sharers;
  output ev_dirty;
  output ev_poison;
  output ev_addr_valid;
  output [LINE_ADDR_W-1:0] ev_addr;
  // Stages D and F
  output ev_data_valid;
  output [EV_W-1:0] ev_data_index;
  output [LINE_BITS-1:0] ev_data_line;
  output ev_data_bad;
  output data_wr_valid;
  output [SET_W-1:0] data_wr_set;
  output [WAY_W-1:0] data_wr_way;
  output [LINE_BITS-1:0] data_wr_data;
  // Second answer channel
  output rsp_valid;
  output [EOP_KIND_W-1:0] rsp_kind;
  output [EOP_ID_W-1:0] rsp_id;
  output rsp_retry;
  output rsp_ok;
  output [WAY_W-1:0] rsp_way;
  output rsp_quarantined;
  // Tag parity error at C, for the lane-E holding register
  output parity_new;
  // Ways held for lane D's and lane E's sets at C
  output [WAYS-1:0] held_ways;
  output [WAYS-1:0] other_held;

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

  // C registers
  reg c_valid_reg;
  reg [EOP_ID_W-1:0] c_id_reg;
  reg [LINE_ADDR_W-1:0] c_addr_reg;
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
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid;
    end
    c_id_reg <= b_id;
    c_addr_reg <= b_addr;
    c_cpn_reg <= b_cpn;
    c_way_reg <= b_way;
    c_sharers_reg <= b_sharers;
    c_owner_reg <= b_owner;
    c_dirty_reg <= b_dirty;
    c_poison_reg <= b_poison;
    c_record_reg <= b_record;
    c_line_valid_reg <= b_line_valid;
    c_line_reg <= b_line;
  end

  wire [SET_W-1:0] b_set = set_of(b_addr, b_cpn);
  assign c_set   = set_of(c_addr_reg, c_cpn_reg);
  assign c_tag   = tag_of(c_cpn_reg);
  assign c_valid = c_valid_reg;

  // The demand write and lane E's write at C are in different sets, so at
  // most one of them is in ours. The lane is handed our own set with a
  // valid that already holds the set compare, because d_wr_valid comes late
  // from stage C and must not select the set before the lane's compare.
  wire other_from_d = d_wr_valid && d_wr_set == b_set;
  wire other_wr_valid = other_from_d || (e_wr_valid && e_wr_set == b_set);
  wire [SET_W-1:0] other_wr_set = b_set;
  wire [SET_WORD_W-1:0] other_wr_word = other_from_d ? d_wr_word : e_wr_word;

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
  wire dec_trk;
  wire [TRK_W-1:0] dec_trk_index;
  wire [TRK_STATE_W-1:0] dec_trk_state;
  wire dec_trk_store;
  wire dec_victim;
  wire [TAG_W-1:0] dec_ev_tag;
  wire [NUM_CORES-1:0] dec_ev_sharers;
  wire dec_ev_dirty;
  wire dec_ev_addr_valid;
  wire dec_data_write;
  wire [WAY_W-1:0] dec_data_way;

  // Outputs of the shared lane and decision units that an install never uses
  // verilator lint_off UNUSEDSIGNAL
  wire unused_ev_quota_full;
  wire unused_err_room;
  wire unused_err_valid;
  wire [3:0] unused_err_cause;
  wire [LINE_ADDR_W-1:0] unused_err_addr;
  wire unused_dec_quarantine;
  wire unused_dec_ev_carried;
  wire unused_dec_data_read;
  wire [WAYS-1:0] unused_own_held;
  wire unused_f_new_error;
  wire [LINE_ADDR_W-1:0] unused_f_addr;
  wire unused_fix_valid;
  wire unused_fix_issued;
  wire [EOP_ID_W-1:0] unused_fix_id;
  wire [EOP_KIND_W-1:0] unused_fix_kind;
  wire [LINE_ADDR_W-1:0] unused_fix_addr;
  wire [CPN_W-1:0] unused_fix_cpn;
  wire [WAY_W-1:0] unused_fix_way;
  wire [NUM_CORES-1:0] unused_fix_sharers;
  wire [REC_W-1:0] unused_fix_record;
  wire unused_rsp_present;
  wire [NUM_CORES-1:0] unused_rsp_sharers;
  wire unused_rsp_owner;
  wire unused_rsp_dirty;
  wire unused_rsp_poison;
  wire unused_rsp_uncorrectable;
  wire unused_rsp_record_valid;
  wire [REQ_KIND_W-1:0] unused_rsp_record_kind;
  wire [CORE_W-1:0] unused_rsp_record_core;
  wire [TXN_W-1:0] unused_rsp_record_txn;
  wire [LINE_BITS-1:0] unused_rsp_line;
  wire [CF_W-1:0] unused_rsp_flit;
  // verilator lint_on UNUSEDSIGNAL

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
      .b_valid(b_valid),
      .b_set(b_set),
      .rd_word(rd_word),
      .d_wr_valid(other_wr_valid),
      .d_wr_set(other_wr_set),
      .d_wr_word(other_wr_word),
      .c_valid(c_valid_reg),
      .c_set(c_set),
      .c_tag(c_tag),
      .lock_valid(lock_valid),
      .lock_frame(lock_frame),
      .quarantine(quarantine),
      .held_sets(held_sets),
      .busy_ways({WAYS{1'b0}}),
      .reserved_ways(e_held),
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
      .wr_valid(wr_valid),
      .wr_set(wr_set),
      .wr_word(wr_word),
      .ev_alloc_valid(1'b0),
      .ev_alloc_index(ev_free_index),
      .ev_busy({EVICT_ENTRIES{1'b0}}),
      .ev_quota_full(unused_ev_quota_full),
      .err_push_c(1'b0),
      .err_addr_c(c_addr_reg),
      .err_push_f(1'b0),
      .err_addr_f(c_addr_reg),
      .err_push_install(1'b0),
      .err_addr_install(c_addr_reg),
      .err_room(unused_err_room),
      .err_valid(unused_err_valid),
      .err_cause(unused_err_cause),
      .err_addr(unused_err_addr),
      .err_take(1'b0)
  );

  // C: decide, with the kind tied to EOP_INSTALL and no tracker lookup
  zl2_tagdir_engine_decide #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_decide (
      .c_fix(1'b0),
      .c_kind(EOP_INSTALL),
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
      .trk_look_match(1'b0),
      .trk_look_miss_record(1'b0),
      .trk_look_index({TRK_W{1'b0}}),
      .trk_look_store(1'b0),
      .trk_look_core({CORE_W{1'b0}}),
      .trk_look_txn({TXN_W{1'b0}}),
      .trk_look_kind({REQ_KIND_W{1'b0}}),
      .store_free_valid(1'b0),
      .store_free_index({TRK_W{1'b0}}),
      .trk_resv_valid(trk_resv_valid),
      .trk_resv_index(trk_resv_index),
      .ev_free_valid(ev_free_valid),
      .ev_all_held(1'b0),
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
      .dec_quarantine(unused_dec_quarantine),
      .dec_trk(dec_trk),
      .dec_trk_index(dec_trk_index),
      .dec_trk_state(dec_trk_state),
      .dec_trk_store(dec_trk_store),
      .dec_victim(dec_victim),
      .dec_ev_tag(dec_ev_tag),
      .dec_ev_sharers(dec_ev_sharers),
      .dec_ev_dirty(dec_ev_dirty),
      .dec_ev_addr_valid(dec_ev_addr_valid),
      .dec_ev_carried(unused_dec_ev_carried),
      .dec_data_read(unused_dec_data_read),
      .dec_data_write(dec_data_write),
      .dec_data_way(dec_data_way)
  );

  // The install owns lane D's shared ports at C, so only the eviction quota
  // and the free entries can make it retry
  wire c_retry = dec_retry || (dec_victim && ev_quota_full);
  wire c_go = c_valid_reg && !c_retry;

  assign commit = !c_retry;
  assign parity_new = c_valid_reg && parity_error && !set_quarantined;

  assign trk_valid = c_go && dec_trk;
  assign trk_index = dec_trk_index;
  assign trk_state = dec_trk_state;
  assign trk_store = dec_trk_store;
  assign trk_way = dec_way;
  assign trk_addr = c_addr_reg;
  assign trk_cpn = c_cpn_reg;
  assign trk_core = c_record_reg[TXN_W+:CORE_W];
  assign trk_txn = c_record_reg[0+:TXN_W];
  assign trk_op = {{(OP_W - REQ_KIND_W) {1'b0}}, c_record_reg[CORE_W+TXN_W+:REQ_KIND_W]};

  assign ev_valid = c_go && dec_victim;
  assign ev_tag = dec_ev_tag;
  assign ev_sharers = dec_ev_sharers;
  assign ev_dirty = dec_ev_dirty;
  assign ev_poison = dec_ev_line && c_poison_reg;
  assign ev_addr_valid = dec_ev_addr_valid;
  assign ev_addr = c_addr_reg;

  // D to F
  zl2_tagdir_engine_answer #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_answer (
      .clk(clk),
      .rst_n(rst_n),
      .c_valid(c_valid_reg),
      .c_fix(1'b0),
      .c_kind(EOP_INSTALL),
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
      .fix_take(1'b0),
      .r_f_valid(1'b0),
      .r_f_id({EOP_ID_W{1'b0}}),
      .r_f_retry(1'b0),
      .r_f_flit({CF_W{1'b0}}),
      .le_rd_rsp_data({LINE_BITS{1'b0}}),
      .le_rd_rsp_uncorrectable(1'b0),
      .d_c_set(d_c_set),
      .le_wr_valid(data_wr_valid),
      .le_wr_set(data_wr_set),
      .le_wr_way(data_wr_way),
      .le_wr_data(data_wr_data),
      .le_ev_data_valid(ev_data_valid),
      .le_ev_data_index(ev_data_index),
      .le_ev_data_line(ev_data_line),
      .le_ev_data_bad(ev_data_bad),
      .eop_rsp_valid(rsp_valid),
      .eop_rsp_kind(rsp_kind),
      .eop_rsp_id(rsp_id),
      .eop_rsp_retry(rsp_retry),
      .eop_rsp_ok(rsp_ok),
      .eop_rsp_present(unused_rsp_present),
      .eop_rsp_way(rsp_way),
      .eop_rsp_sharers(unused_rsp_sharers),
      .eop_rsp_owner(unused_rsp_owner),
      .eop_rsp_dirty(unused_rsp_dirty),
      .eop_rsp_poison(unused_rsp_poison),
      .eop_rsp_uncorrectable(unused_rsp_uncorrectable),
      .eop_rsp_quarantined(rsp_quarantined),
      .eop_rsp_record_valid(unused_rsp_record_valid),
      .eop_rsp_record_kind(unused_rsp_record_kind),
      .eop_rsp_record_core(unused_rsp_record_core),
      .eop_rsp_record_txn(unused_rsp_record_txn),
      .eop_rsp_line(unused_rsp_line),
      .eop_rsp_flit(unused_rsp_flit),
      .f_new_error(unused_f_new_error),
      .f_addr(unused_f_addr),
      .fix_valid(unused_fix_valid),
      .fix_issued(unused_fix_issued),
      .fix_id(unused_fix_id),
      .fix_kind(unused_fix_kind),
      .fix_addr(unused_fix_addr),
      .fix_cpn(unused_fix_cpn),
      .fix_way(unused_fix_way),
      .fix_sharers(unused_fix_sharers),
      .fix_record(unused_fix_record),
      .other_set(e_c_set),
      .held_ways(held_ways),
      .own_held(unused_own_held),
      .other_held(other_held)
  );

endmodule
