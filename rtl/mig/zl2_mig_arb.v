// Migration permits for the whole chip.
// Each cycle one waiting bank is picked round-robin and its pair is granted
// or refused against the swaps that hold a permit: one swap per bank, four
// per chip, no shared directed data-ring link, and for an unforced request
// also the enable and the rate cap. A bank claimed by a waiting pin or unpin
// goes into no other bank's swap, and a slot is kept for it. The answer
// leaves registered in the next cycle. The arbiter also rebroadcasts the bank
// loads.
module zl2_mig_arb #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    s_req_valid,
    s_req_partner,
    s_req_forced,
    m_rsp_valid,
    m_rsp_ok,
    s_release,
    s_claim,
    s_load,
    m_load,
    cfg_ctrl,
    cfg_rate_cap,
    running
);

  `include "zl2_defs.vh"

  localparam RATE_CAP_W = 16;
  localparam CTRL_ENABLE_BIT = 0;
  localparam MAX_SWAPS = 4;
  localparam COUNT_W = $clog2(NUM_BANKS + 1);
  localparam LINKS = 2 * NUM_STOPS;

  input clk;
  input rst_n;
  input [NUM_BANKS-1:0] s_req_valid;
  input [NUM_BANKS*BANK_W-1:0] s_req_partner;
  input [NUM_BANKS-1:0] s_req_forced;
  output [NUM_BANKS-1:0] m_rsp_valid;
  output [NUM_BANKS-1:0] m_rsp_ok;
  input [NUM_BANKS-1:0] s_release;
  input [NUM_BANKS-1:0] s_claim;
  input [NUM_BANKS*LOAD_W-1:0] s_load;
  output [NUM_BANKS*LOAD_W-1:0] m_load;
  // Only the enable bit is read
  // verilator lint_off UNUSEDSIGNAL
  input [31:0] cfg_ctrl;
  // verilator lint_on UNUSEDSIGNAL
  input [RATE_CAP_W-1:0] cfg_rate_cap;
  output running;

  // Directed data-ring links: bit s is the clockwise link out of stop s, bit
  // NUM_STOPS + s the counter-clockwise one. A flit takes the shorter way,
  // clockwise on a tie, so the two directions of one swap can use disjoint
  // halves of the clockwise ring.
  function automatic [LINKS-1:0] path_links;
    input integer source;
    input integer target;
    integer hop;
    integer distance_cw;
    integer stop;
    begin
      path_links = {LINKS{1'b0}};
      distance_cw = (target >= source) ? target - source : target + NUM_STOPS - source;
      stop = source;
      if (2 * distance_cw <= NUM_STOPS) begin
        for (hop = 0; hop < NUM_STOPS; hop = hop + 1) begin
          if (hop < distance_cw) begin
            path_links[stop] = 1'b1;
            stop = (stop == NUM_STOPS - 1) ? 0 : stop + 1;
          end
        end
      end else begin
        for (hop = 0; hop < NUM_STOPS; hop = hop + 1) begin
          if (hop < NUM_STOPS - distance_cw) begin
            path_links[NUM_STOPS+stop] = 1'b1;
            stop = (stop == 0) ? NUM_STOPS - 1 : stop - 1;
          end
        end
      end
    end
  endfunction

  // Both banks of a cluster share its stop
  function automatic [LINKS-1:0] pair_links;
    input [BANK_W-2:0] first_cluster;
    input [BANK_W-2:0] second_cluster;
    reg [STOP_W-1:0] first_stop;
    reg [STOP_W-1:0] second_stop;
    begin
      first_stop = cluster_stop({{(STOP_W - BANK_W + 1) {1'b0}}, first_cluster});
      second_stop = cluster_stop({{(STOP_W - BANK_W + 1) {1'b0}}, second_cluster});
      pair_links = path_links({28'd0, first_stop}, {28'd0, second_stop}) |
          path_links({28'd0, second_stop}, {28'd0, first_stop});
    end
  endfunction

  // Permits held, indexed by the requesting bank
  reg [NUM_BANKS-1:0] active_reg;
  reg [BANK_W-1:0] partner_reg[0:NUM_BANKS-1];
  reg [LINKS-1:0] links_reg[0:NUM_BANKS-1];

  reg [NUM_BANKS-1:0] busy_banks;
  reg [LINKS-1:0] busy_links;
  reg [COUNT_W-1:0] swaps;
  integer holder;

  always @(*) begin
    busy_banks = {NUM_BANKS{1'b0}};
    busy_links = {LINKS{1'b0}};
    swaps = {COUNT_W{1'b0}};
    for (holder = 0; holder < NUM_BANKS; holder = holder + 1) begin
      if (active_reg[holder]) begin
        busy_banks[holder] = 1'b1;
        busy_banks[partner_reg[holder]] = 1'b1;
        busy_links = busy_links | links_reg[holder];
        swaps = swaps + 1'b1;
      end
    end
  end

  // Pick one waiting bank; a bank whose answer is on the port is skipped
  reg  [NUM_BANKS-1:0] rsp_valid_reg;
  reg  [NUM_BANKS-1:0] rsp_ok_reg;
  wire [NUM_BANKS-1:0] waiting = s_req_valid & ~rsp_valid_reg;
  wire [NUM_BANKS-1:0] pick;

  zl2_rr_arb #(
      .N(NUM_BANKS)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(waiting),
      .accept(|waiting),
      .grant(pick)
  );

  reg [BANK_W-1:0] pick_bank;
  integer candidate;

  always @(*) begin
    pick_bank = {BANK_W{1'b0}};
    for (candidate = 0; candidate < NUM_BANKS; candidate = candidate + 1) begin
      if (pick[candidate]) begin
        pick_bank = candidate[BANK_W-1:0];
      end
    end
  end

  wire [BANK_W-1:0] pick_partner = s_req_partner[pick_bank*BANK_W+:BANK_W];
  wire pick_forced = s_req_forced[pick_bank];
  wire [LINKS-1:0] pick_links = pair_links(pick_bank[BANK_W-1:1], pick_partner[BANK_W-1:1]);

  // Cycles since the last start, saturating; out of reset the cap is met
  reg [RATE_CAP_W-1:0] since_start_reg;
  wire rate_ok = since_start_reg >= cfg_rate_cap;
  wire enable = cfg_ctrl[CTRL_ENABLE_BIT];

  // Claims of other banks
  wire [NUM_BANKS-1:0] claim_other = s_claim & ~pick;
  wire claim_kept = |claim_other;
  wire partner_claimed = claim_other[pick_partner];

  wire pair_free = !busy_banks[pick_bank] && !busy_banks[pick_partner] && !partner_claimed;
  wire chip_free = swaps + {{(COUNT_W - 1) {1'b0}}, claim_kept} < MAX_SWAPS;
  wire links_free = (busy_links & pick_links) == {LINKS{1'b0}};
  wire policy_ok = pick_forced || (enable && rate_ok);
  wire grant = |waiting && pair_free && chip_free && links_free && policy_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {NUM_BANKS{1'b0}};
      rsp_valid_reg <= {NUM_BANKS{1'b0}};
      rsp_ok_reg <= {NUM_BANKS{1'b0}};
      since_start_reg <= {RATE_CAP_W{1'b1}};
    end else begin
      active_reg <= (active_reg & ~s_release) | (grant ? pick : {NUM_BANKS{1'b0}});
      rsp_valid_reg <= pick;
      rsp_ok_reg <= grant ? pick : {NUM_BANKS{1'b0}};
      if (grant) begin
        since_start_reg <= {{(RATE_CAP_W - 1) {1'b0}}, 1'b1};
      end else if (since_start_reg != {RATE_CAP_W{1'b1}}) begin
        since_start_reg <= since_start_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      partner_reg[pick_bank] <= pick_partner;
      links_reg[pick_bank]   <= pick_links;
    end
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_ok = rsp_ok_reg;

  // Status and load broadcast
  reg running_reg;
  reg [NUM_BANKS*LOAD_W-1:0] load_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      load_reg <= {NUM_BANKS * LOAD_W{1'b0}};
    end else begin
      running_reg <= |active_reg;
      load_reg <= s_load;
    end
  end

  assign running = running_reg;
  assign m_load  = load_reg;

endmodule
