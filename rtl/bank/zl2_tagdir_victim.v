// Way decode and victim choice of tag stage C. We split the set word into its
// ways, find the hit way and any bad parity, and pick a victim that is valid,
// not poisoned, not busy in the tracker and not reserved for a swap (an
// invalid way first, else the pseudo-LRU choice). A way whose frame falls in
// an inverse set held for a parity error is never a victim. The decision
// block tells us which way it touches.
module zl2_tagdir_victim #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SET_WORD_W = 736
) (
    word,
    set,
    tag,
    held_sets,
    busy_ways,
    reserved_ways,
    touch_valid,
    touch_way,
    way_valid,
    hit,
    hit_way,
    hit_select,
    parity_error,
    victim_found,
    victim_way,
    victim_entry,
    victim_needs_evict,
    victim_stuck,
    plru_next
);

  `include "zl2_defs.vh"

  localparam PLRU_LSB = WAYS * TAG_ENTRY_W;
  localparam PLRU_W = 15;

  input [SET_WORD_W-1:0] word;
  input [SET_W-1:0] set;
  input [TAG_W-1:0] tag;
  input [REMAP_SETS-1:0] held_sets;
  input [WAYS-1:0] busy_ways;
  input [WAYS-1:0] reserved_ways;
  input touch_valid;
  input [WAY_W-1:0] touch_way;
  output [WAYS-1:0] way_valid;
  output hit;
  output [WAY_W-1:0] hit_way;
  output [WAYS-1:0] hit_select;
  output parity_error;
  output victim_found;
  output [WAY_W-1:0] victim_way;
  output [TAG_ENTRY_W-1:0] victim_entry;
  output victim_needs_evict;
  output victim_stuck;
  output [PLRU_W-1:0] plru_next;

  // Way fields
  reg [WAYS-1:0] valid_vec;
  reg [WAYS-1:0] way_hit;
  reg [WAYS-1:0] way_poison;
  reg [WAYS-1:0] way_parity_bad;
  reg [WAYS-1:0] way_held;
  reg [TAG_ENTRY_W-1:0] way_entry[0:WAYS-1];
  // Frame of a way above its bank bits, of which the inverse set uses the lowest
  // verilator lint_off UNUSEDSIGNAL
  reg [TAG_W+SET_W-1:0] way_frame;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin : way_fields
    integer w;
    for (w = 0; w < WAYS; w = w + 1) begin
      way_entry[w] = word[w*TAG_ENTRY_W+:TAG_ENTRY_W];
      valid_vec[w] = way_entry[w][E_VALID];
      way_hit[w] = way_entry[w][E_VALID] && way_entry[w][E_TAG_LSB+:TAG_W] == tag;
      way_poison[w] = way_entry[w][E_VALID] && way_entry[w][E_POISON];
      way_parity_bad[w] = ^way_entry[w];
      way_frame = {way_entry[w][E_TAG_LSB+:TAG_W], set} >> LINE_IN_PAGE_W;
      way_held[w] = held_sets[way_frame[REMAP_SET_W-1:0]];
    end
  end

  reg [WAY_W-1:0] hit_pick;
  reg [WAY_W-1:0] invalid_way;
  always @(*) begin : way_choice
    integer w;
    hit_pick = {WAY_W{1'b0}};
    invalid_way = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (way_hit[w]) begin
        hit_pick = w[WAY_W-1:0];
      end
      if (!valid_vec[w] && !reserved_ways[w]) begin
        invalid_way = w[WAY_W-1:0];
      end
    end
  end

  // hit_way as one bit per way, way 0 when nothing hits. A user that selects
  // a way's entry with it skips the encode and decode of the way number.
  reg [WAYS-1:0] hit_select;
  always @(*) begin : hit_one_hot
    integer w;
    reg lower_hit;
    lower_hit = 1'b0;
    for (w = 0; w < WAYS; w = w + 1) begin
      hit_select[w] = way_hit[w] && !lower_hit;
      lower_hit = lower_hit || way_hit[w];
    end
    hit_select[0] = way_hit[0] || !lower_hit;
  end

  assign way_valid = valid_vec;
  assign hit = |way_hit;
  assign hit_way = hit_pick;
  assign parity_error = |way_parity_bad;

  // Victim choice
  wire [WAYS-1:0] victim_allowed = valid_vec & ~way_poison & ~way_held & ~busy_ways
      & ~reserved_ways;
  wire plru_victim_valid;
  wire [WAY_W-1:0] plru_victim_way;

  zl2_plru16 u_plru (
      .state(word[PLRU_LSB+:PLRU_W]),
      .touch_valid(touch_valid),
      .touch_way(touch_way),
      .state_next(plru_next),
      .allowed(victim_allowed),
      .victim_valid(plru_victim_valid),
      .victim_way(plru_victim_way)
  );

  wire any_invalid = ~&(valid_vec | reserved_ways);
  assign victim_found = any_invalid || plru_victim_valid;
  assign victim_way = any_invalid ? invalid_way : plru_victim_way;
  assign victim_entry = way_entry[victim_way];
  assign victim_needs_evict = !any_invalid;

  // No way can ever be chosen, because none is busy and every one is
  // poisoned or held, so waiting for one would hang the fill
  assign victim_stuck = !victim_found && (valid_vec & busy_ways) == {WAYS{1'b0}};

endmodule
