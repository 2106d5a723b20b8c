// Assertions for zl2_bank
module zl2_bank_checker #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic [1:0] req_valid,
    input logic [1:0] slot_placed,
    input logic [4:0] inject_valid,
    input logic [4:0] inject_ready,
    input logic [CF_W-1:0] req_flit,
    input logic [CF_W-1:0] snp_flit,
    input logic [CF_W-1:0] rsp_flit,
    input logic [DF_W-1:0] dat_flit,
    input logic s_sb_valid,
    input logic m_sb_valid,
    // Request slots
    input logic [1:0] slot_req_valid,
    input logic [2*CF_W-1:0] slot_req_flit,
    input logic [NUM_CLUSTERS*CREDITS_AGENT_BANK+NUM_BANKS*CREDITS_BANK_BANK:0] slot_claim0,
    input logic [NUM_CLUSTERS*CREDITS_AGENT_BANK+NUM_BANKS*CREDITS_BANK_BANK:0] slot_claim1,
    input logic slot_local_claim,
    input logic [CF_W-1:0] slot_local_flit,
    input logic slot_take,
    input logic slot_offer_load,
    input logic slot_offer_kept,
    input logic [NUM_CLUSTERS*CREDITS_AGENT_BANK+NUM_BANKS*CREDITS_BANK_BANK:0] slot_offered,
    input logic slot_res_valid,
    input logic [5:0] slot_res_index,
    input logic [2:0] slot_res_action,
    input logic slot_park,
    input logic [5:0] slot_park_index,
    // Tracker queue
    input logic slot_entry_grant,
    input logic [TRACKER_ENTRIES-1:0] tracker_busy,
    input logic [NUM_CLUSTERS*CREDITS_AGENT_BANK+NUM_BANKS*CREDITS_BANK_BANK:0] slot_promised,
    input logic [4:0] promise_count
);

  `include "zl2_defs.vh"

  // Requests arrive only under credits, so every one finds a free slot
  a_request_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid & ~slot_placed) == 2'b00);

  // Agents hold their requests until every bank has finished its sweep
  a_no_request_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid != 2'b00 |-> init_done);

  // Nothing is offered while the bank is in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> inject_valid == 5'b00000);

  // Injection flits hold until taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_valid[0] && !inject_ready[0] |=> inject_valid[0] && $stable(req_flit));

  a_snp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_valid[1] && !inject_ready[1] |=> inject_valid[1] && $stable(snp_flit));

  a_rsp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_valid[2] && !inject_ready[2] |=> inject_valid[2] && $stable(rsp_flit));

  a_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inject_valid[3] && !inject_ready[3] |=> inject_valid[3] && $stable(dat_flit));

  a_mig_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !inject_valid[4]);

  // The side-band answers every access exactly once, one cycle later
  a_sideband_answer :
  assert property (@(posedge clk) disable iff (!rst_n) m_sb_valid == $past(s_sb_valid));

  // Slot order, kept here from the slot ports alone. A request is held from
  // its claim until stage C finishes it or it parks, and the slots act on a
  // stage C result one cycle after it.
  localparam SLOTS = NUM_CLUSTERS * CREDITS_AGENT_BANK + NUM_BANKS * CREDITS_BANK_BANK + 1;
  localparam [2:0] ACT_FREE = 3'd0;
  localparam [2:0] ACT_WAIT_ANY = 3'd3;
  // Waiting requests: 2S until the release, S + 3 until the first pass and
  // E after a refusal
  localparam int QUEUE_BOUND = 3 * SLOTS + TRACKER_ENTRIES + 3;

  logic [SLOTS-1:0] held;
  logic [LINE_ADDR_W-1:0] line_of[SLOTS];
  longint unsigned placed_at[SLOTS];
  int ahead_at_claim[SLOTS];
  int passed_by[SLOTS];
  logic [SLOTS-1:0] in_queue;
  longint unsigned queued_at[SLOTS];
  longint unsigned arrivals;
  longint unsigned joins;
  logic act_valid;
  logic [5:0] act_index;
  logic [2:0] act_action;
  logic [SLOTS-1:0] released;
  logic [SLOTS-1:0] refused;
  logic [SLOTS-1:0] rising;
  logic [SLOTS-1:0] kept_pass;
  logic [SLOTS-1:0] promised_seen;
  int granted_past[SLOTS];
  logic offer_kept;
  logic line_order_broken;
  logic line_bound_broken;
  int promised_open;
  int free_entries;
  logic release_out_of_order;
  logic unbacked_grant;
  logic queue_bound_broken;

  function automatic logic joins_line(input logic [CF_W-1:0] flit);
    joins_line = flit[CF_OP_LSB+:OP_W] != OP_MISS && flit[CF_OP_LSB+:OP_W] != OP_MERGE;
  endfunction

  always_comb begin
    promised_open = 0;
    free_entries = 0;
    for (int i = 0; i < SLOTS; i++) begin
      rising[i] = slot_promised[i] && !promised_seen[i];
      if (slot_promised[i]) promised_open++;
    end
    for (int k = 0; k < TRACKER_ENTRIES; k++) begin
      if (!tracker_busy[k]) free_entries++;
    end
  end

  // Members are released in join order and never while one is refused. A
  // request without a promise takes an entry only while free entries
  // outnumber the promises and nobody is refused.
  always_comb begin
    release_out_of_order = 1'b0;
    unbacked_grant = 1'b0;
    queue_bound_broken = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (rising[i] && (!in_queue[i] || released[i] || refused != '0)) release_out_of_order = 1'b1;
      for (int j = 0; j < SLOTS; j++) begin
        if (rising[i] && in_queue[j] && !released[j] && !rising[j] && queued_at[j] < queued_at[i])
          release_out_of_order = 1'b1;
      end
      if (in_queue[i] && granted_past[i] > QUEUE_BOUND) queue_bound_broken = 1'b1;
    end
    if (slot_res_valid && slot_entry_grant && !slot_promised[slot_res_index]
        && (free_entries <= promised_open || refused != '0))
      unbacked_grant = 1'b1;
  end

  // A slot taken into the pipeline has no earlier held request of its line
  always_comb begin
    line_order_broken = 1'b0;
    line_bound_broken = 1'b0;
    for (int j = 0; j < SLOTS; j++) begin
      if (slot_take && slot_offered[j]) begin
        for (int i = 0; i < SLOTS; i++) begin
          if (i != j && held[i] && line_of[i] == line_of[j] && placed_at[i] < placed_at[j])
            line_order_broken = 1'b1;
        end
      end
      if (held[j] && passed_by[j] > ahead_at_claim[j]) line_bound_broken = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    logic [SLOTS-1:0] leaving;
    logic [2:0] claim_valid;
    int claim_slot[3];
    logic [LINE_ADDR_W-1:0] claim_line[3];
    int ahead;
    int passed[SLOTS];
    if (!rst_n) begin
      held <= '0;
      in_queue <= '0;
      arrivals <= 0;
      joins <= 0;
      act_valid <= 1'b0;
      released <= '0;
      refused <= '0;
      kept_pass <= '0;
      promised_seen <= '0;
      offer_kept <= 1'b0;
    end else begin
      act_valid  <= slot_res_valid;
      act_index  <= slot_res_index;
      act_action <= slot_res_action;

      // Requests that finish at C or park, and the grants they count
      leaving = '0;
      if (slot_res_valid && slot_res_action == ACT_FREE) leaving[slot_res_index] = 1'b1;
      if (slot_park) leaving[slot_park_index] = 1'b1;
      for (int j = 0; j < SLOTS; j++) passed[j] = passed_by[j];
      for (int i = 0; i < SLOTS; i++) begin
        if (leaving[i] && held[i]) begin
          for (int j = 0; j < SLOTS; j++) begin
            if (j != i && held[j] && line_of[j] == line_of[i]) passed[j]++;
          end
        end
      end
      for (int j = 0; j < SLOTS; j++) begin
        passed_by[j] <= passed[j];
        if (leaving[j]) held[j] <= 1'b0;
      end

      // Claims, in port order
      claim_valid = '0;
      for (int p = 0; p < 3; p++) begin
        claim_slot[p] = 0;
        claim_line[p] = p < 2 ? slot_req_flit[p*CF_W+CF_ADDR_LSB+:LINE_ADDR_W]
            : slot_local_flit[CF_ADDR_LSB+:LINE_ADDR_W];
      end
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_req_valid[0] && slot_claim0[i] && joins_line(slot_req_flit[0+:CF_W])) begin
          claim_valid[0] = 1'b1;
          claim_slot[0]  = i;
        end
        if (slot_req_valid[1] && slot_claim1[i] && joins_line(slot_req_flit[CF_W+:CF_W])) begin
          claim_valid[1] = 1'b1;
          claim_slot[1]  = i;
        end
      end
      if (slot_local_claim) begin
        claim_valid[2] = 1'b1;
        claim_slot[2]  = SLOTS - 1;
      end
      for (int p = 0; p < 3; p++) begin
        if (claim_valid[p]) begin
          ahead = 0;
          for (int j = 0; j < SLOTS; j++) begin
            if (held[j] && !leaving[j] && line_of[j] == claim_line[p]) ahead++;
          end
          for (int q = 0; q < p; q++) begin
            if (claim_valid[q] && claim_line[q] == claim_line[p]) ahead++;
          end
          held[claim_slot[p]] <= 1'b1;
          line_of[claim_slot[p]] <= claim_line[p];
          placed_at[claim_slot[p]] <= arrivals * 4 + longint'(p);
          ahead_at_claim[claim_slot[p]] <= ahead;
          passed_by[claim_slot[p]] <= 0;
        end
      end
      arrivals <= arrivals + 1;

      // Tracker queue. A grant at C counts against every member, and against
      // a slot whose send-back is being acted on, since it joins now.
      for (int i = 0; i < SLOTS; i++) begin
        if ((in_queue[i] || (act_valid && act_action == ACT_WAIT_ANY && act_index == 6'(i)))
            && slot_res_valid && slot_entry_grant && slot_res_index != 6'(i)
            && !kept_pass[slot_res_index])
          granted_past[i] <= granted_past[i] + 1;
      end
      if (act_valid && act_action == ACT_WAIT_ANY && !in_queue[act_index]) begin
        in_queue[act_index] <= 1'b1;
        released[act_index] <= 1'b0;
        queued_at[act_index] <= joins;
        joins <= joins + 1;
        granted_past[act_index] <= slot_res_valid && slot_entry_grant && slot_res_index != act_index
            && !kept_pass[slot_res_index] ? 1 : 0;
      end
      for (int i = 0; i < SLOTS; i++) begin
        if (rising[i] && in_queue[i]) released[i] <= 1'b1;
      end
      promised_seen <= slot_promised;
      if (act_valid && in_queue[act_index] && act_action == ACT_WAIT_ANY) refused[act_index] <= 1'b1;
      if (act_valid && in_queue[act_index] && act_action != ACT_WAIT_ANY) begin
        in_queue[act_index] <= 1'b0;
        released[act_index] <= 1'b0;
        refused[act_index] <= 1'b0;
      end
      if (slot_park && in_queue[slot_park_index]) begin
        in_queue[slot_park_index] <= 1'b0;
        released[slot_park_index] <= 1'b0;
        refused[slot_park_index] <= 1'b0;
      end

      // Passes of a maintenance command offered ahead of the pick
      if (slot_offer_load) offer_kept <= slot_offer_kept;
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_take && slot_offered[i]) kept_pass[i] <= offer_kept;
      end
    end
  end

  // Requests to one line pass the pipeline in the order they were placed
  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n) !line_order_broken);

  // While a request is held, its line is granted to others at most once for
  // each request of that line held when it was placed
  a_line_grant_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !line_bound_broken);

  a_tracker_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) !release_out_of_order);

  a_tracker_spare_only :
  assert property (@(posedge clk) disable iff (!rst_n) !unbacked_grant);

  // While a request waits in the tracker queue, other slot requests are
  // given tracker entries at most QUEUE_BOUND times
  a_tracker_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_bound_broken);

  // The promise count is the number of promised slots
  a_promise_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(promise_count) == $countones(slot_promised));

endmodule

bind zl2_bank zl2_bank_checker #(
    .NUM_BANKS(NUM_BANKS),
    .BANK_BYTES(BANK_BYTES),
    .RING_DATA_W(RING_DATA_W),
    .REMAP_ENTRIES(REMAP_ENTRIES)
) u_bank_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .req_valid(req_valid),
    .slot_placed(u_ingress.placed),
    .inject_valid({m_ring_mig_valid, m_ring_dat_valid, m_ring_rsp_valid, m_ring_snp_valid,
                   m_ring_req_valid}),
    .inject_ready({m_ring_mig_ready, m_ring_dat_ready, m_ring_rsp_ready, m_ring_snp_ready,
                   m_ring_req_ready}),
    .req_flit(m_ring_req_flit),
    .snp_flit(m_ring_snp_flit),
    .rsp_flit(m_ring_rsp_flit),
    .dat_flit(m_ring_dat_flit),
    .s_sb_valid(s_sb_valid),
    .m_sb_valid(m_sb_valid),
    .slot_req_valid(u_ingress.s_req_valid),
    .slot_req_flit(u_ingress.s_req_flit),
    .slot_claim0(u_ingress.claim[0]),
    .slot_claim1(u_ingress.claim[1]),
    .slot_local_claim(u_ingress.local_claim),
    .slot_local_flit(u_ingress.s_local_flit),
    .slot_take(u_ingress.slot_take),
    .slot_offer_load(u_ingress.offer_open),
    .slot_offer_kept(u_ingress.maint_first),
    .slot_offered(u_ingress.offer_slot_reg),
    .slot_res_valid(u_ingress.res_valid),
    .slot_res_index(6'(u_ingress.res_index)),
    .slot_res_action(u_ingress.res_action),
    .slot_park(u_ingress.m_park_valid && u_ingress.m_park_ready),
    .slot_park_index(6'(u_ingress.park_pick)),
    .slot_entry_grant(u_tagdir.u_pipe.slot_done && u_tagdir.trk_cmd_valid && !u_tagdir.trk_cmd_store
                      && u_tagdir.trk_cmd_state != 4'd0 && !u_tagdir.trk_busy[u_tagdir.trk_cmd_index]),
    .tracker_busy(u_tagdir.trk_busy),
    .slot_promised(u_ingress.promised_reg),
    .promise_count(5'(u_ingress.promise_count_reg))
);
