// Stage C lookups of lane E, the line mover's issue lane. We take the set
// word read for lane E, forward the stage C tag write of either lane into it
// when the set matches, decode the ways with our own victim logic and build
// the set word that lane E writes back. The lane-E error events wait here for
// a free cycle of the bank's error port, and the lane's eviction entries are
// counted against its quota.
module zl2_tagdir_lane #(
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
    b_set,
    rd_word,
    d_wr_valid,
    d_wr_set,
    d_wr_word,
    c_valid,
    c_set,
    c_tag,
    lock_valid,
    lock_frame,
    quarantine,
    held_sets,
    busy_ways,
    reserved_ways,
    entry_write,
    entry_way,
    entry,
    touch,
    commit,
    way_valid,
    hit,
    hit_way,
    hit_entry,
    victim_found,
    victim_way,
    victim_entry,
    victim_needs_evict,
    victim_stuck,
    set_quarantined,
    parity_error,
    wr_valid,
    wr_set,
    wr_word,
    ev_alloc_valid,
    ev_alloc_index,
    ev_busy,
    ev_quota_full,
    err_push_c,
    err_addr_c,
    err_push_f,
    err_addr_f,
    err_push_install,
    err_addr_install,
    err_room,
    err_valid,
    err_cause,
    err_addr,
    err_take
);

  `include "zl2_defs.vh"

  localparam EV_W = $clog2(EVICT_ENTRIES);
  localparam PLRU_LSB = WAYS * TAG_ENTRY_W;
  localparam PLRU_W = 15;
  localparam HOLD_W = $clog2(LANE_E_HOLD + 1);
  localparam [3:0] CAUSE_ECC = 4'd0;
  localparam [3:0] CAUSE_PARITY = 4'd1;
  localparam EVENT_W = 4 + LINE_ADDR_W;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  // Stage B
  input b_valid;
  input [SET_W-1:0] b_set;
  input [SET_WORD_W-1:0] rd_word;
  input d_wr_valid;
  input [SET_W-1:0] d_wr_set;
  input [SET_WORD_W-1:0] d_wr_word;
  // Stage C
  input c_valid;
  input [SET_W-1:0] c_set;
  input [TAG_W-1:0] c_tag;
  input [1:0] lock_valid;
  input [2*CPN_W-1:0] lock_frame;
  input [SETS-1:0] quarantine;
  input [REMAP_SETS-1:0] held_sets;
  input [WAYS-1:0] busy_ways;
  input [WAYS-1:0] reserved_ways;
  input entry_write;
  input [WAY_W-1:0] entry_way;
  input [TAG_ENTRY_W-1:0] entry;
  input touch;
  input commit;
  output [WAYS-1:0] way_valid;
  output hit;
  output [WAY_W-1:0] hit_way;
  output [TAG_ENTRY_W-1:0] hit_entry;
  output victim_found;
  output [WAY_W-1:0] victim_way;
  output [TAG_ENTRY_W-1:0] victim_entry;
  output victim_needs_evict;
  output victim_stuck;
  output set_quarantined;
  output parity_error;
  output wr_valid;
  output [SET_W-1:0] wr_set;
  output [SET_WORD_W-1:0] wr_word;
  // Eviction quota
  input ev_alloc_valid;
  input [EV_W-1:0] ev_alloc_index;
  input [EVICT_ENTRIES-1:0] ev_busy;
  output ev_quota_full;
  // Error events
  input err_push_c;
  input [LINE_ADDR_W-1:0] err_addr_c;
  input err_push_f;
  input [LINE_ADDR_W-1:0] err_addr_f;
  input err_push_install;
  input [LINE_ADDR_W-1:0] err_addr_install;
  output err_room;
  output err_valid;
  output [3:0] err_cause;
  output [LINE_ADDR_W-1:0] err_addr;
  input err_take;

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

  // Set word at C. The stage C writes of both lanes came after this set was
  // read, so the one in the same set is forwarded. The two writes of a cycle
  // are never in one set.
  reg [SET_WORD_W-1:0] c_word_reg;
  reg [SET_WORD_W-1:0] fwd_word_reg;
  wire [SET_WORD_W-1:0] c_word;
  reg [1:0] lock_match_reg;
  reg [TAG_W-1:0] lock_tag_reg[0:1];

  wire own_hit_b = wr_valid && wr_set == b_set;
  wire d_hit_b = d_wr_valid && d_wr_set == b_set;

  // The lock frames are compared at B and carried as a bit per frame
  wire [1:0] lock_match_b;
  wire [LINE_ADDR_W-1:0] b_index_addr = {
    {(LINE_ADDR_W - LINE_IN_PAGE_W) {1'b0}}, b_set[LINE_IN_PAGE_W-1:0]
  };
  genvar f;
  generate
    for (f = 0; f < 2; f = f + 1) begin : g_lock
      wire [CPN_W-1:0] frame = lock_frame[f*CPN_W+:CPN_W];
      assign lock_match_b[f] = lock_valid[f] && frame[BANK_W-1:0] == bank_id && set_of(
          b_index_addr, frame
      ) == b_set;

      always @(posedge clk) begin
        lock_tag_reg[f] <= tag_of(frame);
      end
    end
  endgenerate

  always @(posedge clk) begin
    fwd_word_reg <= own_hit_b ? wr_word : d_wr_word;
    c_word_reg <= rd_word;
    lock_match_reg <= lock_match_b;
  end

  // The forward select is registered once per way and once for the
  // pseudo-LRU bits, as in zl2_tagdir_pipe, because one flop needs a deep
  // buffer tree to reach the whole set word. The keep attribute stops
  // synthesis from merging the copies.
  wire fwd_valid = b_valid && (own_hit_b || d_hit_b);

  genvar word_part;
  generate
    for (word_part = 0; word_part <= WAYS; word_part = word_part + 1) begin : g_word_select
      localparam PART_LSB = word_part * TAG_ENTRY_W;
      localparam PART_W = (word_part == WAYS) ? SET_WORD_W - PLRU_LSB : TAG_ENTRY_W;
      reg fwd_valid_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) begin
          fwd_valid_reg <= 1'b0;
        end else begin
          fwd_valid_reg <= fwd_valid;
        end
      end

      assign c_word[PART_LSB+:PART_W] = fwd_valid_reg ? fwd_word_reg[PART_LSB+:PART_W]
          : c_word_reg[PART_LSB+:PART_W];
    end
  endgenerate

  // Lines of a locked frame are never victims
  reg [WAYS-1:0] locked_ways;

  always @(*) begin : locked_lines
    integer k;
    integer w;
    locked_ways = {WAYS{1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      if (lock_match_reg[k]) begin
        for (w = 0; w < WAYS; w = w + 1) begin
          if (c_word[w*TAG_ENTRY_W] && c_word[w*TAG_ENTRY_W+E_TAG_LSB+:TAG_W] == lock_tag_reg[k]) begin
            locked_ways[w] = 1'b1;
          end
        end
      end
    end
  end

  wire [PLRU_W-1:0] plru_next;
  // verilator lint_off UNUSEDSIGNAL
  wire [WAYS-1:0] hit_select;
  // verilator lint_on UNUSEDSIGNAL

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
      .reserved_ways(reserved_ways | locked_ways),
      .touch_valid(touch),
      .touch_way(entry_way),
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

  assign hit_entry = c_word[hit_way*TAG_ENTRY_W+:TAG_ENTRY_W];
  assign set_quarantined = quarantine[c_set];

  // Set word to write back
  reg [ SET_WORD_W-1:0] new_word;
  reg [TAG_ENTRY_W-1:0] entry_with_parity;

  always @(*) begin
    entry_with_parity = entry;
    entry_with_parity[E_PARITY] = 1'b0;
    entry_with_parity[E_PARITY] = ^entry_with_parity;
    new_word = c_word;
    if (entry_write) begin
      new_word[entry_way*TAG_ENTRY_W+:TAG_ENTRY_W] = entry_with_parity;
    end
    new_word[PLRU_LSB+:PLRU_W] = plru_next;
  end

  assign wr_valid = c_valid && commit && (entry_write || touch);
  assign wr_set   = c_set;
  assign wr_word  = new_word;

  // Eviction entries held by lane E, freed when the buffer's entry is
  reg [EVICT_ENTRIES-1:0] ev_mine_reg;
  reg [EV_W:0] ev_count;

  always @(*) begin : ev_mine_count
    integer i;
    ev_count = {(EV_W + 1) {1'b0}};
    for (i = 0; i < EVICT_ENTRIES; i = i + 1) begin
      ev_count = ev_count + {{EV_W{1'b0}}, ev_mine_reg[i]};
    end
  end

  always @(posedge clk) begin : ev_mine_update
    integer i;
    if (!rst_n) begin
      ev_mine_reg <= {EVICT_ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < EVICT_ENTRIES; i = i + 1) begin
        ev_mine_reg[i] <= (ev_mine_reg[i] && ev_busy[i])
            || (ev_alloc_valid && ev_alloc_index == i[EV_W-1:0]);
      end
    end
  end

  assign ev_quota_full = ev_count >= LANE_E_EV_QUOTA[EV_W:0];

  // Holding register for error events, oldest in entry 0. Up to three events
  // arrive in a cycle: an uncorrectable read at F, a parity error at C and a
  // parity error of an install in lane D at C.
  reg [LANE_E_HOLD-1:0] hold_valid_reg;
  reg [EVENT_W-1:0] hold_event_reg[0:LANE_E_HOLD-1];
  reg [HOLD_W-1:0] hold_count;

  always @(*) begin : hold_count_sum
    integer i;
    hold_count = {HOLD_W{1'b0}};
    for (i = 0; i < LANE_E_HOLD; i = i + 1) begin
      hold_count = hold_count + {{(HOLD_W - 1) {1'b0}}, hold_valid_reg[i]};
    end
  end

  wire [EVENT_W-1:0] event_f = {CAUSE_ECC, err_addr_f};
  wire [EVENT_W-1:0] event_c = {CAUSE_PARITY, err_addr_c};
  wire [EVENT_W-1:0] event_install = {CAUSE_PARITY, err_addr_install};

  always @(posedge clk) begin : hold_update
    integer i;
    reg [LANE_E_HOLD-1:0] valid_next;
    reg [EVENT_W-1:0] event_next[0:LANE_E_HOLD-1];
    reg [HOLD_W-1:0] fill;
    for (i = 0; i < LANE_E_HOLD; i = i + 1) begin
      event_next[i] = hold_event_reg[i];
    end
    valid_next = hold_valid_reg;
    fill = hold_count;
    if (err_take) begin
      for (i = 0; i < LANE_E_HOLD - 1; i = i + 1) begin
        event_next[i] = hold_event_reg[i+1];
      end
      valid_next = {1'b0, hold_valid_reg[LANE_E_HOLD-1:1]};
      fill = hold_count - 1'b1;
    end
    if (err_push_f) begin
      event_next[fill] = event_f;
      valid_next[fill] = 1'b1;
      fill = fill + 1'b1;
    end
    if (err_push_c) begin
      event_next[fill] = event_c;
      valid_next[fill] = 1'b1;
      fill = fill + 1'b1;
    end
    if (err_push_install) begin
      event_next[fill] = event_install;
      valid_next[fill] = 1'b1;
    end
    if (!rst_n) begin
      hold_valid_reg <= {LANE_E_HOLD{1'b0}};
    end else begin
      hold_valid_reg <= valid_next;
    end
    for (i = 0; i < LANE_E_HOLD; i = i + 1) begin
      hold_event_reg[i] <= event_next[i];
    end
  end

  // One entry for every lane-E operation that can be past stage A, and one
  // for every install in lane D at A, B and C
  assign err_room  = hold_count == {HOLD_W{1'b0}};
  assign err_valid = hold_valid_reg[0];
  assign err_cause = hold_event_reg[0][LINE_ADDR_W+:4];
  assign err_addr  = hold_event_reg[0][0+:LINE_ADDR_W];

endmodule
