// Directory decision of tag stage C. From the tag word, the tracker and
// eviction buffer lookups and the remap answer we decide what one operation
// does this cycle: which entry and data to write, which tracker state to set,
// and which forward or response message to send. Whatever cannot finish now
// goes back to its source with a slot action or a fill code. A maintenance
// command is decided in zl2_tagdir_maint_decide, and only its outcome is
// merged here.
module zl2_tagdir_decide #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SET_WORD_W = 736
) (
    bank_id,
    c_valid_reg,
    c_kind_reg,
    c_op_reg,
    c_core_reg,
    c_txn_reg,
    c_addr_reg,
    c_cpn_reg,
    c_aux_reg,
    c_way_reg,
    c_grant_reg,
    c_err_reg,
    c_flag_reg,
    c_link_valid_reg,
    c_tracker_reg,
    c_tag,
    c_word,
    way_valid,
    hit,
    hit_way,
    hit_select,
    victim_found,
    victim_way,
    victim_needs_evict,
    victim_stuck,
    set_bad,
    trk_look_match,
    trk_look_index,
    trk_look_miss_record,
    trk_look_core,
    trk_look_txn,
    trk_look_kind,
    trk_look_store,
    trk_take_valid,
    trk_take_index,
    trk_free_valid,
    trk_free_index,
    ev_look_match,
    ev_look_index,
    ev_free_valid,
    ev_free_maint,
    lk_rsp_stale,
    lk_rsp_fwd_cpn,
    lk_rsp_error,
    lock_hit,
    park_ready,
    fwd_push_ready,
    home_push_ready,
    rsp_push_ready,
    ecc_requester_reg,
    ecc_reader_reg,
    ecc_tracker_reg,
    ecc_link_reg,
    ecc_room,
    ecc_line_queued,
    line_way,
    line_entry,
    plru_touch,
    plru_touch_way,
    dec_tag_write,
    dec_entry,
    dec_entry_write,
    dec_entry_way,
    dec_data_read,
    dec_data_way,
    dec_data_write,
    dec_from_land,
    dec_respond_data,
    dec_grant,
    dec_err,
    dec_victim,
    dec_trk,
    dec_trk_index,
    dec_trk_take,
    dec_trk_state,
    dec_trk_op,
    dec_snoop_mask,
    dec_snoop_down,
    dec_link_valid,
    dec_fwd,
    dec_home,
    dec_fwd_flit,
    dec_rsp,
    dec_rsp_flit,
    dec_park,
    dec_park_go,
    dec_action,
    dec_wait,
    dec_fill_code,
    dec_local_hit,
    dec_remote_hit,
    dec_miss,
    dec_access,
    dec_access_hit,
    dec_ecc_done,
    dec_ecc_retry,
    dec_maint,
    dec_maint_code,
    dec_maint_found,
    dec_maint_poisoned,
    dec_maint_cause,
    dec_maint_copy,
    dec_maint_drop,
    dec_maint_way_valid,
    dec_maint_way_tag,
    dec_victim_nodata,
    dec_maint_ev_full
);

  `include "zl2_defs.vh"

  localparam TRK_W = 4;
  localparam TRK_STATE_W = 4;
  localparam EV_W = 3;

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

  // Stage C registers
  input [BANK_W-1:0] bank_id;
  input c_valid_reg;
  input [2:0] c_kind_reg;
  input [OP_W-1:0] c_op_reg;
  input [CORE_W-1:0] c_core_reg;
  input [TXN_W-1:0] c_txn_reg;
  input [LINE_ADDR_W-1:0] c_addr_reg;
  input [CPN_W-1:0] c_cpn_reg;
  input [CTRL_AUX_W-1:0] c_aux_reg;
  input [WAY_W-1:0] c_way_reg;
  input [STATE_W-1:0] c_grant_reg;
  input c_err_reg;
  input c_flag_reg;
  input c_link_valid_reg;
  input [TRK_W-1:0] c_tracker_reg;
  input [TAG_W-1:0] c_tag;
  input [SET_WORD_W-1:0] c_word;
  // Tag word and victim choice
  input [WAYS-1:0] way_valid;
  input hit;
  input [WAY_W-1:0] hit_way;
  input [WAYS-1:0] hit_select;
  input victim_found;
  input [WAY_W-1:0] victim_way;
  input victim_needs_evict;
  input victim_stuck;
  input set_bad;
  // Tracker and eviction buffer lookups
  input trk_look_match;
  input [TRK_W-1:0] trk_look_index;
  input trk_look_miss_record;
  input [CORE_W-1:0] trk_look_core;
  input [TXN_W-1:0] trk_look_txn;
  input [REQ_KIND_W-1:0] trk_look_kind;
  // The record is in the store, and the entry its fill takes
  input trk_look_store;
  input trk_take_valid;
  input [TRK_W-1:0] trk_take_index;
  input trk_free_valid;
  input [TRK_W-1:0] trk_free_index;
  input ev_look_match;
  input [EV_W-1:0] ev_look_index;
  input ev_free_valid;
  input ev_free_maint;
  // Remap answer and queue space
  input lk_rsp_stale;
  input [CPN_W-1:0] lk_rsp_fwd_cpn;
  input lk_rsp_error;
  input lock_hit;
  input park_ready;
  input fwd_push_ready;
  input home_push_ready;
  input rsp_push_ready;
  // Repair queue entry of the pass at C
  input ecc_requester_reg;
  // The read was given the line at C, so its core is in the directory
  input ecc_reader_reg;
  input [TRK_W-1:0] ecc_tracker_reg;
  input ecc_link_reg;
  // The repair queue can take an error from one more read
  input ecc_room;
  input ecc_line_queued;
  // Decision
  output [WAY_W-1:0] line_way;
  output [TAG_ENTRY_W-1:0] line_entry;
  output plru_touch;
  output [WAY_W-1:0] plru_touch_way;
  output dec_tag_write;
  output [TAG_ENTRY_W-1:0] dec_entry;
  output dec_entry_write;
  output [WAY_W-1:0] dec_entry_way;
  output dec_data_read;
  output [WAY_W-1:0] dec_data_way;
  output dec_data_write;
  output dec_from_land;
  output dec_respond_data;
  output [STATE_W-1:0] dec_grant;
  output dec_err;
  output dec_victim;
  output dec_trk;
  output [TRK_W-1:0] dec_trk_index;
  output dec_trk_take;
  output [TRK_STATE_W-1:0] dec_trk_state;
  output [OP_W-1:0] dec_trk_op;
  output [NUM_CORES-1:0] dec_snoop_mask;
  output dec_snoop_down;
  output dec_link_valid;
  output dec_fwd;
  output dec_home;
  output [CF_W-1:0] dec_fwd_flit;
  output dec_rsp;
  output [CF_W-1:0] dec_rsp_flit;
  output dec_park;
  output dec_park_go;
  output [2:0] dec_action;
  output [TRK_W-1:0] dec_wait;
  output [1:0] dec_fill_code;
  output dec_local_hit;
  output dec_remote_hit;
  output dec_miss;
  output dec_access;
  output dec_access_hit;
  output dec_ecc_done;
  output dec_ecc_retry;
  // Maintenance outcome, registered by the pipeline
  output dec_maint;
  output [1:0] dec_maint_code;
  output dec_maint_found;
  output dec_maint_poisoned;
  output [MAINT_CAUSE_W-1:0] dec_maint_cause;
  output dec_maint_copy;
  output dec_maint_drop;
  output dec_maint_way_valid;
  output [TAG_W-1:0] dec_maint_way_tag;
  // The victim's data is not needed, so it is not read
  output dec_victim_nodata;
  output dec_maint_ev_full;

  wire [BANK_W-1:0] own_bank = bank_id;
  wire [STOP_W-1:0] own_bank_wide = widen_bank(bank_id);
  wire [  EP_W-1:0] own_ep = bank_ep(own_bank_wide);
  wire [CORE_W-2:0] own_cluster = own_bank_wide[CORE_W-1:1];

  // Cluster of a core, from all but its lowest bit
  // verilator lint_off UNUSEDSIGNAL
  function automatic [STOP_W-1:0] cluster_of;
    input [CORE_W-1:0] core;
    begin
      cluster_of = {{(STOP_W - CORE_W + 1) {1'b0}}, core[CORE_W-1:1]};
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Line entry. We select it with one bit per way and not by line_way, because
  // the whole decision waits for it.
  wire by_way = c_kind_reg == K_COMPLETE || c_kind_reg == K_WBDATA || c_kind_reg == K_ECC;
  assign line_way = by_way ? c_way_reg : hit_way;

  reg [TAG_ENTRY_W-1:0] line_entry;
  always @(*) begin : line_select
    integer w;
    line_entry = {TAG_ENTRY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (by_way ? c_way_reg == w[WAY_W-1:0] : hit_select[w]) begin
        line_entry = line_entry | c_word[w*TAG_ENTRY_W+:TAG_ENTRY_W];
      end
    end
  end
  wire [NUM_CORES-1:0] line_sharers = line_entry[E_SHARERS_LSB+:NUM_CORES];
  wire line_owner = line_entry[E_OWNER];
  wire line_dirty = line_entry[E_DIRTY];
  wire line_poison = line_entry[E_POISON];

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

  // MISS and MERGE for a page homed here go straight to the own MSHR
  wire home_local = home == own_bank;
  wire miss_push_ready = home_local ? home_push_ready : fwd_push_ready;
  wire [CTRL_AUX_W-1:0] err_aux = {{(CTRL_AUX_W - 3) {1'b0}}, 3'b100};
  wire [CTRL_AUX_W-1:0] kind_aux = {{(CTRL_AUX_W - REQ_KIND_W) {1'b0}}, c_op_reg[REQ_KIND_W-1:0]};

  // Decision outputs
  reg dec_tag_write;
  reg [TAG_ENTRY_W-1:0] dec_entry;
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
  reg dec_home;
  reg [CF_W-1:0] dec_fwd_flit;
  reg dec_rsp;
  reg [CF_W-1:0] dec_rsp_flit;
  reg dec_park;
  reg [2:0] dec_action;
  reg [TRK_W-1:0] dec_wait;
  reg [1:0] dec_fill_code;
  reg dec_local_hit;
  reg dec_remote_hit;
  reg dec_miss;
  reg dec_access;
  reg dec_access_hit;
  reg dec_ecc_done;
  reg dec_ecc_retry;
  reg plru_touch;
  reg [WAY_W-1:0] plru_touch_way;
  reg dec_victim_nodata;

  // Maintenance decision
  wire is_maint = c_op_reg == OP_MAINT;
  wire maint_valid = c_valid_reg && c_kind_reg == K_REQ && is_maint;
  wire maint_fwd;
  wire [CTRL_AUX_W-1:0] maint_fwd_aux;
  wire maint_park;
  wire [2:0] maint_action;
  wire [TRK_W-1:0] maint_wait;
  wire maint_trk;
  wire [TRK_STATE_W-1:0] maint_trk_state;
  wire [NUM_CORES-1:0] maint_snoop_mask;
  wire maint_snoop_down;
  wire [STATE_W-1:0] maint_grant;
  wire maint_entry_write;
  wire [TAG_ENTRY_W-1:0] maint_entry;
  wire maint_victim;
  wire maint_data_read;
  wire maint_victim_nodata;

  zl2_tagdir_maint_decide #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(SET_WORD_W)
  ) u_maint_decide (
      .valid(maint_valid),
      .c_aux_reg(c_aux_reg),
      .c_word(c_word),
      .line_entry(line_entry),
      .stale(stale),
      .lk_rsp_error(lk_rsp_error),
      .lock_hit(lock_hit),
      .park_ready(park_ready),
      .fwd_push_ready(fwd_push_ready),
      .set_bad(set_bad),
      .hit(hit),
      .trk_look_match(trk_look_match),
      .trk_look_index(trk_look_index),
      .trk_free_valid(trk_free_valid),
      .ev_look_match(ev_look_match),
      .ev_look_index(ev_look_index),
      .ev_free_valid(ev_free_maint),
      .maint(dec_maint),
      .maint_code(dec_maint_code),
      .maint_found(dec_maint_found),
      .maint_poisoned(dec_maint_poisoned),
      .maint_cause(dec_maint_cause),
      .maint_copy(dec_maint_copy),
      .maint_drop(dec_maint_drop),
      .maint_way_valid(dec_maint_way_valid),
      .maint_way_tag(dec_maint_way_tag),
      .maint_fwd(maint_fwd),
      .maint_fwd_aux(maint_fwd_aux),
      .maint_park(maint_park),
      .maint_action(maint_action),
      .maint_wait(maint_wait),
      .maint_trk(maint_trk),
      .maint_trk_state(maint_trk_state),
      .maint_snoop_mask(maint_snoop_mask),
      .maint_snoop_down(maint_snoop_down),
      .maint_grant(maint_grant),
      .maint_entry_write(maint_entry_write),
      .maint_entry(maint_entry),
      .maint_victim(maint_victim),
      .maint_data_read(maint_data_read),
      .maint_victim_nodata(maint_victim_nodata),
      .maint_ev_full(dec_maint_ev_full)
  );

  // A park takes no resource, so the pipeline always goes with it. We decide
  // it here from early terms alone, because the park buffer and the request
  // slots take it late in the cycle and go comes at the end of stage C.
  wire demand_park = c_op_reg != OP_REMAP_LOOKUP && !lk_rsp_error && !stale && lock_hit
      && park_ready;
  assign dec_park_go = c_valid_reg && c_kind_reg == K_REQ && (is_maint ? maint_park : demand_park);

  // A fill whose record is in the store moves it into a tracker entry
  assign dec_trk_take = c_kind_reg == K_INSTALL && trk_look_store;

  // A fill is taken only by the pending-miss record of its first requester
  wire record_matches = trk_look_match && trk_look_miss_record && trk_look_core == c_core_reg
      && trk_look_txn == c_txn_reg
      && trk_look_kind == c_op_reg[REQ_KIND_W-1:0];

  wire is_merged = c_kind_reg == K_MERGED;
  wire is_read = c_op_reg == OP_RD_SHARED || c_op_reg == OP_RD_UNIQUE || c_op_reg == OP_UPGRADE;
  wire is_writeback = c_op_reg == OP_WRITEBACK;
  wire own_line = is_merged && trk_look_match && trk_look_index == c_tracker_reg;
  wire [TRK_W-1:0] tracker_index_for_req = is_merged ? c_tracker_reg : trk_free_index;

  // Serve a request that hit, starting from the line entry. Shared by slot
  // requests and the requests merged into a fill.
  task serve_hit;
    begin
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
          // A core answered with the error flag holds nothing
          dec_respond_data = 1'b1;
          dec_grant = STATE_S;
          dec_entry_write = 1'b1;
        end
      end else if (c_op_reg == OP_RD_SHARED) begin
        dec_trk = 1'b1;
        dec_entry_write = 1'b1;
        if (line_owner && others != {NUM_CORES{1'b0}}) begin
          dec_trk_state = T_SNOOP;
          dec_trk_op = OP_RD_SHARED;
          dec_snoop_mask = others;
          dec_snoop_down = 1'b1;
          dec_grant = STATE_S;
        end else if (others == {NUM_CORES{1'b0}}) begin
          dec_trk_state = T_ACK_WAIT;
          dec_respond_data = 1'b1;
          dec_data_read = 1'b1;
          dec_grant = STATE_E;
        end else begin
          dec_trk_state = T_ACK_WAIT;
          dec_respond_data = 1'b1;
          dec_data_read = 1'b1;
          dec_grant = STATE_S;
        end
      end else if (c_op_reg == OP_UPGRADE && is_sharer) begin
        dec_trk = 1'b1;
        dec_entry_write = 1'b1;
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
      dec_access = !is_merged;
      dec_access_hit = 1'b1;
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
    dec_home = 1'b0;
    dec_fwd_flit = ctrl_flit(LANE_REQ, bank_ep(stale_bank_wide), c_op_reg, c_core_reg, c_txn_reg,
                             c_addr_reg, stale_cpn, c_aux_reg);
    dec_rsp = 1'b0;
    dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_RETRY, c_core_reg, c_txn_reg, c_addr_reg,
                             c_cpn_reg, {CTRL_AUX_W{1'b0}});
    dec_park = 1'b0;
    dec_action = A_FREE;
    dec_wait = {TRK_W{1'b0}};
    dec_fill_code = RES_REPLAY;
    dec_local_hit = 1'b0;
    dec_remote_hit = 1'b0;
    dec_miss = 1'b0;
    dec_access = 1'b0;
    dec_access_hit = 1'b0;
    dec_ecc_done = 1'b0;
    dec_ecc_retry = 1'b0;
    plru_touch = 1'b0;
    plru_touch_way = hit_way;
    dec_victim_nodata = 1'b0;

    if (c_valid_reg) begin
      case (c_kind_reg)
        K_REQ: begin
          if (is_maint) begin
            dec_fwd = maint_fwd;
            dec_fwd_flit = ctrl_flit(LANE_REQ, bank_ep(stale_bank_wide), c_op_reg, c_core_reg,
                                     c_txn_reg, c_addr_reg, stale_cpn, maint_fwd_aux);
            dec_park = maint_park;
            dec_action = maint_action;
            dec_wait = maint_wait;
            dec_trk = maint_trk;
            if (maint_trk) begin
              dec_trk_index = trk_free_index;
            end
            dec_trk_state = maint_trk_state;
            dec_snoop_mask = maint_snoop_mask;
            dec_snoop_down = maint_snoop_down;
            dec_grant = maint_grant;
            dec_entry_write = maint_entry_write;
            dec_victim = maint_victim;
            dec_data_read = maint_data_read;
            dec_victim_nodata = maint_victim_nodata;
          end else if (c_op_reg == OP_REMAP_LOOKUP) begin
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
          end else if (lock_hit) begin
            // A request to a frame being swapped leaves its slot for the park
            // buffer, or is retried when the buffer has no room
            if (park_ready) begin
              dec_park = 1'b1;
            end else begin
              dec_rsp = 1'b1;
            end
          end else if (set_bad) begin
            serve_error();
          end else if (trk_look_match && trk_look_miss_record && is_writeback) begin
            dec_access = 1'b1;
            dec_rsp = 1'b1;
            dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_WB_ACK, c_core_reg, c_txn_reg,
                                     c_addr_reg, c_cpn_reg, {CTRL_AUX_W{1'b0}});
          end else if (trk_look_match && trk_look_miss_record) begin
            if (miss_push_ready) begin
              dec_access = 1'b1;
              dec_fwd = 1'b1;
              dec_home = home_local;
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
            dec_access = 1'b1;
            dec_rsp = 1'b1;
            dec_rsp_flit = ctrl_flit(LANE_RSP, agent_dst, OP_WB_ACK, c_core_reg, c_txn_reg,
                                     c_addr_reg, c_cpn_reg, {CTRL_AUX_W{1'b0}});
          end else if (!trk_free_valid) begin
            dec_action = A_WAIT_ANY;
          end else if (miss_push_ready) begin
            dec_access = 1'b1;
            dec_fwd = 1'b1;
            dec_home = home_local;
            dec_fwd_flit = ctrl_flit(LANE_REQ, bank_ep(home_wide), OP_MISS, c_core_reg,
                                     c_txn_reg, c_addr_reg, c_cpn_reg, kind_aux);
            dec_trk = 1'b1;
            dec_trk_index = trk_free_index;
            dec_trk_state = T_MISS;
            dec_miss = 1'b1;
          end else begin
            dec_rsp = 1'b1;
          end

          // Resource check. A read that may find an uncorrectable error waits
          // until the repair queue has an entry for it.
          if (dec_trk && dec_trk_state != T_MISS && !trk_free_valid) begin
            dec_action = A_WAIT_ANY;
          end
          if (dec_data_read && (!dec_victim || dec_maint_copy) && !ecc_room) begin
            dec_action = A_READY;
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
          if ((dec_rsp && !rsp_push_ready) || (dec_data_read && !ecc_room && !ecc_line_queued)) begin
            dec_fill_code = RES_REPLAY;
          end
        end

        K_INSTALL: begin
          dec_trk_index = trk_look_store ? trk_take_index : trk_look_index;
          dec_link_valid = c_flag_reg;
          if (stale || !record_matches || hit || lock_hit) begin
            dec_fill_code = RES_NACK;
          end else if (trk_look_store && !trk_take_valid) begin
            dec_fill_code = RES_REPLAY;
          end else if (c_err_reg || set_bad || victim_stuck) begin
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
          if (is_maint) begin
            // Owner snooped down for a clean
            dec_trk_state = T_FREE;
            dec_entry_write = 1'b1;
            if (c_flag_reg) begin
              dec_data_write = 1'b1;
              dec_from_land = 1'b1;
            end
          end else begin
            dec_entry_way = c_way_reg;
            dec_trk_state = T_ACK_WAIT;
            dec_grant = c_grant_reg;
            if (c_flag_reg) begin
              dec_entry_write = 1'b1;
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
            if ((dec_rsp && !rsp_push_ready) || (dec_data_read && !ecc_room && !ecc_line_queued)) begin
              dec_trk_state = T_DONE;
              dec_entry_write = 1'b0;
              dec_data_write = 1'b0;
              dec_data_read = 1'b0;
              dec_respond_data = 1'b0;
              dec_rsp = 1'b0;
            end
          end
        end

        K_WBDATA: begin
          dec_trk = 1'b1;
          dec_trk_state = T_FREE;
          dec_entry_way = c_way_reg;
          dec_entry_write = 1'b1;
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
          if (!way_valid[c_way_reg] || c_word[c_way_reg*TAG_ENTRY_W+E_TAG_LSB+:TAG_W] != c_tag
              || set_bad) begin
            dec_ecc_done = 1'b1;
          end else if (trk_look_match && !(ecc_requester_reg && trk_look_index == ecc_tracker_reg)) begin
            dec_ecc_retry = 1'b1;
          end else if (line_dirty) begin
            // The reader got the error flag and holds nothing
            dec_entry_write = 1'b1;
            dec_ecc_done = 1'b1;
          end else if (!ev_free_valid) begin
            dec_ecc_retry = 1'b1;
          end else begin
            // The bad copy is not read again. A dirty snoop answer replaces
            // the whole line, and without one nothing is written.
            dec_victim = 1'b1;
            dec_victim_nodata = 1'b1;
            dec_data_way = c_way_reg;
            dec_entry_write = 1'b1;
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

      // A snoop's completion or a merged fill waits for a repair queue entry
      // like a demand read, unless a repair of its own line is queued, which
      // may be waiting for this very transaction. A dirty line with its repair
      // queued is answered as if poisoned, without a read.
      if ((c_kind_reg == K_COMPLETE || c_kind_reg == K_MERGED) && dec_data_read && line_dirty
          && ecc_line_queued) begin
        answer_known_bad();
      end

      // Write back any change
      if (dec_entry_write || plru_touch) begin
        dec_tag_write = 1'b1;
      end
    end
  end

  task answer_known_bad;
    begin
      dec_data_read = 1'b0;
      dec_err = 1'b1;
      dec_grant = STATE_S;
      dec_entry_write = 1'b1;
    end
  endtask

  // Entry to write. Its value only matters where dec_entry_write is set, so we
  // build it from the kind and the line alone and leave the resource checks,
  // which come late, to dec_entry_write. The parity of the entry then starts
  // early in zl2_tagdir_pipe.
  function automatic [TAG_ENTRY_W-1:0] with_sharers;
    input [TAG_ENTRY_W-1:0] entry;
    input [NUM_CORES-1:0] sharers;
    input owner;
    begin
      with_sharers = entry;
      with_sharers[E_SHARERS_LSB+:NUM_CORES] = sharers;
      with_sharers[E_OWNER] = owner;
    end
  endfunction

  wire no_other_sharers = others == {NUM_CORES{1'b0}};
  wire [TAG_ENTRY_W-1:0] dropped_entry = with_sharers(
      line_entry, others, line_owner && !no_other_sharers
  );
  wire [TAG_ENTRY_W-1:0] shared_entry = with_sharers(line_entry, line_sharers | req_bit, 1'b0);
  wire [TAG_ENTRY_W-1:0] sole_entry = with_sharers(line_entry, req_bit, 1'b1);

  // A hit as serve_hit writes it, and whether it reads the data
  wire poisoned_read = line_poison && is_read;
  wire shared_hit = c_op_reg == OP_RD_SHARED && !no_other_sharers;
  wire [TAG_ENTRY_W-1:0] hit_entry = poisoned_read ? dropped_entry
      : shared_hit ? shared_entry : is_read ? sole_entry : line_entry;
  wire hit_reads_data = !poisoned_read && (shared_hit ? !line_owner
      : is_read && !(c_op_reg == OP_UPGRADE && is_sharer) && no_other_sharers);
  wire known_bad = line_dirty && ecc_line_queued;

  always @(*) begin : entry_to_write
    dec_entry = line_entry;
    case (c_kind_reg)
      K_REQ: begin
        dec_entry = is_maint ? maint_entry : hit_entry;
      end

      K_MERGED: begin
        dec_entry = (hit_reads_data && known_bad) ? dropped_entry : hit_entry;
      end

      K_INSTALL: begin
        dec_entry = {TAG_ENTRY_W{1'b0}};
        dec_entry[E_VALID] = 1'b1;
        dec_entry[E_TAG_LSB+:TAG_W] = c_tag;
        dec_entry[E_SHARERS_LSB+:NUM_CORES] = req_bit;
        dec_entry[E_OWNER] = 1'b1;
      end

      K_COMPLETE: begin
        // Dirty data kept here, a clean's write acknowledged, which leaves
        // the line clean, or a read of a line known bad
        if (c_flag_reg) begin
          dec_entry[E_DIRTY]  = 1'b1;
          dec_entry[E_POISON] = 1'b0;
        end else if (is_maint) begin
          if (c_grant_reg == STATE_I && !c_err_reg) begin
            dec_entry[E_DIRTY] = 1'b0;
          end
        end else if (c_op_reg != OP_UPGRADE && known_bad) begin
          dec_entry = dropped_entry;
        end
      end

      K_WBDATA: begin
        dec_entry = with_sharers(line_entry, others, 1'b0);
        dec_entry[E_DIRTY] = 1'b1;
        dec_entry[E_POISON] = 1'b0;
      end

      default: begin
        // A dirty line is poisoned and a clean one invalidated
        if (line_dirty) begin
          dec_entry = ecc_reader_reg ? dropped_entry : line_entry;
          dec_entry[E_POISON] = 1'b1;
        end else begin
          dec_entry = {TAG_ENTRY_W{1'b0}};
        end
      end
    endcase
  end

endmodule
