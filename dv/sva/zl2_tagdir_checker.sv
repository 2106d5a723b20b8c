// Assertions for zl2_tagdir
module zl2_tagdir_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SLOT_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [BANK_W-1:0] bank_id,
    input logic slot_take,
    input logic trk_op_take,
    input logic fill_op_take,
    input logic [SLOT_W-1:0] slot_index,
    input logic res_slot_valid,
    input logic [SLOT_W-1:0] res_slot_index,
    input logic rsp_push_valid,
    input logic rsp_push_ready,
    input logic fwd_push_valid,
    input logic fwd_push_ready,
    input logic dat_push_valid,
    input logic [3:0] dat_count,
    input logic ev_alloc_valid,
    input logic ev_alloc_maint,
    input logic maint_keep,
    input logic maint_kept,
    input logic maint_pass,
    input logic stage_a_open,
    input logic [2:0] ev_alloc_index,
    input logic [EVICT_ENTRIES-1:0] ev_busy,
    input logic ev_alloc_poison,
    input logic ev_alloc_addr_valid,
    input logic ev_poison_valid,
    input logic ev_poison_ready,
    input logic [LINE_ADDR_W-1:0] ev_poison_addr,
    input logic trk_cmd_valid,
    input logic [3:0] trk_cmd_index,
    input logic [3:0] trk_cmd_state,
    input logic trk_cmd_store,
    input logic [TRACKER_ENTRIES-1:0] trk_busy,
    input logic [TRACKER_ENTRIES-1:0] trk_reserved,
    input logic eop_valid,
    input logic eop_ready,
    input logic eop_rsp_valid,
    input logic eop2_valid,
    input logic eop2_ready,
    input logic eop2_rsp_valid,
    input logic [EOP_KIND_W-1:0] eop2_rsp_kind,
    input logic quarantined,
    input logic tag_wr_valid,
    input logic wbuf_write_placed,
    input logic m_snp_valid,
    input logic m_snp_ready,
    input logic [CF_W-1:0] m_snp_flit,
    input logic m_req_valid,
    input logic m_req_ready,
    input logic [CF_W-1:0] m_req_flit,
    input logic m_home_valid,
    input logic m_home_ready,
    input logic [CF_W-1:0] m_home_flit,
    input logic m_acc_valid,
    input logic res_slot_free,
    input logic m_rsp_valid,
    input logic m_rsp_ready,
    input logic [CF_W-1:0] m_rsp_flit,
    input logic m_dat_valid,
    input logic m_dat_ready,
    input logic [DF_W-1:0] m_dat_flit,
    input logic lk_valid,
    input logic lk_rsp_valid,
    input logic rd_rsp_valid,
    input logic rd_valid,
    input logic wr_valid,
    input logic [SET_W-1:0] rd_set,
    input logic [SET_W-1:0] wr_set,
    input logic le_rd_valid,
    input logic le_wr_valid,
    input logic [SET_W-1:0] le_rd_set,
    input logic [SET_W-1:0] le_wr_set,
    input logic le_wbuf_write_placed,
    input logic le_tag_wr_staged,
    input logic tag_rd_valid,
    input logic [SET_W-1:0] tag_rd_set,
    input logic tag_le_rd_valid,
    input logic [SET_W-1:0] tag_le_rd_set,
    input logic d_tag_wr_valid,
    input logic [SET_W-1:0] d_tag_wr_set,
    input logic le_tag_wr_valid,
    input logic [SET_W-1:0] le_tag_wr_set,
    input logic demand_fill_victim,
    input logic [WAYS-1:0] lane_e_held,
    input logic [WAY_W-1:0] demand_victim_way,
    input logic [3:0] le_ev_count,
    input logic le_err_valid,
    input logic le_err_take,
    input logic [LINE_ADDR_W-1:0] le_err_addr,
    input logic replay_answer,
    input logic lane_e_answer,
    input logic demand_held_by_e,
    input logic le_b_valid,
    input logic ld_b_valid,
    input logic ld_take,
    input logic demand_offered,
    input logic demand_pick,
    input logic demand_trk,
    input logic le_trk_valid,
    input logic ld_trk_valid,
    input logic demand_ev,
    input logic le_ev_valid,
    input logic ld_ev_valid,
    input logic demand_tag_wr,
    input logic ld_tag_wr,
    input logic demand_data_wr,
    input logic ld_data_wr,
    input logic demand_ev_data,
    input logic le_ev_data,
    input logic ld_ev_data,
    input logic [3:0] hold_count,
    input logic [2:0] hold_pushes,
    input logic hold_take,
    input logic i_valid,
    input logic [WAYS*TAG_ENTRY_W+14:0] i_word,
    input logic i_entry_write,
    input logic [WAY_W-1:0] i_entry_way,
    input logic [TAG_ENTRY_W-1:0] i_entry,
    input logic i_retry,
    input logic fix_backlog_push,
    input logic fix_backlog_full,
    input logic d_valid,
    input logic [2:0] d_kind,
    input logic repair_go,
    input logic repair_done,
    input logic [OP_W-1:0] d_op,
    input logic [CORE_W-1:0] d_core,
    input logic [WAYS*TAG_ENTRY_W+14:0] d_word,
    input logic d_entry_write,
    input logic [WAY_W-1:0] d_entry_way,
    input logic [TAG_ENTRY_W-1:0] d_entry,
    input logic [STATE_W-1:0] d_grant,
    input logic d_respond_data,
    input logic d_trk,
    input logic d_rsp,
    input logic d_err,
    input logic d_victim,
    input logic [NUM_CORES-1:0] d_snoop_mask,
    input logic d_snoop_down,
    input logic d_maint_copy,
    input logic [TAG_ENTRY_W-1:0] d_victim_entry,
    input logic [TAG_ENTRY_W-1:0] d_line_entry,
    input logic d_ecc_reader,
    input logic e_valid,
    input logic [WAYS*TAG_ENTRY_W+14:0] e_word,
    input logic e_entry_write,
    input logic [WAY_W-1:0] e_entry_way,
    input logic [TAG_ENTRY_W-1:0] e_entry,
    input logic e_retry,
    input logic e_read,
    input logic [NUM_CORES-1:0] e_sharers,
    input logic e_owner,
    input logic e_victim,
    input logic [NUM_CORES-1:0] e_ev_sharers,
    input logic [TAG_ENTRY_W-1:0] e_hit_entry,
    input logic [EOP_KIND_W-1:0] eop_kind,
    input logic [SET_W-1:0] eop_set,
    input logic [ENGINE_QUEUE-1:0] queue_push,
    input logic [ENGINE_QUEUE-1:0] queue_push2,
    input logic [SET_W-1:0] eop2_set,
    input logic [ENGINE_QUEUE-1:0] queue_le_take,
    input logic [ENGINE_QUEUE-1:0] queue_ld_take,
    input logic [ENGINE_QUEUE-1:0] queue_replay_take,
    input logic [ENGINE_QUEUE-1:0] queue_held,
    input logic e_go,
    input logic e_fix,
    input logic [EOP_KIND_W-1:0] e_kind,
    input logic e_own_ports,
    input logic [SET_W-1:0] e_set,
    input logic [TAG_W-1:0] e_tag,
    input logic e_trk_valid,
    input logic [SET_W-1:0] trk_cmd_set,
    input logic [TAG_W-1:0] trk_cmd_tag,
    input logic [3:0] trk_state[TRACKER_ENTRIES],
    input logic [SET_W-1:0] trk_set[TRACKER_ENTRIES],
    input logic [TAG_W-1:0] trk_tag[TRACKER_ENTRIES],
    input logic [1:0] store_state[TRACKER_ENTRIES],
    input logic [SET_W-1:0] store_set[TRACKER_ENTRIES],
    input logic [TAG_W-1:0] store_tag[TRACKER_ENTRIES],
    input logic park_valid,
    input logic park_decided
);

  `include "zl2_defs.vh"

  localparam DAT_DEPTH = 7;

  // The bank number is a tie-off
  a_bank_id_static :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(bank_id) && $stable(bank_id));

  // One operation enters the pipeline per cycle
  a_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({slot_take, trk_op_take, fill_op_take}));

  // A slot request comes back from the decide stage two cycles after its pick
  a_slot_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_slot_valid |-> $past(slot_take, 2) && $past(slot_index, 2) == res_slot_index);

  a_slot_result_for_every_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_take |-> ##2 res_slot_valid);

  // Queues are only pushed with room, the read data queue by reservation
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push_valid |-> rsp_push_ready);

  a_fwd_room :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_push_valid |-> fwd_push_ready);

  a_dat_room :
  assert property (@(posedge clk) disable iff (!rst_n) dat_push_valid |-> dat_count < DAT_DEPTH);

  // Entries are allocated only when free
  a_evict_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_alloc_valid |-> !ev_busy[ev_alloc_index]);

  // An entry kept for a maintenance command goes to that command: nothing
  // else takes the last free entry, and after a refusal for a full buffer
  // the command passes stage C from its slot within MAINT_KEEP_CYCLES cycles
  // in which stage A is open and the read-data queue has room
  localparam int MAINT_KEEP_CYCLES = 16;
  int keep_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !maint_kept || maint_pass) begin
      keep_cycles <= 0;
    end else if (stage_a_open) begin
      keep_cycles <= keep_cycles + 1;
    end
  end

  a_maint_keep_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      maint_keep && ev_alloc_valid && !ev_alloc_maint |-> $countones(~ev_busy) >= 2);

  a_maint_keep_pass :
  assert property (@(posedge clk) disable iff (!rst_n) keep_cycles <= MAINT_KEEP_CYCLES);

  // A poisoned line is reported by its OS address, which must come with it
  a_poison_with_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_alloc_valid && ev_alloc_poison |-> ev_alloc_addr_valid);

  a_poison_report_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_poison_valid && !ev_poison_ready |=> ev_poison_valid && $stable(ev_poison_addr));

  // Tracker entries on a line, from the entries themselves
  localparam logic [3:0] T_FREE = 4'd0;
  localparam logic [3:0] T_MISS = 4'd1;
  localparam logic [3:0] T_RESV = 4'd9;
  localparam logic [1:0] STORE_RECORD = 2'd2;

  logic [TRACKER_ENTRIES-1:0] trk_record_on_cmd_line;
  logic [TRACKER_ENTRIES-1:0] trk_on_e_line;
  logic [TRACKER_ENTRIES-1:0] store_record_on_cmd_line;

  always_comb begin
    for (int i = 0; i < TRACKER_ENTRIES; i++) begin
      trk_record_on_cmd_line[i] = trk_state[i] == T_MISS && trk_set[i] == trk_cmd_set
          && trk_tag[i] == trk_cmd_tag;
      trk_on_e_line[i] = trk_state[i] != T_FREE && trk_state[i] != T_RESV && trk_set[i] == e_set
          && trk_tag[i] == e_tag;
      store_record_on_cmd_line[i] = store_state[i] == STORE_RECORD && store_set[i] == trk_cmd_set
          && store_tag[i] == trk_cmd_tag;
    end
  end

  // A pending-miss record takes a free tracker entry or a reserved store
  // slot. An exchange may also put its carried record into the entry or slot
  // of the record that it closes on the same line.
  logic e_exchange_cmd;

  assign e_exchange_cmd = e_trk_valid && !e_fix && e_kind == EOP_EXCHANGE;

  a_tracker_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_cmd_valid && trk_cmd_state == T_MISS && !trk_cmd_store
      |-> !trk_busy[trk_cmd_index]
          || (e_exchange_cmd && trk_record_on_cmd_line[trk_cmd_index]));

  a_store_alloc_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_cmd_valid && trk_cmd_state == T_MISS && trk_cmd_store
      |-> trk_reserved[trk_cmd_index]
          || (e_exchange_cmd && store_record_on_cmd_line[trk_cmd_index]));

  // Reservations are slots of the record store, never tracker entries
  a_tracker_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_cmd_valid && trk_cmd_state == T_RESV |-> trk_cmd_store);

  // The engine's ready drops only when it takes an operation. The second
  // port's also drops when the first port takes one.
  a_engine_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) eop_ready && !eop_valid |=> eop_ready);

  a_engine2_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      eop2_ready && !eop2_valid && !(eop_valid && eop_ready) |=> eop2_ready);

  // The second port is ready only with room for both ports' pushes
  a_engine2_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) eop2_ready |-> eop_ready);

  // The second channel answers installs only
  a_engine2_answer_install :
  assert property (@(posedge clk) disable iff (!rst_n)
      eop2_rsp_valid |-> eop2_rsp_kind == EOP_INSTALL);

  // Installs in lane D: only in a cycle without any offered demand source,
  // and every shared port of lane D has one user in a cycle
  a_install_without_demand :
  assert property (@(posedge clk) disable iff (!rst_n) ld_take |-> !demand_offered && !demand_pick);

  // The pipeline decides a park apart from go, from early terms
  a_park_with_go :
  assert property (@(posedge clk) disable iff (!rst_n) park_valid == park_decided);

  a_one_tracker_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({demand_trk, le_trk_valid, ld_trk_valid}));

  a_one_eviction_allocation :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({demand_ev, le_ev_valid, ld_ev_valid}));

  a_one_lane_d_tag_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(demand_tag_wr && ld_tag_wr));

  a_one_lane_d_data_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(demand_data_wr && ld_data_wr));

  a_one_eviction_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({demand_ev_data, le_ev_data, ld_ev_data}));

  // The lane-E holding register never overflows, with up to three events
  // in a cycle
  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(hold_count) + 32'(hold_pushes) - 32'(hold_take) <= LANE_E_HOLD);

  // The tag write buffer always has room for the decide stage
  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_wr_valid |-> wbuf_write_placed);

  a_wbuf_room_lane_e :
  assert property (@(posedge clk) disable iff (!rst_n) le_tag_wr_staged |-> le_wbuf_write_placed);

  // Data array rule: the lanes' reads and writes of one cycle use four
  // different sub-banks
  logic [3:0] data_valid;
  logic [1:0] data_sub[4];
  logic data_clash;

  always_comb begin
    data_valid = {le_wr_valid, le_rd_valid, wr_valid, rd_valid};
    data_sub[0] = rd_set[1:0];
    data_sub[1] = wr_set[1:0];
    data_sub[2] = le_rd_set[1:0];
    data_sub[3] = le_wr_set[1:0];
    data_clash = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        if (data_valid[i] && data_valid[j] && data_sub[i] == data_sub[j]) begin
          data_clash = 1'b1;
        end
      end
    end
  end

  a_data_subbanks :
  assert property (@(posedge clk) disable iff (!rst_n) !data_clash);

  // Tag reads of the two lanes fall in different sub-banks
  a_tag_read_subbanks :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_rd_valid && tag_le_rd_valid |-> tag_rd_set[1:0] != tag_le_rd_set[1:0]);

  // Same-set rule: the lanes never write one set in one cycle, and a demand
  // fill never takes a way that lane E holds
  a_lanes_other_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_tag_wr_valid && le_tag_wr_valid |-> d_tag_wr_set != le_tag_wr_set);

  a_fill_victim_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      demand_fill_victim |-> !lane_e_held[demand_victim_way]);

  // Lane E quota and its error events, which wait until the port takes them
  a_lane_e_ev_quota :
  assert property (@(posedge clk) disable iff (!rst_n) le_ev_count <= LANE_E_EV_QUOTA);

  // The engine port answers one lane per cycle
  a_one_engine_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(replay_answer && lane_e_answer));

  // A clean line found uncorrectable always finds room for its repair pass
  a_fix_backlog_room :
  assert property (@(posedge clk) disable iff (!rst_n) fix_backlog_push |-> !fix_backlog_full);

  // Demand waits at most one cycle for a lane-E write at B
  a_demand_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n) demand_held_by_e |=> !le_b_valid && !ld_b_valid);

  a_lane_e_error_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      le_err_valid && !le_err_take |=> le_err_valid && $stable(le_err_addr));

  // The remap answer that C relies on arrives two cycles later, and the data
  // answer that F relies on three cycles later
  a_remap_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lk_valid |-> ##2 lk_rsp_valid);

  a_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> ##3 rd_rsp_valid);

  // A quarantined set stays quarantined until reset
  a_quarantine_sticks :
  assert property (@(posedge clk) disable iff (!rst_n) $past(quarantined) |-> quarantined);

  // Outputs hold until taken
  a_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid && !m_snp_ready |=> m_snp_valid && $stable(m_snp_flit));

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_req_valid && !m_req_ready |=> m_req_valid && $stable(m_req_flit));

  a_home_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_home_valid && !m_home_ready |=> m_home_valid && $stable(m_home_flit));

  // The home queue carries only MISS and MERGE for this bank
  a_home_to_self :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_home_valid |-> m_home_flit[CF_DST_LSB+:EP_W] == bank_ep(widen_bank(bank_id))
      && (m_home_flit[CF_OP_LSB+:OP_W] == OP_MISS || m_home_flit[CF_OP_LSB+:OP_W] == OP_MERGE));

  // An access event belongs to a slot request that leaves the pipeline
  a_access_frees_slot :
  assert property (@(posedge clk) disable iff (!rst_n) m_acc_valid |-> res_slot_free);

  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rsp_valid && !m_rsp_ready |=> m_rsp_valid && $stable(m_rsp_flit));

  a_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_valid && !m_dat_ready |=> m_dat_valid && $stable(m_dat_flit));

  // Directory entries: an owner names exactly one core, an invalid entry
  // names none
  localparam [2:0] K_INSTALL = 3'd1;
  localparam [2:0] K_COMPLETE = 3'd3;
  localparam [2:0] K_WBDATA = 3'd4;
  localparam [2:0] K_ECC = 3'd5;

  function automatic logic entry_legal(logic [TAG_ENTRY_W-1:0] entry);
    logic [NUM_CORES-1:0] sharers = entry[E_SHARERS_LSB+:NUM_CORES];
    return (entry[E_VALID] || (sharers == '0 && !entry[E_OWNER]))
        && (!entry[E_OWNER] || $onehot(sharers));
  endfunction

  function automatic logic word_legal(logic [WAYS*TAG_ENTRY_W+14:0] word);
    for (int w = 0; w < WAYS; w++) begin
      if (!entry_legal(word[w*TAG_ENTRY_W+:TAG_ENTRY_W])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Sharers that a write takes out of a way: all of them when the way is
  // invalidated or given to another line
  function automatic logic [NUM_CORES-1:0] dropped_sharers(logic [TAG_ENTRY_W-1:0] old_entry,
                                                          logic [TAG_ENTRY_W-1:0] new_entry);
    logic same = new_entry[E_VALID]
        && new_entry[E_TAG_LSB+:TAG_W] == old_entry[E_TAG_LSB+:TAG_W];
    logic [NUM_CORES-1:0] kept = same ? new_entry[E_SHARERS_LSB+:NUM_CORES] : '0;
    return (old_entry[E_VALID] ? old_entry[E_SHARERS_LSB+:NUM_CORES] : '0) & ~kept;
  endfunction

  // Lane D at stage C
  logic [NUM_CORES-1:0] d_req_bit;
  logic [TAG_ENTRY_W-1:0] d_old_entry;
  logic [NUM_CORES-1:0] d_ev_sharers;
  logic [NUM_CORES-1:0] d_leaving;
  logic [NUM_CORES-1:0] d_old_owner;
  logic d_first_pass;
  logic d_granted;
  logic d_owner_downgraded;

  always_comb begin
    d_req_bit = NUM_CORES'(1) << d_core;
    d_old_entry = d_word[d_entry_way*TAG_ENTRY_W+:TAG_ENTRY_W];
    d_ev_sharers = '0;
    if (d_victim && !d_maint_copy) begin
      d_ev_sharers = d_kind == K_INSTALL ? d_victim_entry[E_SHARERS_LSB+:NUM_CORES]
          : d_line_entry[E_SHARERS_LSB+:NUM_CORES];
    end
    d_leaving = (d_kind == K_WBDATA || d_err || (d_kind >= K_ECC && d_ecc_reader))
        ? d_req_bit : '0;
    d_old_owner = d_old_entry[E_VALID] && d_old_entry[E_OWNER]
        ? d_old_entry[E_SHARERS_LSB+:NUM_CORES] : '0;
    d_first_pass = d_kind < K_COMPLETE;
    d_granted = d_valid && d_first_pass && (d_respond_data || d_trk || d_rsp);
    d_owner_downgraded = |(d_old_owner & d_entry[E_SHARERS_LSB+:NUM_CORES])
        && !d_entry[E_OWNER] && d_entry[E_VALID]
        && d_entry[E_TAG_LSB+:TAG_W] == d_old_entry[E_TAG_LSB+:TAG_W];
  end

  // Every entry the lanes read at C is legal, and so is every one they write
  a_stage_c_word_legal :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid |-> word_legal(d_word));

  a_lane_d_entry_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && d_entry_write |-> entry_legal(d_entry));

  // Inclusion: a sharer leaves a line only by a snoop, by the eviction
  // buffer's back-invalidation, or as the requester that gives the line up
  a_lane_d_inclusion :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && d_entry_write
      |-> (dropped_sharers(d_old_entry, d_entry) & ~(d_snoop_mask | d_ev_sharers | d_leaving)) == '0);

  a_lane_d_downgrade_snooped :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && d_entry_write && d_owner_downgraded && d_kind != K_WBDATA
      |-> d_snoop_down && (d_old_owner & ~d_snoop_mask) == '0);

  // A grant of M or E goes with an entry that names the requester alone, and
  // a grant of S with one that names no owner
  a_grant_names_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_granted && (d_grant == STATE_M || d_grant == STATE_E)
      |-> d_entry_write && d_entry[E_VALID] && d_entry[E_OWNER]
          && d_entry[E_SHARERS_LSB+:NUM_CORES] == d_req_bit);

  a_grant_shared_no_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_granted && d_grant == STATE_S && !d_err
      |-> d_entry_write && d_entry[E_VALID] && !d_entry[E_OWNER]
          && (d_op == OP_MAINT || (d_entry[E_SHARERS_LSB+:NUM_CORES] & d_req_bit) != '0));

  a_complete_keeps_directory :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_valid && d_kind == K_COMPLETE && d_entry_write
      |-> d_entry[E_VALID] == d_line_entry[E_VALID] && d_entry[E_OWNER] == d_line_entry[E_OWNER]
          && d_entry[E_SHARERS_LSB+:NUM_CORES] == d_line_entry[E_SHARERS_LSB+:NUM_CORES]);

  // Lane E at stage C
  a_lane_e_word_legal :
  assert property (@(posedge clk) disable iff (!rst_n) e_valid |-> word_legal(e_word));

  a_lane_e_entry_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_valid && !e_retry && e_entry_write |-> entry_legal(e_entry));

  a_lane_e_inclusion :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_valid && !e_retry && e_entry_write
      |-> (dropped_sharers(e_word[e_entry_way*TAG_ENTRY_W+:TAG_ENTRY_W], e_entry)
           & ~((e_read ? e_sharers : '0) | (e_victim ? e_ev_sharers : '0))) == '0);

  // An install in lane D writes a legal entry into a free way, so it takes
  // no sharer out of the directory
  a_install_word_legal :
  assert property (@(posedge clk) disable iff (!rst_n) i_valid |-> word_legal(i_word));

  a_install_entry_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid && !i_retry && i_entry_write |-> entry_legal(i_entry)
          && !i_word[i_entry_way*TAG_ENTRY_W+E_VALID]);

  a_lane_e_extract_carries :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_valid && !e_retry && e_read
      |-> e_sharers == e_hit_entry[E_SHARERS_LSB+:NUM_CORES] && e_owner == e_hit_entry[E_OWNER]);

  // Engine queue order. The checker stamps each entry with its own push
  // count, so the order comes from the pushes and not from the queue's age
  // bits. Operations of one line index leave in push order, and replays and
  // tracker reservations pass nothing and are passed by nothing.
  localparam QUEUE_N = ENGINE_QUEUE;

  logic [31:0] push_count;
  logic [31:0] entry_stamp[QUEUE_N];
  logic [LINE_IN_PAGE_W-1:0] entry_index[QUEUE_N];
  logic [QUEUE_N-1:0] entry_queued;
  logic [QUEUE_N-1:0] entry_is_replay;
  logic [QUEUE_N-1:0] entry_is_barrier;
  logic [QUEUE_N-1:0] taken_out_of_order;
  logic [QUEUE_N-1:0] taken_past_other;

  // The first port's push of a cycle is stamped older than the second's
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_count <= '0;
      entry_queued <= '0;
    end else begin
      for (int k = 0; k < QUEUE_N; k++) begin
        if (queue_le_take[k] || queue_replay_take[k] || queue_ld_take[k]) entry_queued[k] <= 1'b0;
        if (queue_push[k]) begin
          entry_queued[k] <= 1'b1;
          entry_stamp[k] <= push_count;
          entry_index[k] <= eop_set[LINE_IN_PAGE_W-1:0];
          entry_is_replay[k] <= eop_kind == EOP_REPLAY;
          entry_is_barrier[k] <= eop_kind == EOP_REPLAY || eop_kind == EOP_TRK_RESERVE
              || eop_kind == EOP_TRK_RELEASE;
        end
        if (queue_push2[k]) begin
          entry_queued[k] <= 1'b1;
          entry_stamp[k] <= push_count + 32'(|queue_push);
          entry_index[k] <= eop2_set[LINE_IN_PAGE_W-1:0];
          entry_is_replay[k] <= 1'b0;
          entry_is_barrier[k] <= 1'b0;
        end
      end
      push_count <= push_count + 32'(|queue_push) + 32'(|queue_push2);
    end
  end

  always_comb begin
    for (int k = 0; k < QUEUE_N; k++) begin
      taken_out_of_order[k] = 1'b0;
      taken_past_other[k] = 1'b0;
      for (int j = 0; j < QUEUE_N; j++) begin
        if (j != k && entry_queued[j] && entry_stamp[j] < entry_stamp[k]) begin
          taken_past_other[k] = 1'b1;
          if (entry_index[j] == entry_index[k] || entry_is_barrier[j] || entry_is_barrier[k]) begin
            taken_out_of_order[k] = 1'b1;
          end
        end
      end
    end
  end

  a_queue_one_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(queue_push) && $onehot0(queue_push2) && (queue_push & queue_push2) == '0);

  // A push takes a free entry only
  a_queue_push_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((queue_push | queue_push2) & entry_queued) == '0);

  // Stage B reads the entries that the lanes picked a cycle earlier, so a
  // push must not take them in the cycle of the pick
  a_queue_pick_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((queue_push | queue_push2) & (queue_le_take | queue_ld_take)) == '0);

  a_queue_take_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((queue_le_take | queue_replay_take | queue_ld_take) & ~entry_queued) == '0);

  a_queue_two_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_le_take & queue_ld_take) == '0);

  a_queue_lane_e_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((queue_le_take | queue_ld_take) & taken_out_of_order) == '0);

  a_queue_replay_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_replay_take & taken_past_other) == '0);

  a_queue_replay_is_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_replay_take & ~entry_is_replay) == '0 && (queue_le_take & entry_is_replay) == '0);

  // The oldest queued entry is never held back, so the queue always drains
  a_queue_oldest_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_queued & ~taken_past_other & queue_held) == '0);

  // Lane E looks the tracker up only when lane D has nothing at C. An
  // extraction or exchange that goes ahead without the lookup must find no
  // entry on its own line, neither a busy line nor an open record. Other
  // lines of its frame may have entries by then.
  // A repair pass that stage C cannot finish is retried, never let through
  a_repair_pass_finishes :
  assert property (@(posedge clk) disable iff (!rst_n) repair_go |-> repair_done);

  a_queue_clear_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      e_valid && e_go && !e_fix && (e_kind == EOP_EXTRACT || e_kind == EOP_EXCHANGE) && !e_own_ports
      |-> trk_on_e_line == '0);

  c_queue_lane_e_passes :
  cover property (@(posedge clk) disable iff (!rst_n) (queue_le_take & taken_past_other) != '0);

  c_two_engine_picks :
  cover property (@(posedge clk) disable iff (!rst_n) queue_le_take != '0 && queue_ld_take != '0);

  c_two_pushes :
  cover property (@(posedge clk) disable iff (!rst_n) queue_push != '0 && queue_push2 != '0);

endmodule

bind zl2_tagdir zl2_tagdir_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES),
    .SLOT_W(SLOT_W)
) u_tagdir_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bank_id(bank_id),
    .slot_take(slot_take),
    .trk_op_take(trk_op_take),
    .fill_op_take(fill_op_take),
    .slot_index(slot_index),
    .res_slot_valid(res_slot_valid),
    .res_slot_index(res_slot_index),
    .rsp_push_valid(rsp_push_valid),
    .rsp_push_ready(rsp_push_ready),
    .fwd_push_valid(fwd_push_valid),
    .fwd_push_ready(fwd_push_ready),
    .dat_push_valid(dat_push_valid),
    .dat_count(dat_count),
    .ev_alloc_valid(ev_alloc_valid),
    .ev_alloc_maint(ev_alloc_maint),
    .maint_keep(maint_waiting || u_pipe.ev_keep_reg),
    .maint_kept(maint_kept),
    .maint_pass(u_pipe.maint_pass),
    .stage_a_open(u_pipe.u_sched.pick_open && u_pipe.u_sched.dat_room),
    .ev_alloc_index(ev_alloc_index),
    .ev_busy(ev_busy),
    .ev_alloc_poison(ev_alloc_poison),
    .ev_alloc_addr_valid(ev_alloc_addr_valid),
    .ev_poison_valid(ev_poison_valid),
    .ev_poison_ready(ev_poison_ready),
    .ev_poison_addr(ev_poison_addr),
    .trk_cmd_valid(trk_cmd_valid),
    .trk_cmd_index(trk_cmd_index),
    .trk_cmd_state(trk_cmd_state),
    .trk_cmd_store(trk_cmd_store),
    .trk_busy(trk_busy),
    .trk_reserved(trk_reserved),
    .eop_valid(eop_valid),
    .eop_ready(eop_ready),
    .eop_rsp_valid(eop_rsp_valid),
    .eop2_valid(eop2_valid),
    .eop2_ready(eop2_ready),
    .eop2_rsp_valid(eop2_rsp_valid),
    .eop2_rsp_kind(eop2_rsp_kind),
    .quarantined(quarantined),
    .tag_wr_valid(tag_wr_valid),
    .wbuf_write_placed((|u_array.wr_hit) || u_array.wr_placed),
    .m_snp_valid(m_snp_valid),
    .m_snp_ready(m_snp_ready),
    .m_snp_flit(m_snp_flit),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_flit(m_req_flit),
    .m_home_valid(m_home_valid),
    .m_home_ready(m_home_ready),
    .m_home_flit(m_home_flit),
    .m_acc_valid(m_acc_valid),
    .res_slot_free(res_slot_valid && res_slot_action == 3'd0),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_flit(m_rsp_flit),
    .m_dat_valid(m_dat_valid),
    .m_dat_ready(m_dat_ready),
    .m_dat_flit(m_dat_flit),
    .lk_valid(lk_valid),
    .lk_rsp_valid(lk_rsp_valid),
    .rd_rsp_valid(rd_rsp_valid),
    .rd_valid(rd_valid),
    .wr_valid(wr_valid),
    .rd_set(rd_set),
    .wr_set(wr_set),
    .le_rd_valid(le_rd_valid),
    .le_wr_valid(le_wr_valid),
    .le_rd_set(le_rd_set),
    .le_wr_set(le_wr_set),
    .le_wbuf_write_placed((|u_array.le_wr_hit) || u_array.le_wr_placed),
    .le_tag_wr_staged(tag_le_wr_valid),
    .tag_rd_valid(tag_rd_valid),
    .tag_rd_set(tag_rd_set),
    .tag_le_rd_valid(tag_le_rd_valid),
    .tag_le_rd_set(tag_le_rd_set),
    .d_tag_wr_valid(tag_wr_valid),
    .d_tag_wr_set(tag_wr_set),
    .le_tag_wr_valid(tag_le_wr_valid),
    .le_tag_wr_set(tag_le_wr_set),
    .demand_fill_victim(u_pipe.ev_alloc_valid && !u_pipe.le_ev_valid && u_pipe.c_kind_reg == 3'd1),
    .lane_e_held(u_pipe.eng_held_ways),
    .demand_victim_way(u_pipe.victim_way),
    .le_ev_count(4'(u_pipe.u_engine.u_lane.ev_count)),
    .le_err_valid(u_pipe.le_err_valid),
    .le_err_take(u_pipe.le_err_take),
    .le_err_addr(u_pipe.le_err_addr),
    .replay_answer(u_pipe.u_engine.r_f_valid_reg),
    .lane_e_answer(u_pipe.u_engine.u_answer.f_valid_reg),
    .demand_held_by_e(u_pipe.u_sched.demand_held_by_e),
    .le_b_valid(u_pipe.le_b_valid),
    .ld_b_valid(u_pipe.ld_b_valid),
    .ld_take(u_pipe.ld_take),
    .demand_offered(u_pipe.u_sched.demand_offered),
    .demand_pick(u_pipe.u_sched.a_valid),
    .demand_trk((u_pipe.go && u_pipe.dec_trk) || u_pipe.trk_replay),
    .le_trk_valid(u_pipe.le_trk_valid),
    .ld_trk_valid(u_pipe.ld_trk_valid),
    .demand_ev(u_pipe.go && u_pipe.dec_victim),
    .le_ev_valid(u_pipe.le_ev_valid),
    .ld_ev_valid(u_pipe.ld_ev_valid),
    .demand_tag_wr(u_pipe.c_wr_valid),
    .ld_tag_wr(u_pipe.ld_tag_wr_valid),
    .demand_data_wr(u_pipe.read_wr_valid),
    .ld_data_wr(u_pipe.ld_wr_valid),
    .demand_ev_data(u_pipe.read_ev_valid),
    .le_ev_data(u_pipe.le_ev_data_valid),
    .ld_ev_data(u_pipe.ld_ev_data_valid),
    .hold_count(4'(u_pipe.u_engine.u_lane.hold_count)),
    .hold_pushes(3'(u_pipe.u_engine.u_lane.err_push_f) + 3'(u_pipe.u_engine.u_lane.err_push_c)
        + 3'(u_pipe.u_engine.u_lane.err_push_install)),
    .hold_take(u_pipe.u_engine.u_lane.err_take),
    .i_valid(u_pipe.u_engine.u_install.c_valid_reg),
    .i_word(u_pipe.u_engine.u_install.u_lane.c_word),
    .i_entry_write(u_pipe.u_engine.u_install.dec_entry_write),
    .i_entry_way(u_pipe.u_engine.u_install.dec_entry_way),
    .i_entry(u_pipe.u_engine.u_install.dec_entry),
    .i_retry(u_pipe.u_engine.u_install.c_retry),
    .fix_backlog_push(u_pipe.u_engine.u_answer.backlog_push),
    .fix_backlog_full(u_pipe.u_engine.u_answer.backlog_valid_reg[3] && !u_pipe.u_engine.u_answer.head_from_backlog),
    .d_valid(u_pipe.c_valid_reg),
    .d_kind(u_pipe.c_kind_reg),
    .repair_go(u_pipe.c_valid_reg && u_pipe.c_kind_reg == 3'd5 && u_pipe.go),
    .repair_done(u_pipe.dec_ecc_done),
    .d_op(u_pipe.c_op_reg),
    .d_core(u_pipe.c_core_reg),
    .d_word(u_pipe.c_word),
    .d_entry_write(u_pipe.dec_entry_write),
    .d_entry_way(u_pipe.dec_entry_way),
    .d_entry(u_pipe.dec_entry),
    .d_grant(u_pipe.dec_grant),
    .d_respond_data(u_pipe.dec_respond_data),
    .d_trk(u_pipe.dec_trk),
    .d_rsp(u_pipe.dec_rsp),
    .d_err(u_pipe.dec_err),
    .d_victim(u_pipe.dec_victim),
    .d_snoop_mask(u_pipe.dec_snoop_mask),
    .d_snoop_down(u_pipe.dec_snoop_down),
    .d_maint_copy(u_pipe.dec_maint_copy),
    .d_victim_entry(u_pipe.victim_entry),
    .d_line_entry(u_pipe.line_entry),
    .d_ecc_reader(u_pipe.ecc_reader),
    .e_valid(u_pipe.u_engine.c_valid_reg),
    .e_word(u_pipe.u_engine.u_lane.c_word),
    .e_entry_write(u_pipe.u_engine.dec_entry_write),
    .e_entry_way(u_pipe.u_engine.dec_entry_way),
    .e_entry(u_pipe.u_engine.dec_entry),
    .e_retry(u_pipe.u_engine.dec_retry),
    .e_read(u_pipe.u_engine.dec_read),
    .e_sharers(u_pipe.u_engine.dec_sharers),
    .e_owner(u_pipe.u_engine.dec_owner),
    .e_victim(u_pipe.u_engine.dec_victim),
    .e_ev_sharers(u_pipe.u_engine.dec_ev_sharers),
    .e_hit_entry(u_pipe.u_engine.hit_entry),
    .eop_kind(eop_kind),
    .eop_set(eop_set),
    .queue_push(u_pipe.u_engine.push1_sel),
    .queue_push2(u_pipe.u_engine.push2_sel),
    .eop2_set(eop2_set),
    .queue_le_take({ENGINE_QUEUE{u_pipe.u_engine.op_take}} & u_pipe.u_engine.le_sel),
    .queue_ld_take({ENGINE_QUEUE{u_pipe.ld_take}} & u_pipe.u_engine.ld_sel),
    .queue_replay_take({ENGINE_QUEUE{u_pipe.eng_take}} & u_pipe.u_engine.replay_sel),
    .queue_held(u_pipe.u_engine.entry_held),
    .e_go(u_pipe.u_engine.c_go),
    .e_fix(u_pipe.u_engine.c_fix_reg),
    .e_kind(u_pipe.u_engine.c_kind_reg),
    .e_own_ports(u_pipe.u_engine.own_ports),
    .e_set(u_pipe.u_engine.c_set),
    .e_tag(u_pipe.u_engine.c_tag),
    .e_trk_valid(u_pipe.u_engine.le_trk_valid),
    .trk_cmd_set(trk_cmd_set),
    .trk_cmd_tag(trk_cmd_tag),
    .trk_state(u_tracker.state_reg),
    .trk_set(u_tracker.set_reg),
    .trk_tag(u_tracker.tag_reg),
    .store_state(u_tracker.store_state_reg),
    .store_set(u_tracker.store_set_reg),
    .store_tag(u_tracker.store_tag_reg),
    .park_valid(u_pipe.park_valid),
    .park_decided(u_pipe.go && u_pipe.dec_park)
);
