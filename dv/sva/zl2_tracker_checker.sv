// Assertions for zl2_tracker
module zl2_tracker_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] state[TRACKER_ENTRIES],
    input logic [CPN_W-1:0] cpn[TRACKER_ENTRIES],
    input logic [SET_W-1:0] set[TRACKER_ENTRIES],
    input logic [TAG_W-1:0] tag[TRACKER_ENTRIES],
    input logic [CORE_W-1:0] core[TRACKER_ENTRIES],
    input logic [TXN_W-1:0] txn[TRACKER_ENTRIES],
    input logic [1:0] store_state[TRACKER_ENTRIES],
    input logic [CPN_W-1:0] store_cpn[TRACKER_ENTRIES],
    input logic [SET_W-1:0] store_set[TRACKER_ENTRIES],
    input logic [TAG_W-1:0] store_tag[TRACKER_ENTRIES],
    input logic [CORE_W-1:0] store_core[TRACKER_ENTRIES],
    input logic [TXN_W-1:0] store_txn[TRACKER_ENTRIES],
    input logic [1:0] lock_valid,
    input logic [2*CPN_W-1:0] lock_frame,
    input logic [2*LOCK_RECORDS_W-1:0] lock_records,
    input logic [SET_W-1:0] look_set,
    input logic [TAG_W-1:0] look_tag,
    input logic look_match,
    input logic look_store,
    input logic [3:0] look_index,
    input logic free_valid,
    input logic take_valid,
    input logic [3:0] take_index,
    input logic cmd_valid,
    input logic cmd_store,
    input logic cmd_take,
    input logic [3:0] cmd_index,
    input logic [3:0] cmd_state,
    input logic [SET_W-1:0] cmd_set,
    input logic [TAG_W-1:0] cmd_tag,
    input logic drain,
    input logic [3:0] drain_from,
    input logic [3:0] drain_to
);

  `include "zl2_defs.vh"

  localparam logic [3:0] T_FREE = 4'd0;
  localparam logic [3:0] T_MISS = 4'd1;
  localparam logic [3:0] T_RESV = 4'd9;
  localparam logic [1:0] S_FREE = 2'd0;
  localparam logic [1:0] S_RESV = 2'd1;
  localparam logic [1:0] S_RECORD = 2'd2;
  localparam int N = TRACKER_ENTRIES;

  // Open pending-miss records of each lock frame, counted from the entries
  logic [LOCK_RECORDS_W-1:0] expected[2];

  always_comb begin
    for (int f = 0; f < 2; f++) begin
      expected[f] = '0;
      for (int i = 0; i < N; i++) begin
        if (state[i] == T_MISS && cpn[i] == lock_frame[f*CPN_W+:CPN_W]) begin
          expected[f] = expected[f] + 1'b1;
        end
      end
    end
  end

  // The count is exact in every cycle after the lock frame's first
  a_lock_records_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      $stable(lock_frame) |-> lock_records == {expected[1], expected[0]});

  // Record store: a fresh search of the lookup line, the records it holds,
  // lines held twice and records of a locked frame
  logic fresh_hit;
  logic [3:0] fresh_slot;
  int store_records;
  logic held_twice;
  logic [N-1:0] locked_records;
  logic drainable;

  always_comb begin
    fresh_hit = 1'b0;
    fresh_slot = '0;
    store_records = 0;
    held_twice = 1'b0;
    locked_records = '0;
    drainable = 1'b0;
    for (int k = N - 1; k >= 0; k--) begin
      if (store_state[k] == S_RECORD) begin
        store_records++;
        locked_records[k] = (lock_valid[0] && store_cpn[k] == lock_frame[0+:CPN_W])
            || (lock_valid[1] && store_cpn[k] == lock_frame[CPN_W+:CPN_W]);
        if (!locked_records[k]) begin
          drainable = 1'b1;
        end
        if (store_set[k] == look_set && store_tag[k] == look_tag) begin
          fresh_hit  = 1'b1;
          fresh_slot = k[3:0];
        end
        for (int j = 0; j < N; j++) begin
          if (j != k && store_state[j] == S_RECORD && store_set[j] == store_set[k]
              && store_tag[j] == store_tag[k]) begin
            held_twice = 1'b1;
          end
          if (state[j] != T_FREE && set[j] == store_set[k] && tag[j] == store_tag[k]) begin
            held_twice = 1'b1;
          end
        end
      end
    end
  end

  // A line has one record at most, in the entries or in the store
  a_store_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) !held_twice);

  // The registered search at B finds exactly what a search at C finds
  a_store_search_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_store == fresh_hit && (!fresh_hit || look_index == fresh_slot));

  // The same for the entries, whose hits are registered at B
  logic entry_hit;
  logic [3:0] entry_pick;

  always_comb begin
    entry_hit  = 1'b0;
    entry_pick = '0;
    for (int i = 0; i < N; i++) begin
      if (state[i] != T_FREE && set[i] == look_set && tag[i] == look_tag) begin
        entry_hit  = 1'b1;
        entry_pick = i[3:0];
      end
    end
  end

  a_line_search_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_match == (entry_hit || fresh_hit) && (fresh_hit || !entry_hit || look_index == entry_pick));

  // Only free, reserved and record states reach a slot, never with a take
  a_store_command_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_store
      |-> !cmd_take && (cmd_state == T_FREE || cmd_state == T_RESV || cmd_state == T_MISS));

  // A reservation takes a free slot, so no slot is taken twice
  a_store_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_store && cmd_state == T_RESV |-> store_state[cmd_index] == S_FREE);

  // A record goes into a reserved slot or the slot of the record it closes,
  // and a slot is freed only from a reservation or a closed record
  a_store_write_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_store && cmd_state != T_RESV
      |-> store_state[cmd_index] == S_RESV || (look_store && look_index == cmd_index));

  // The B search takes a record command's line from the lookup port
  a_store_command_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_store && cmd_state == T_MISS |-> cmd_set == look_set && cmd_tag == look_tag);

  // A fill takes its record out of the store into the entry the tracker offered
  a_take_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_take
      |-> look_store && take_valid && cmd_index == take_index
          && cmd_state != T_FREE && cmd_state != T_MISS);

  // The record a take displaces lands in the fill's slot unchanged
  logic [SET_W-1:0] taken_set;
  logic [TAG_W-1:0] taken_tag;
  logic [CORE_W-1:0] taken_core;
  logic [TXN_W-1:0] taken_txn;
  assign taken_set  = set[take_index];
  assign taken_tag  = tag[take_index];
  assign taken_core = core[take_index];
  assign taken_txn  = txn[take_index];

  a_take_trade_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_take && !free_valid
      |=> store_state[$past(look_index)] == S_RECORD
          && store_set[$past(look_index)] == $past(taken_set)
          && store_tag[$past(look_index)] == $past(taken_tag)
          && store_core[$past(look_index)] == $past(taken_core)
          && store_txn[$past(look_index)] == $past(taken_txn));

  a_take_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_take && free_valid |=> store_state[$past(look_index)] == S_FREE);

  // A drain moves a record of an unlocked frame into a free entry,
  // unchanged. Two cycles in a row without a command, with a free entry and
  // such a record, always drain one, so a record stays in the store only
  // while no entry is free or commands meet the drain.
  logic any_free;
  logic drain_now;
  logic [SET_W-1:0] drained_set;
  logic [TAG_W-1:0] drained_tag;
  logic [CORE_W-1:0] drained_core;
  logic [TXN_W-1:0] drained_txn;
  always_comb begin
    any_free = 1'b0;
    for (int i = 0; i < N; i++) begin
      any_free |= state[i] == T_FREE;
    end
  end
  assign drain_now = !cmd_valid && any_free && drainable;
  assign drained_set = store_set[drain_from];
  assign drained_tag = store_tag[drain_from];
  assign drained_core = store_core[drain_from];
  assign drained_txn = store_txn[drain_from];

  a_drain_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain |-> state[drain_to] == T_FREE && store_state[drain_from] == S_RECORD
          && !locked_records[drain_from]);

  a_drain_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain |=> store_state[$past(drain_from)] == S_FREE
          && state[$past(drain_to)] == T_MISS
          && set[$past(drain_to)] == $past(drained_set)
          && tag[$past(drain_to)] == $past(drained_tag)
          && core[$past(drain_to)] == $past(drained_core)
          && txn[$past(drain_to)] == $past(drained_txn));

  a_store_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_now && $past(drain_now) |=> store_records < $past(store_records, 2));

  // A record of a locked frame leaves the store only through a command on
  // its own slot, so moved records take no tracker entry under the lock
  logic [N-1:0] locked_kept;
  logic [N-1:0] record_now;
  always_comb begin
    for (int k = 0; k < N; k++) begin
      locked_kept[k] = locked_records[k]
          && !(cmd_valid && cmd_store && cmd_index == k[3:0])
          && !(cmd_valid && cmd_take && look_index == k[3:0]);
      record_now[k] = store_state[k] == S_RECORD;
    end
  end

  a_store_locked_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> ($past(locked_kept) & ~record_now) == '0);

  c_store_trade :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_take && !free_valid);

endmodule

bind zl2_tracker zl2_tracker_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_tracker_checker (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_reg),
    .cpn(cpn_reg),
    .set(set_reg),
    .tag(tag_reg),
    .core(core_reg),
    .txn(txn_reg),
    .store_state(store_state_reg),
    .store_cpn(store_cpn_reg),
    .store_set(store_set_reg),
    .store_tag(store_tag_reg),
    .store_core(store_core_reg),
    .store_txn(store_txn_reg),
    .lock_valid(lock_valid),
    .lock_frame(lock_frame),
    .lock_records(lock_records),
    .look_set(look_set),
    .look_tag(look_tag),
    .look_match(look_match),
    .look_store(look_store),
    .look_index(look_index),
    .free_valid(free_valid),
    .take_valid(take_valid),
    .take_index(take_index),
    .cmd_valid(cmd_valid),
    .cmd_store(cmd_store),
    .cmd_take(cmd_take),
    .cmd_index(cmd_index),
    .cmd_state(cmd_state),
    .cmd_set(cmd_set),
    .cmd_tag(cmd_tag),
    .drain(drain),
    .drain_from(drain_pick),
    .drain_to(drain_entry)
);
