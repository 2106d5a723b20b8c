// Proof harness of the stage C directory decisions of both tag lanes
module zl2_tagdir_formal #(
    parameter NUM_BANKS = 2,
    parameter BANK_BYTES = 65536,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 16,
    parameter BANK_ID = 0
);

  `include "zl2_defs.vh"

  localparam SET_WORD_W = WAYS * TAG_ENTRY_W + 15;
  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;
  localparam EV_W = 3;
  localparam REC_W = 1 + REQ_KIND_W + CORE_W + TXN_W;

  localparam [2:0] K_REQ = 3'd0;
  localparam [2:0] K_INSTALL = 3'd1;
  localparam [2:0] K_MERGED = 3'd2;
  localparam [2:0] K_COMPLETE = 3'd3;
  localparam [2:0] K_WBDATA = 3'd4;
  localparam [2:0] K_ECC = 3'd5;
  localparam [2:0] A_FREE = 3'd0;
  localparam [TRK_STATE_W-1:0] T_SNOOP = 4'd2;

  // Lane D operation at C, free like every stage C input below
  (* anyseq *) reg c_valid_reg;
  (* anyseq *) reg [2:0] c_kind_reg;
  (* anyseq *) reg [OP_W-1:0] c_op_reg;
  (* anyseq *) reg [CORE_W-1:0] c_core_reg;
  (* anyseq *) reg [TXN_W-1:0] c_txn_reg;
  (* anyseq *) reg [LINE_ADDR_W-1:0] c_addr_reg;
  (* anyseq *) reg [CPN_W-1:0] c_cpn_reg;
  (* anyseq *) reg [CTRL_AUX_W-1:0] c_aux_reg;
  (* anyseq *) reg [WAY_W-1:0] c_way_reg;
  (* anyseq *) reg [STATE_W-1:0] c_grant_reg;
  (* anyseq *) reg c_err_reg;
  (* anyseq *) reg c_flag_reg;
  (* anyseq *) reg c_link_valid_reg;
  (* anyseq *) reg [TRK_W-1:0] c_tracker_reg;
  (* anyseq *) reg [TAG_W-1:0] c_tag;

  // Lane D lookups
  (* anyseq *) reg [WAYS-1:0] busy_ways;
  (* anyseq *) reg [WAYS-1:0] reserved_ways;
  (* anyseq *) reg [REMAP_SETS-1:0] held_sets;
  (* anyseq *) reg set_bad;
  (* anyseq *) reg trk_look_match;
  (* anyseq *) reg [TRK_W-1:0] trk_look_index;
  (* anyseq *) reg trk_look_miss_record;
  (* anyseq *) reg [CORE_W-1:0] trk_look_core;
  (* anyseq *) reg [TXN_W-1:0] trk_look_txn;
  (* anyseq *) reg [REQ_KIND_W-1:0] trk_look_kind;
  (* anyseq *) reg trk_look_store;
  (* anyseq *) reg trk_take_valid;
  (* anyseq *) reg [TRK_W-1:0] trk_take_index;
  (* anyseq *) reg trk_free_valid;
  (* anyseq *) reg [TRK_W-1:0] trk_free_index;
  (* anyseq *) reg ev_look_match;
  (* anyseq *) reg [EV_W-1:0] ev_look_index;
  (* anyseq *) reg ev_free_valid;
  (* anyseq *) reg ev_free_maint;
  (* anyseq *) reg lk_rsp_stale;
  (* anyseq *) reg [CPN_W-1:0] lk_rsp_fwd_cpn;
  (* anyseq *) reg lk_rsp_error;
  (* anyseq *) reg lock_hit;
  (* anyseq *) reg park_ready;
  (* anyseq *) reg fwd_push_ready;
  (* anyseq *) reg home_push_ready;
  (* anyseq *) reg rsp_push_ready;
  (* anyseq *) reg ecc_requester_reg;
  (* anyseq *) reg ecc_reader_reg;
  (* anyseq *) reg [TRK_W-1:0] ecc_tracker_reg;
  (* anyseq *) reg ecc_link_reg;
  (* anyseq *) reg ecc_room;

  // Lane E operation at C
  (* anyseq *) reg le_fix;
  (* anyseq *) reg [EOP_KIND_W-1:0] le_kind;
  (* anyseq *) reg [WAY_W-1:0] le_way;
  (* anyseq *) reg [NUM_CORES-1:0] le_sharers;
  (* anyseq *) reg le_owner;
  (* anyseq *) reg le_dirty;
  (* anyseq *) reg le_poison;
  (* anyseq *) reg [REC_W-1:0] le_record;
  (* anyseq *) reg le_line_valid;
  (* anyseq *) reg [TAG_W-1:0] le_tag;
  (* anyseq *) reg [WAYS-1:0] le_busy_ways;
  (* anyseq *) reg [WAYS-1:0] le_reserved_ways;
  (* anyseq *) reg le_set_bad;
  (* anyseq *) reg le_trk_look_match;
  (* anyseq *) reg le_trk_look_miss_record;
  (* anyseq *) reg [TRK_W-1:0] le_trk_look_index;
  (* anyseq *) reg [CORE_W-1:0] le_trk_look_core;
  (* anyseq *) reg [TXN_W-1:0] le_trk_look_txn;
  (* anyseq *) reg [REQ_KIND_W-1:0] le_trk_look_kind;
  (* anyseq *) reg le_trk_look_store;
  (* anyseq *) reg le_trk_free_valid;
  (* anyseq *) reg [TRK_W-1:0] le_trk_free_index;
  (* anyseq *) reg le_trk_resv_valid;
  (* anyseq *) reg [TRK_W-1:0] le_trk_resv_index;
  (* anyseq *) reg le_ev_free_valid;
  (* anyseq *) reg le_ev_all_held;
  (* anyseq *) reg le_replay_free;

  // Set words of both lanes, free apart from the legality of every entry
  (* anyseq *) reg [SET_WORD_W-1:0] c_word;
  (* anyseq *) reg [SET_WORD_W-1:0] le_word;
  (* anyseq *) reg [SET_W-1:0] c_set;
  (* anyseq *) reg [SET_W-1:0] le_set;

  function automatic [NUM_CORES-1:0] entry_sharers;
    input [TAG_ENTRY_W-1:0] entry;
    begin
      entry_sharers = entry[E_SHARERS_LSB+:NUM_CORES];
    end
  endfunction

  `include "zl2_tagdir_legal.vh"

  // Sharers that a write takes out of a way: all of them when the way is
  // invalidated or given to another line
  function automatic [NUM_CORES-1:0] dropped_sharers;
    input [TAG_ENTRY_W-1:0] old_entry;
    input [TAG_ENTRY_W-1:0] new_entry;
    reg [NUM_CORES-1:0] kept;
    begin
      kept = (new_entry[E_VALID] && new_entry[E_TAG_LSB+:TAG_W] == old_entry[E_TAG_LSB+:TAG_W])
          ? entry_sharers(new_entry) : {NUM_CORES{1'b0}};
      dropped_sharers = (old_entry[E_VALID] ? entry_sharers(old_entry) : {NUM_CORES{1'b0}})
          & ~kept;
    end
  endfunction

  // Environment
  always @(*) begin
    assume (word_legal(c_word));
    assume (word_legal(le_word));
    assume (c_core_reg < NUM_CORES);
    assume (entry_legal({1'b0, 1'b0, 1'b0, le_owner, le_sharers, le_tag, 1'b1}));
  end

  // Lane D: victim choice and decision, wired as in zl2_tagdir_pipe
  wire [WAYS-1:0] way_valid;
  wire hit;
  wire [WAY_W-1:0] hit_way;
  wire [WAYS-1:0] hit_select;
  wire parity_error;
  wire victim_found;
  wire [WAY_W-1:0] victim_way;
  wire [TAG_ENTRY_W-1:0] victim_entry;
  wire victim_needs_evict;
  wire victim_stuck;
  wire [14:0] plru_next;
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
      .held_sets(held_sets),
      .busy_ways(busy_ways),
      .reserved_ways(reserved_ways),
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
  wire dec_park;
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
  wire [TAG_W-1:0] dec_maint_way_tag;
  wire dec_victim_nodata;
  wire dec_maint_ev_full;

  zl2_tagdir_decide #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W)
  ) u_decide (
      .bank_id(BANK_ID[BANK_W-1:0]),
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
      .ev_free_valid(ev_free_valid),
      .ev_free_maint(ev_free_maint),
      .lk_rsp_stale(lk_rsp_stale),
      .lk_rsp_fwd_cpn(lk_rsp_fwd_cpn),
      .lk_rsp_error(lk_rsp_error),
      .lock_hit(lock_hit),
      .park_ready(park_ready),
      .fwd_push_ready(fwd_push_ready),
      .home_push_ready(home_push_ready),
      .rsp_push_ready(rsp_push_ready),
      .ecc_requester_reg(ecc_requester_reg),
      .ecc_reader_reg(ecc_reader_reg),
      .ecc_tracker_reg(ecc_tracker_reg),
      .ecc_link_reg(ecc_link_reg),
      .ecc_room(ecc_room),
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
      .dec_trk_take(),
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

  // Lane E: the lane's victim choice and the engine decision
  wire [WAYS-1:0] le_way_valid;
  wire le_hit;
  wire [WAY_W-1:0] le_hit_way;
  wire le_parity_error;
  wire le_victim_found;
  wire [WAY_W-1:0] le_victim_way;
  wire [TAG_ENTRY_W-1:0] le_victim_entry;
  wire le_victim_needs_evict;
  wire le_victim_stuck;
  wire [14:0] le_plru_next;
  wire le_touch;
  wire le_entry_write;
  wire [WAY_W-1:0] le_entry_way;
  wire [TAG_ENTRY_W-1:0] le_entry;
  wire [TAG_ENTRY_W-1:0] le_hit_entry = le_word[le_hit_way*TAG_ENTRY_W+:TAG_ENTRY_W];

  zl2_tagdir_victim #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W)
  ) u_le_victim (
      .word(le_word),
      .set(le_set),
      .tag(le_tag),
      .held_sets(held_sets),
      .busy_ways(le_busy_ways),
      .reserved_ways(le_reserved_ways),
      .touch_valid(le_touch),
      .touch_way(le_entry_way),
      .way_valid(le_way_valid),
      .hit(le_hit),
      .hit_way(le_hit_way),
      .parity_error(le_parity_error),
      .victim_found(le_victim_found),
      .victim_way(le_victim_way),
      .victim_entry(le_victim_entry),
      .victim_needs_evict(le_victim_needs_evict),
      .victim_stuck(le_victim_stuck),
      .plru_next(le_plru_next)
  );

  wire le_retry;
  wire le_ok;
  wire le_present;
  wire [WAY_W-1:0] le_dec_way;
  wire le_quarantined;
  wire le_holds_way;
  wire le_read;
  wire le_ev_line;
  wire [REC_W-1:0] le_dec_record;
  wire [NUM_CORES-1:0] le_dec_sharers;
  wire le_dec_owner;
  wire le_dec_dirty;
  wire le_dec_poison;
  wire le_quarantine;
  wire le_trk;
  wire [TRK_W-1:0] le_trk_index;
  wire [TRK_STATE_W-1:0] le_trk_state;
  wire le_victim;
  wire [TAG_W-1:0] le_ev_tag;
  wire [NUM_CORES-1:0] le_ev_sharers;
  wire le_ev_dirty;
  wire le_ev_addr_valid;
  wire le_ev_carried;
  wire le_data_read;
  wire le_data_write;
  wire [WAY_W-1:0] le_data_way;

  zl2_tagdir_engine_decide #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES)
  ) u_le_decide (
      .c_fix(le_fix),
      .c_kind(le_kind),
      .c_way(le_way),
      .c_sharers(le_sharers),
      .c_owner(le_owner),
      .c_dirty(le_dirty),
      .c_poison(le_poison),
      .c_record(le_record),
      .c_line_valid(le_line_valid),
      .c_tag(le_tag),
      .hit(le_hit),
      .hit_way(le_hit_way),
      .hit_entry(le_hit_entry),
      .way_valid(le_way_valid),
      .victim_found(le_victim_found),
      .victim_way(le_victim_way),
      .victim_entry(le_victim_entry),
      .victim_needs_evict(le_victim_needs_evict),
      .victim_stuck(le_victim_stuck),
      .set_bad(le_set_bad),
      .trk_look_match(le_trk_look_match),
      .trk_look_miss_record(le_trk_look_miss_record),
      .trk_look_index(le_trk_look_index),
      .trk_look_store(le_trk_look_store),
      .trk_look_core(le_trk_look_core),
      .trk_look_txn(le_trk_look_txn),
      .trk_look_kind(le_trk_look_kind),
      .store_free_valid(le_trk_free_valid),
      .store_free_index(le_trk_free_index),
      .trk_resv_valid(le_trk_resv_valid),
      .trk_resv_index(le_trk_resv_index),
      .ev_free_valid(le_ev_free_valid),
      .ev_all_held(le_ev_all_held),
      .replay_free(le_replay_free),
      .dec_retry(le_retry),
      .dec_ok(le_ok),
      .dec_present(le_present),
      .dec_way(le_dec_way),
      .dec_quarantined(le_quarantined),
      .dec_holds_way(le_holds_way),
      .dec_read(le_read),
      .dec_ev_line(le_ev_line),
      .dec_record(le_dec_record),
      .dec_sharers(le_dec_sharers),
      .dec_owner(le_dec_owner),
      .dec_dirty(le_dec_dirty),
      .dec_poison(le_dec_poison),
      .dec_entry_write(le_entry_write),
      .dec_entry_way(le_entry_way),
      .dec_entry(le_entry),
      .dec_touch(le_touch),
      .dec_quarantine(le_quarantine),
      .dec_trk(le_trk),
      .dec_trk_index(le_trk_index),
      .dec_trk_state(le_trk_state),
      .dec_trk_store(),
      .dec_victim(le_victim),
      .dec_ev_tag(le_ev_tag),
      .dec_ev_sharers(le_ev_sharers),
      .dec_ev_dirty(le_ev_dirty),
      .dec_ev_addr_valid(le_ev_addr_valid),
      .dec_ev_carried(le_ev_carried),
      .dec_data_read(le_data_read),
      .dec_data_write(le_data_write),
      .dec_data_way(le_data_way)
  );

  // Lane D views
  wire [NUM_CORES-1:0] req_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << c_core_reg;
  wire [TAG_ENTRY_W-1:0] old_entry = c_word[dec_entry_way*TAG_ENTRY_W+:TAG_ENTRY_W];
  wire [TAG_ENTRY_W-1:0] leaving_entry = (c_kind_reg == K_INSTALL) ? victim_entry : line_entry;
  wire [NUM_CORES-1:0] ev_sharers = !dec_victim ? {NUM_CORES{1'b0}}
      : dec_maint_copy ? {NUM_CORES{1'b0}} : entry_sharers(leaving_entry);
  wire first_pass = c_kind_reg == K_REQ || c_kind_reg == K_MERGED || c_kind_reg == K_INSTALL;
  wire granted = c_valid_reg && first_pass && (dec_respond_data || dec_trk || dec_rsp);
  wire granted_own = granted && (dec_grant == STATE_M || dec_grant == STATE_E);
  wire granted_shared = granted && dec_grant == STATE_S && !dec_err;
  wire is_maint = c_op_reg == OP_MAINT;
  // A requester leaves the directory only by its write-back, or when it was
  // answered with the error flag and so holds nothing
  wire requester_leaves = c_kind_reg == K_WBDATA || dec_err
      || (c_kind_reg >= K_ECC && ecc_reader_reg);
  wire [NUM_CORES-1:0] lane_d_dropped = dropped_sharers(old_entry, dec_entry);
  wire [NUM_CORES-1:0] old_owner = old_entry[E_VALID] && old_entry[E_OWNER]
      ? entry_sharers(old_entry) : {NUM_CORES{1'b0}};
  wire old_owner_downgraded = |(old_owner & entry_sharers(dec_entry)) && !dec_entry[E_OWNER]
      && dec_entry[E_VALID] && dec_entry[E_TAG_LSB+:TAG_W] == old_entry[E_TAG_LSB+:TAG_W];

  // Lane E views
  wire [TAG_ENTRY_W-1:0] le_old_entry = le_word[le_entry_way*TAG_ENTRY_W+:TAG_ENTRY_W];
  wire [NUM_CORES-1:0] le_dropped = dropped_sharers(le_old_entry, le_entry);
  // An extracted line leaves with its sharers in the answer to the mover
  wire [NUM_CORES-1:0] le_carried = le_read ? le_dec_sharers : {NUM_CORES{1'b0}};
  wire [NUM_CORES-1:0] le_invalidated = le_victim ? le_ev_sharers : {NUM_CORES{1'b0}};
  wire le_commit = !le_retry;

  // Properties
  always @(*) begin
    if (c_valid_reg && dec_entry_write) begin
      lane_d_entry_legal : assert (entry_legal(dec_entry));
      lane_d_inclusion :
      assert ((lane_d_dropped & ~(dec_snoop_mask | ev_sharers
                                  | (requester_leaves ? req_bit : {NUM_CORES{1'b0}})))
              == {NUM_CORES{1'b0}});
      lane_d_downgrade_snooped :
      assert (!old_owner_downgraded || c_kind_reg == K_WBDATA
              || (dec_snoop_down && (old_owner & ~dec_snoop_mask) == {NUM_CORES{1'b0}}));
    end
    if (granted_own) begin
      grant_names_one_owner :
      assert (dec_entry_write && dec_entry[E_VALID] && dec_entry[E_OWNER]
              && entry_sharers(dec_entry) == req_bit);
    end
    if (granted_shared) begin
      grant_shared_no_owner :
      assert (dec_entry_write && dec_entry[E_VALID] && !dec_entry[E_OWNER]
              && (is_maint || (entry_sharers(dec_entry) & req_bit) != {NUM_CORES{1'b0}}));
    end
    // The early park equals a park that the pipeline lets go
    park_decided_early :
    assert (dec_park_go == (c_valid_reg && c_kind_reg == K_REQ && dec_action == A_FREE && dec_park));
    if (c_valid_reg && c_kind_reg == K_COMPLETE) begin
      complete_keeps_directory :
      assert (!dec_entry_write || (dec_entry[E_VALID] == line_entry[E_VALID]
                                   && dec_entry[E_OWNER] == line_entry[E_OWNER]
                                   && entry_sharers(dec_entry) == entry_sharers(line_entry)));
    end
    if (le_commit && le_entry_write) begin
      lane_e_entry_legal : assert (entry_legal(le_entry));
      lane_e_inclusion :
      assert ((le_dropped & ~(le_carried | le_invalidated)) == {NUM_CORES{1'b0}});
    end
    if (le_commit && le_read) begin
      lane_e_extract_carries :
      assert (le_dec_sharers == entry_sharers(le_hit_entry)
              && le_dec_owner == le_hit_entry[E_OWNER]);
    end
  end

  // Reachability
  always @(*) begin
    grant_m_after_snoop :
    cover (granted_own && dec_grant == STATE_M && dec_trk_state == T_SNOOP
           && |dec_snoop_mask);
    grant_e_on_hit : cover (granted_own && dec_grant == STATE_E && dec_respond_data);
    owner_snooped_down :
    cover (c_valid_reg && dec_entry_write && old_owner_downgraded && dec_snoop_down
           && !is_maint);
    install_back_invalidates :
    cover (c_valid_reg && c_kind_reg == K_INSTALL && dec_victim && |ev_sharers);
    maint_back_invalidates :
    cover (c_valid_reg && is_maint && dec_victim && !dec_maint_copy && |ev_sharers);
    lane_e_reserve_evicts :
    cover (le_commit && le_kind == EOP_RESERVE && le_victim && |le_ev_sharers);
    lane_e_extract_owned :
    cover (le_commit && le_kind == EOP_EXTRACT && le_read && le_dec_owner);
  end

endmodule
