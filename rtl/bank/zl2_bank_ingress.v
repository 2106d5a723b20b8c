// Credited request slots of a bank. Every sender owns a fixed group of
// slots (CREDITS_AGENT_BANK per agent, CREDITS_BANK_BANK per bank), so a
// request always finds room on arrival. A slot holds its request until the
// pipeline finishes with it or the MSHR takes it, and only then is a CREDIT
// sent back to its sender. One more slot, without a credit, takes the
// maintenance commands that start or run again in this bank. A core request
// to a frame that a swap has locked goes from its slot straight to the
// park buffer, without a pass through the pipeline. Requests to one line go
// to the pipeline in arrival order, each behind the slot ahead of it.
// Requests sent back for want of a tracker entry queue by ticket, and the
// queue releases them in ticket order, each with a promised free entry.
module zl2_bank_ingress #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SLOT_W = 5
) (
    clk,
    rst_n,
    bank_id,
    s_req_valid,
    s_req_flit,
    slot_valid,
    slot_index,
    slot_flit,
    slot_take,
    res_valid,
    res_index,
    res_action,
    res_wait,
    tracker_retire,
    tracker_busy,
    slot_promised,
    tracker_spare,
    evict_release,
    maint_kept,
    maint_waiting,
    m_miss_valid,
    m_miss_ready,
    m_miss_flit,
    m_credit_valid,
    m_credit_ready,
    m_credit_flit,
    s_local_valid,
    s_local_ready,
    s_local_flit,
    lock_valid,
    lock_frame,
    park_room,
    m_park_valid,
    m_park_ready,
    m_park_flit
);

  `include "zl2_defs.vh"

  localparam AGENT_SLOTS = NUM_CLUSTERS * CREDITS_AGENT_BANK;
  localparam RING_SLOTS = AGENT_SLOTS + NUM_BANKS * CREDITS_BANK_BANK;
  localparam LOCAL = RING_SLOTS;
  localparam N = RING_SLOTS + 1;

  input clk;
  input rst_n;
  input [BANK_W-1:0] bank_id;
  // Request-lane flits as they eject
  input [1:0] s_req_valid;
  input [2*CF_W-1:0] s_req_flit;
  // Pipeline
  output slot_valid;
  output [SLOT_W-1:0] slot_index;
  output [CF_W-1:0] slot_flit;
  input slot_take;
  input res_valid;
  input [SLOT_W-1:0] res_index;
  input [2:0] res_action;
  input [3:0] res_wait;
  input [TRACKER_ENTRIES-1:0] tracker_retire;
  input [TRACKER_ENTRIES-1:0] tracker_busy;
  output [N-1:0] slot_promised;
  output tracker_spare;
  input [EVICT_ENTRIES-1:0] evict_release;
  input maint_kept;
  output maint_waiting;
  // MSHR
  output m_miss_valid;
  input m_miss_ready;
  output [CF_W-1:0] m_miss_flit;
  // Credit returns
  output m_credit_valid;
  input m_credit_ready;
  output [CF_W-1:0] m_credit_flit;
  // Maintenance command of this bank
  input s_local_valid;
  output s_local_ready;
  input [CF_W-1:0] s_local_flit;
  // Frame locks of the line mover and its park buffer
  input [1:0] lock_valid;
  input [2*CPN_W-1:0] lock_frame;
  input park_room;
  output m_park_valid;
  input m_park_ready;
  output [CF_W-1:0] m_park_flit;

  localparam [2:0] S_FREE = 3'd0;
  localparam [2:0] S_READY = 3'd1;
  localparam [2:0] S_PIPE = 3'd2;
  localparam [2:0] S_WAIT_LINE = 3'd3;
  localparam [2:0] S_WAIT_ANY = 3'd4;
  localparam [2:0] S_WAIT_EVICT = 3'd5;
  localparam [2:0] S_MISS = 3'd6;
  localparam [2:0] S_OWED = 3'd7;

  localparam [2:0] A_FREE = 3'd0;
  localparam [2:0] A_READY = 3'd1;
  localparam [2:0] A_WAIT_LINE = 3'd2;
  localparam [2:0] A_WAIT_ANY = 3'd3;
  localparam [2:0] A_WAIT_EVICT = 3'd4;

  wire [STOP_W-1:0] own_bank_wide = widen_bank(bank_id);
  wire [EP_W-1:0] own_ep = bank_ep(own_bank_wide);

  reg [2:0] state_reg[0:N-1];
  reg [CF_W-1:0] flit_reg[0:N-1];
  reg [3:0] wait_reg[0:N-1];


  // Sender of each slot
  function automatic [EP_W-1:0] slot_sender;
    input integer slot;
    // verilator lint_off UNUSEDSIGNAL
    integer owner;
    // verilator lint_on UNUSEDSIGNAL
    begin
      if (slot < AGENT_SLOTS) begin
        owner = slot / CREDITS_AGENT_BANK;
        slot_sender = agent_ep(owner[STOP_W-1:0]);
      end else begin
        owner = (slot - AGENT_SLOTS) / CREDITS_BANK_BANK;
        slot_sender = bank_ep(owner[STOP_W-1:0]);
      end
    end
  endfunction

  wire [EP_W-1:0] sender_ep[0:N-1];

  genvar g;
  generate
    for (g = 0; g < RING_SLOTS; g = g + 1) begin : g_sender
      assign sender_ep[g] = slot_sender(g);
    end
  endgenerate

  // The local slot never owes a credit
  assign sender_ep[LOCAL] = own_ep;

  // Slot group of an incoming flit, one bit per slot
  reg [N-1:0] group_mask[0:1];
  reg [N-1:0] free_vec;
  reg [N-1:0] claim[0:1];
  reg [N-1:0] claimed;
  reg [1:0] placed;

  always @(*) begin : claim_slots
    integer i;
    integer p;
    for (i = 0; i < N; i = i + 1) begin
      free_vec[i] = state_reg[i] == S_FREE;
    end
    claimed = {N{1'b0}};
    for (p = 0; p < 2; p = p + 1) begin
      claim[p] = {N{1'b0}};
      placed[p] = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        group_mask[p][i] = s_req_flit[p*CF_W+CF_SRC_LSB+:EP_W] == sender_ep[i];
        if (s_req_valid[p] && group_mask[p][i] && free_vec[i] && !claimed[i] && !placed[p]
            && i < RING_SLOTS) begin
          claim[p][i] = 1'b1;
          placed[p] = 1'b1;
        end
      end
      claimed = claimed | claim[p];
    end
  end

  // Local slot
  assign s_local_ready = state_reg[LOCAL] == S_FREE;
  wire local_claim = s_local_valid && s_local_ready;

  // Line order. A request joins behind the last held request of its line,
  // and requests placed together are ordered port 0, port 1, local slot.
  reg [N-1:0] held_vec;
  reg [N-1:0] ahead_valid_reg;
  reg [SLOT_W-1:0] ahead_reg[0:N-1];
  reg [N-1:0] last_reg;

  wire [LINE_ADDR_W-1:0] arrival_line[0:2];
  assign arrival_line[0] = s_req_flit[0*CF_W+CF_ADDR_LSB+:LINE_ADDR_W];
  assign arrival_line[1] = s_req_flit[1*CF_W+CF_ADDR_LSB+:LINE_ADDR_W];
  assign arrival_line[2] = s_local_flit[CF_ADDR_LSB+:LINE_ADDR_W];

  reg [2:0] joins;
  reg [N-1:0] line_match[0:2];
  reg [2:0] line_hit;
  reg [SLOT_W-1:0] line_hit_index[0:2];
  reg [SLOT_W-1:0] join_index[0:2];
  reg [2:0] arrival_ahead;
  reg [SLOT_W-1:0] arrival_ahead_index[0:2];
  reg [2:0] join_last;
  reg [N-1:0] last_taken;

  always @(*) begin : line_order
    integer i;
    integer p;
    integer q;
    for (i = 0; i < N; i = i + 1) begin
      held_vec[i] = state_reg[i] != S_FREE && state_reg[i] != S_OWED && state_reg[i] != S_MISS;
    end
    for (p = 0; p < 2; p = p + 1) begin
      joins[p] = placed[p] && s_req_flit[p*CF_W+CF_OP_LSB+:OP_W] != OP_MISS
          && s_req_flit[p*CF_W+CF_OP_LSB+:OP_W] != OP_MERGE;
      join_index[p] = {SLOT_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (claim[p][i]) begin
          join_index[p] = i[SLOT_W-1:0];
        end
      end
    end
    joins[2] = local_claim;
    join_index[2] = LOCAL[SLOT_W-1:0];

    last_taken = {N{1'b0}};
    for (p = 0; p < 3; p = p + 1) begin
      line_hit[p] = 1'b0;
      line_hit_index[p] = {SLOT_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        line_match[p][i] = last_reg[i] && held_vec[i]
            && flit_reg[i][CF_ADDR_LSB+:LINE_ADDR_W] == arrival_line[p];
        if (line_match[p][i]) begin
          line_hit[p] = 1'b1;
          line_hit_index[p] = i[SLOT_W-1:0];
        end
      end
      if (joins[p]) begin
        last_taken = last_taken | line_match[p];
      end

      // A request placed earlier in this cycle comes last in its line
      arrival_ahead[p] = line_hit[p];
      arrival_ahead_index[p] = line_hit_index[p];
      for (q = 0; q < p; q = q + 1) begin
        if (joins[q] && arrival_line[q] == arrival_line[p]) begin
          arrival_ahead[p] = 1'b1;
          arrival_ahead_index[p] = join_index[q];
        end
      end
    end

    for (p = 0; p < 3; p = p + 1) begin
      join_last[p] = joins[p];
      for (q = p + 1; q < 3; q = q + 1) begin
        if (joins[q] && arrival_line[q] == arrival_line[p]) begin
          join_last[p] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : line_links
    integer i;
    integer p;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        ahead_valid_reg[i] <= 1'b0;
        ahead_reg[i] <= {SLOT_W{1'b0}};
        last_reg[i] <= 1'b0;
      end else begin
        ahead_valid_reg[i] <= ahead_valid_reg[i] && held_vec[ahead_reg[i]];
        last_reg[i] <= last_reg[i] && held_vec[i] && !last_taken[i];
        for (p = 0; p < 3; p = p + 1) begin
          if (joins[p] && join_index[p] == i[SLOT_W-1:0]) begin
            ahead_valid_reg[i] <= arrival_ahead[p];
            ahead_reg[i] <= arrival_ahead_index[p];
            last_reg[i] <= join_last[p];
          end
        end
      end
    end
  end

  // Core requests to a locked frame. The compare is registered, so a slot
  // qualifies only from its second ready cycle, once the compare has seen
  // its flit.
  reg [N-1:0] lock_hit_reg;
  reg [N-1:0] was_ready_reg;
  reg [N-1:0] park_vec;

  always @(posedge clk) begin : lock_compare
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        lock_hit_reg[i]  <= 1'b0;
        was_ready_reg[i] <= 1'b0;
      end else begin
        lock_hit_reg[i] <= i < RING_SLOTS
            && flit_reg[i][CF_OP_LSB+:OP_W] <= OP_WRITEBACK
            && ((lock_valid[0] && flit_reg[i][CF_CPN_LSB+:CPN_W] == lock_frame[0+:CPN_W])
                || (lock_valid[1] && flit_reg[i][CF_CPN_LSB+:CPN_W] == lock_frame[CPN_W+:CPN_W]));
        was_ready_reg[i] <= state_reg[i] == S_READY;
      end
    end
  end

  // Pipeline results come late from the stage C decision, so they are
  // registered and act one cycle later. A wake-up seen in the result's own
  // cycle is kept with it, so that no retire or release is missed.
  reg res_valid_reg;
  reg [SLOT_W-1:0] res_index_reg;
  reg [2:0] res_action_reg;
  reg [3:0] res_wait_reg;
  reg res_woken_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= res_valid;
    end
    res_index_reg <= res_index;
    res_action_reg <= res_action;
    res_wait_reg <= res_wait;
    res_woken_reg <= res_action == A_WAIT_LINE ? tracker_retire[res_wait]
        : res_action == A_WAIT_ANY ? |tracker_retire : evict_release[res_wait[2:0]];
  end

  // A maintenance command sent back for a full eviction buffer, forward
  // queue or park buffer stays out of the pick for up to BACKOFF cycles, or
  // until a tracker entry retires or an eviction entry frees, so that it
  // never takes every free pipeline slot while it cannot proceed.
  localparam BACKOFF_W = 4;
  localparam [BACKOFF_W-1:0] BACKOFF = {BACKOFF_W{1'b1}};
  reg [BACKOFF_W-1:0] backoff_reg;
  wire local_refused = res_valid_reg && res_index_reg == LOCAL[SLOT_W-1:0] && res_action_reg == A_READY;

  always @(posedge clk) begin
    if (!rst_n) begin
      backoff_reg <= {BACKOFF_W{1'b0}};
    end else if (local_refused) begin
      backoff_reg <= BACKOFF;
    end else if (|tracker_retire || |evict_release) begin
      backoff_reg <= {BACKOFF_W{1'b0}};
    end else if (backoff_reg != {BACKOFF_W{1'b0}}) begin
      backoff_reg <= backoff_reg - {{(BACKOFF_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Tracker queue. While free entries outnumber the promises made, the
  // queue releases as many members as there are unpromised entries, in
  // ticket order, and promises each an entry. A slot request without a
  // promise may take an unpromised entry, even one promised in the same
  // cycle, so the member that then finds none is marked refused. While any
  // member is refused, nothing is released and no request without a
  // promise takes an entry.
  localparam TICKET_W = SLOT_W + 1;
  localparam COUNT_W = $clog2(TRACKER_ENTRIES + 1);
  reg [TICKET_W-1:0] ticket_next_reg;
  reg [TICKET_W-1:0] ticket_release_reg;
  reg [TICKET_W-1:0] ticket_reg[0:N-1];
  reg [N-1:0] queued_reg;
  reg [N-1:0] promised_reg;
  reg [N-1:0] refused_reg;
  reg [COUNT_W-1:0] promise_count_reg;
  reg [COUNT_W-1:0] free_count;
  reg [N-1:0] release_vec;
  wire park_fire;
  reg [SLOT_W-1:0] park_pick;

  always @(*) begin : free_entries
    integer k;
    free_count = {COUNT_W{1'b0}};
    for (k = 0; k < TRACKER_ENTRIES; k = k + 1) begin
      free_count = free_count + {{(COUNT_W - 1) {1'b0}}, !tracker_busy[k]};
    end
  end

  wire refused_any = |refused_reg;
  wire unpromised_free = free_count > promise_count_reg;
  wire [COUNT_W-1:0] unpromised_count = free_count - promise_count_reg;
  wire [TICKET_W-1:0] unpromised_wide = {{(TICKET_W - COUNT_W) {1'b0}}, unpromised_count};
  wire [TICKET_W-1:0] waiting_count = ticket_next_reg - ticket_release_reg;
  wire [TICKET_W-1:0] release_count = refused_any || !unpromised_free ? {TICKET_W{1'b0}}
      : waiting_count < unpromised_wide ? waiting_count : unpromised_wide;

  always @(*) begin : release_members
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      release_vec[i] = queued_reg[i] && !promised_reg[i]
          && ticket_reg[i] - ticket_release_reg < release_count;
    end
  end

  // Only a released member can reach stage C or park, so every member that
  // leaves gives its promise back
  wire res_queued = queued_reg[res_index_reg];
  wire queue_join = res_valid_reg && res_action_reg == A_WAIT_ANY && !res_queued;
  wire res_refused = res_valid_reg && res_action_reg == A_WAIT_ANY && res_queued;
  wire res_leaves = res_valid_reg && res_queued && res_action_reg != A_WAIT_ANY;
  wire park_leaves = park_fire && queued_reg[park_pick];

  assign tracker_spare = unpromised_free && !refused_any;
  assign slot_promised = promised_reg;

  always @(posedge clk) begin : tickets
    integer i;
    if (!rst_n) begin
      ticket_next_reg <= {TICKET_W{1'b0}};
      ticket_release_reg <= {TICKET_W{1'b0}};
      promise_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (queue_join) begin
        ticket_next_reg <= ticket_next_reg + {{(TICKET_W - 1) {1'b0}}, 1'b1};
      end
      ticket_release_reg <= ticket_release_reg + release_count;
      promise_count_reg <= promise_count_reg + release_count[COUNT_W-1:0]
          - {{(COUNT_W - 1) {1'b0}}, res_leaves} - {{(COUNT_W - 1) {1'b0}}, park_leaves};
    end
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        queued_reg[i]   <= 1'b0;
        promised_reg[i] <= 1'b0;
        refused_reg[i]  <= 1'b0;
        ticket_reg[i]   <= {TICKET_W{1'b0}};
      end else begin
        if (queue_join && res_index_reg == i[SLOT_W-1:0]) begin
          queued_reg[i] <= 1'b1;
          ticket_reg[i] <= ticket_next_reg;
        end
        if (release_vec[i]) begin
          promised_reg[i] <= 1'b1;
        end
        if (res_refused && res_index_reg == i[SLOT_W-1:0]) begin
          refused_reg[i] <= 1'b1;
        end
        if ((res_leaves && res_index_reg == i[SLOT_W-1:0])
            || (park_leaves && park_pick == i[SLOT_W-1:0])) begin
          queued_reg[i]   <= 1'b0;
          promised_reg[i] <= 1'b0;
          refused_reg[i]  <= 1'b0;
        end
      end
    end
  end

  // Pipeline pick. A slot that can park is kept from the pipeline while
  // the park buffer has room, and the slot already offered stays out.
  reg offer_valid_reg;
  reg [N-1:0] offer_slot_reg;
  reg [SLOT_W-1:0] offer_index_reg;
  reg [CF_W-1:0] offer_flit_reg;
  reg [N-1:0] ready_vec;

  reg [N-1:0] maint_vec;

  always @(*) begin : ready_slots
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      maint_vec[i] = flit_reg[i][CF_OP_LSB+:OP_W] == OP_MAINT;
      park_vec[i] = state_reg[i] == S_READY && was_ready_reg[i] && lock_hit_reg[i]
          && !ahead_valid_reg[i];
      ready_vec[i] = state_reg[i] == S_READY && !(park_vec[i] && park_room)
          && !(i == LOCAL && backoff_reg != {BACKOFF_W{1'b0}} && !maint_kept) && !offer_slot_reg[i]
          && !ahead_valid_reg[i];
    end
  end

  // A maintenance command held in a slot, for the eviction entry kept for it
  reg maint_waiting_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_waiting_reg <= 1'b0;
    end else begin
      maint_waiting_reg <= (held_vec & maint_vec) != {N{1'b0}};
    end
  end

  assign maint_waiting = maint_waiting_reg;

  // Park pick. The offered slot stays with the pipeline, whose stage C parks
  // it if its frame has locked since it was picked.
  wire [N-1:0] park_request = park_vec & ~offer_slot_reg;
  wire [N-1:0] park_grant;
  assign park_fire = m_park_valid && m_park_ready;

  zl2_rr_arb #(
      .N(N)
  ) u_park_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(park_request),
      .accept(park_fire),
      .grant(park_grant)
  );

  always @(*) begin : park_index
    integer i;
    park_pick = {SLOT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (park_grant[i]) begin
        park_pick = i[SLOT_W-1:0];
      end
    end
  end

  assign m_park_valid = |park_request && park_room;
  assign m_park_flit  = flit_reg[park_pick];

  // The slot offered to the scheduler is picked a cycle ahead into the
  // offer registers, so the round-robin pick and the flit select end at a
  // flop. A request that arrives while nothing else waits is offered
  // straight from the port, so an idle bank adds no cycle.
  wire [N-1:0] turn_vec;
  wire offer_open = !offer_valid_reg || slot_take;
  wire pick_load = offer_open && |ready_vec;

  // A maintenance command with an eviction entry kept for it skips its
  // backoff and goes ahead of the other slots. It leaves the round-robin
  // pointer where it was, so that it does not put a released member of the
  // tracker queue back behind slots already served.
  wire [N-1:0] maint_ready = ready_vec & maint_vec;
  wire maint_first = maint_kept && |maint_ready;
  wire [N-1:0] pick_vec = maint_first ? maint_ready & (~maint_ready + 1'b1) : turn_vec;

  // Round-robin pick, promised members first. Both candidates are found
  // against the one pointer and chosen last, which keeps the priority
  // test off the front of the pick.
  reg [N-1:0] turn_mask_reg;
  wire [N-1:0] promised_ready = ready_vec & promised_reg;
  wire [N-1:0] promised_masked = promised_ready & turn_mask_reg;
  wire [N-1:0] ready_masked = ready_vec & turn_mask_reg;
  wire [N-1:0] promised_first = |promised_masked ? promised_masked & (~promised_masked + 1'b1)
      : promised_ready & (~promised_ready + 1'b1);
  wire [N-1:0] ready_first = |ready_masked ? ready_masked & (~ready_masked + 1'b1)
      : ready_vec & (~ready_vec + 1'b1);
  assign turn_vec = |promised_ready ? promised_first : ready_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_mask_reg <= {N{1'b1}};
    end else if (pick_load && !maint_first) begin
      turn_mask_reg <= ~(turn_vec | (turn_vec - 1'b1));
    end
  end

  reg [SLOT_W-1:0] pick;
  reg [1:0] arrival_ready;
  reg [SLOT_W-1:0] arrival_index[0:1];

  always @(*) begin : pick_index
    integer i;
    integer p;
    pick = {SLOT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (pick_vec[i]) begin
        pick = i[SLOT_W-1:0];
      end
    end
    for (p = 0; p < 2; p = p + 1) begin
      arrival_ready[p] = joins[p] && !arrival_ahead[p];
      arrival_index[p] = {SLOT_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (claim[p][i]) begin
          arrival_index[p] = i[SLOT_W-1:0];
        end
      end
    end
  end

  // Offer registers
  wire arrival_side = !arrival_ready[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
      offer_slot_reg  <= {N{1'b0}};
      offer_index_reg <= {SLOT_W{1'b0}};
    end else if (offer_open) begin
      offer_valid_reg <= |ready_vec || |arrival_ready;
      offer_slot_reg  <= |ready_vec ? pick_vec : |arrival_ready ? claim[arrival_side] : {N{1'b0}};
      offer_index_reg <= |ready_vec ? pick : arrival_index[arrival_side];
    end
  end

  always @(posedge clk) begin
    if (offer_open) begin
      offer_flit_reg <= |ready_vec ? flit_reg[pick] : s_req_flit[arrival_side*CF_W+:CF_W];
    end
  end

  assign slot_valid = offer_valid_reg;
  assign slot_index = offer_index_reg;
  assign slot_flit  = offer_flit_reg;

  // MSHR hand-over, held until taken
  reg [N-1:0] miss_vec;
  reg miss_hold_reg;
  reg [SLOT_W-1:0] miss_slot_reg;
  reg [SLOT_W-1:0] miss_pick;
  wire [N-1:0] miss_grant;

  zl2_rr_arb #(
      .N(N)
  ) u_miss_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(miss_vec),
      .accept(m_miss_valid && m_miss_ready && !miss_hold_reg),
      .grant(miss_grant)
  );

  always @(*) begin : miss_slots
    integer i;
    miss_pick = {SLOT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      miss_vec[i] = state_reg[i] == S_MISS;
      if (miss_grant[i]) begin
        miss_pick = i[SLOT_W-1:0];
      end
    end
  end

  wire [SLOT_W-1:0] miss_slot = miss_hold_reg ? miss_slot_reg : miss_pick;
  assign m_miss_valid = miss_hold_reg || |miss_vec;
  assign m_miss_flit = flit_reg[miss_slot];
  wire miss_fire = m_miss_valid && m_miss_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      miss_hold_reg <= 1'b0;
      miss_slot_reg <= {SLOT_W{1'b0}};
    end else begin
      miss_hold_reg <= m_miss_valid && !m_miss_ready;
      miss_slot_reg <= miss_slot;
    end
  end

  // Credit return
  reg credit_valid_reg;
  reg [SLOT_W-1:0] credit_slot_reg;
  reg [N-1:0] owed_vec;
  reg [SLOT_W-1:0] owed_pick;
  wire [N-1:0] owed_grant;
  wire credit_load;

  // Credits go back in turn, so a busy agent cannot starve a bank's slot
  zl2_rr_arb #(
      .N(N)
  ) u_credit_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(owed_vec),
      .accept(credit_load),
      .grant(owed_grant)
  );

  always @(*) begin : owed_slots
    integer i;
    owed_pick = {SLOT_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      owed_vec[i] = state_reg[i] == S_OWED;
      if (owed_grant[i]) begin
        owed_pick = i[SLOT_W-1:0];
      end
    end
  end

  assign credit_load = (!credit_valid_reg || m_credit_ready) && |owed_vec;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_reg <= 1'b0;
      credit_slot_reg <= {SLOT_W{1'b0}};
    end else if (!credit_valid_reg || m_credit_ready) begin
      credit_valid_reg <= |owed_vec;
      credit_slot_reg <= owed_pick;
    end
  end

  reg [EP_W-1:0] credit_dst;
  always @(*) begin : credit_destination
    integer i;
    credit_dst = {EP_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (credit_slot_reg == i[SLOT_W-1:0]) begin
        credit_dst = sender_ep[i];
      end
    end
  end

  assign m_credit_valid = credit_valid_reg;
  assign m_credit_flit = {
    LANE_RSP,
    credit_dst,
    own_ep,
    OP_CREDIT,
    {CORE_W{1'b0}},
    {TXN_W{1'b0}},
    {LINE_ADDR_W{1'b0}},
    {CPN_W{1'b0}},
    {{(CTRL_AUX_W - CREDIT_CLASS_W) {1'b0}}, CREDIT_REQ}
  };

  // A refused member wakes while any entry is free, not only at a retire,
  // so that an entry freed in the cycle of its refusal is not left idle
  wire promised_wake = |tracker_retire || free_count != {COUNT_W{1'b0}};

  // Slot states
  always @(posedge clk) begin : slot_states
    integer i;
    integer p;
    for (i = 0; i < N; i = i + 1) begin
      if (!rst_n) begin
        state_reg[i] <= S_FREE;
        wait_reg[i] <= 4'd0;
      end else begin
        for (p = 0; p < 2; p = p + 1) begin
          if (claim[p][i]) begin
            case (s_req_flit[p*CF_W+CF_OP_LSB+:OP_W])
              OP_MISS, OP_MERGE: state_reg[i] <= S_MISS;
              default: state_reg[i] <= S_READY;
            endcase
          end
        end
        if (local_claim && i == LOCAL) begin
          state_reg[i] <= S_READY;
        end

        if (slot_take && offer_slot_reg[i]) begin
          state_reg[i] <= S_PIPE;
        end

        if (res_valid_reg && res_index_reg == i[SLOT_W-1:0]) begin
          wait_reg[i] <= res_wait_reg;
          case (res_action_reg)
            A_FREE: state_reg[i] <= (i == LOCAL) ? S_FREE : S_OWED;
            A_WAIT_LINE:
            state_reg[i] <= res_woken_reg || tracker_retire[res_wait_reg] ? S_READY : S_WAIT_LINE;
            A_WAIT_ANY:
            state_reg[i] <= promised_reg[i] && (res_woken_reg || promised_wake) ? S_READY : S_WAIT_ANY;
            A_WAIT_EVICT:
            state_reg[i] <= res_woken_reg || evict_release[res_wait_reg[2:0]] ? S_READY : S_WAIT_EVICT;
            A_READY: state_reg[i] <= S_READY;
            default: state_reg[i] <= S_READY;
          endcase
        end

        if (state_reg[i] == S_WAIT_LINE && tracker_retire[wait_reg[i]]) begin
          state_reg[i] <= S_READY;
        end
        if (state_reg[i] == S_WAIT_ANY && (release_vec[i] || (promised_reg[i] && promised_wake))) begin
          state_reg[i] <= S_READY;
        end
        if (state_reg[i] == S_WAIT_EVICT && evict_release[wait_reg[i][2:0]]) begin
          state_reg[i] <= S_READY;
        end

        if (miss_fire && miss_slot == i[SLOT_W-1:0]) begin
          state_reg[i] <= S_OWED;
        end
        if (credit_load && owed_pick == i[SLOT_W-1:0]) begin
          state_reg[i] <= S_FREE;
        end

        // Last, because m_park_ready comes late from stage C. Only a ready
        // slot parks, so no other update can meet it.
        if (park_fire && park_pick == i[SLOT_W-1:0]) begin
          state_reg[i] <= S_OWED;
        end
      end
    end
  end

  always @(posedge clk) begin : slot_flits
    integer i;
    integer p;
    for (i = 0; i < N; i = i + 1) begin
      for (p = 0; p < 2; p = p + 1) begin
        if (claim[p][i]) begin
          flit_reg[i] <= s_req_flit[p*CF_W+:CF_W];
        end
      end
      if (local_claim && i == LOCAL) begin
        flit_reg[i] <= s_local_flit;
      end
    end
  end

endmodule
