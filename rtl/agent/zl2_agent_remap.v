// Remap caches of one cluster, one per core, 16 sets by 4 ways on registers.
// The request page has a read port of its own in both caches, which
// translates it in the cycle it is presented, and lookup_core only picks the
// answer. A second probe port serves a write (install or map update) or else
// the retry and hint port. The agent writes a cache only in cycles in which
// no request is taken, and sends a map update, which writes both caches,
// alone. A miss or an identity mapping reads as the identity CPN, so we
// never store identity.
module zl2_agent_remap #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    lookup_core,
    lookup_page,
    lookup_cpn,
    second_core,
    second_page,
    second_hit,
    second_cpn,
    install_valid,
    install_probe,
    install_core,
    install_page,
    install_cpn,
    update_valid,
    update_select,
    update_page,
    update_cpn
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;

  // Request port
  input lookup_core;
  input [PAGE_W-1:0] lookup_page;
  output [CPN_W-1:0] lookup_cpn;

  // Retry and hint port
  input second_core;
  input [PAGE_W-1:0] second_page;
  output second_hit;
  output [CPN_W-1:0] second_cpn;

  // Install from a remap fill
  input install_valid;
  input install_probe;
  input install_core;
  input [PAGE_W-1:0] install_page;
  input [CPN_W-1:0] install_cpn;

  // Map update for both cores, which takes the probe ports while selected
  input update_valid;
  input update_select;
  input [PAGE_W-1:0] update_page;
  input [CPN_W-1:0] update_cpn;

  localparam CACHE_SETS = 16;
  localparam CACHE_WAYS = 4;
  localparam CACHE_SET_W = 4;
  localparam CACHE_WAY_W = 2;
  localparam CACHE_ENTRIES = CACHE_SETS * CACHE_WAYS;
  localparam CACHE_TAG_W = PAGE_W - CACHE_SET_W;
  localparam CORES = 2;

  wire [CORES-1:0] request_hit;
  wire [CORES*CPN_W-1:0] request_cpn;
  wire [CORES-1:0] probe_hit;
  wire [CORES*CPN_W-1:0] probe_cpn;

  assign lookup_cpn = request_hit[lookup_core] ? request_cpn[lookup_core*CPN_W+:CPN_W] : {1'b0, lookup_page};
  assign second_hit = probe_hit[second_core];
  assign second_cpn = second_hit ? probe_cpn[second_core*CPN_W+:CPN_W] : {1'b0, second_page};

  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      reg [CACHE_ENTRIES-1:0] valid_reg;
      reg [CACHE_ENTRIES-1:0] valid_next;
      reg [CACHE_TAG_W-1:0] tag_reg[0:CACHE_ENTRIES-1];
      reg [CPN_W-1:0] cpn_reg[0:CACHE_ENTRIES-1];
      reg [CACHE_WAY_W-1:0] victim_reg[0:CACHE_SETS-1];

      // Request port. We compare the tag with all 64 entries and AND in the
      // set decode, because a set select in front of the compare drives
      // thousands of loads and costs about 400 ps of buffers. A page is
      // present at most once, so the hits are one-hot and OR together.
      wire [CACHE_SET_W-1:0] request_set = lookup_page[CACHE_SET_W-1:0];
      wire [CACHE_TAG_W-1:0] request_tag = lookup_page[PAGE_W-1:CACHE_SET_W];
      wire [CACHE_SETS-1:0] request_set_select = {{(CACHE_SETS - 1) {1'b0}}, 1'b1} << request_set;
      reg [CACHE_ENTRIES-1:0] request_entry_hit;
      reg [CPN_W-1:0] request_match_cpn;
      integer request_entry;

      always @(*) begin
        request_match_cpn = {CPN_W{1'b0}};
        for (
            request_entry = 0; request_entry < CACHE_ENTRIES; request_entry = request_entry + 1
        ) begin
          request_entry_hit[request_entry] = valid_reg[request_entry] &&
              request_set_select[request_entry>>CACHE_WAY_W] && tag_reg[request_entry] == request_tag;
          if (request_entry_hit[request_entry]) begin
            request_match_cpn = request_match_cpn | cpn_reg[request_entry];
          end
        end
      end

      assign request_hit[core] = |request_entry_hit;
      assign request_cpn[core*CPN_W+:CPN_W] = request_match_cpn;

      // Probe port. An install steers it by install_probe, which leaves out
      // the yield and map-update terms of install_valid, since the port is
      // unused outside a yield cycle and a map update wins it anyway.
      wire write_any = update_select || (install_probe && install_core == core);
      wire [PAGE_W-1:0] write_page = update_select ? update_page : install_page;
      wire [PAGE_W-1:0] probe_page = write_any ? write_page : second_page;
      wire [CACHE_SET_W-1:0] probe_set = probe_page[CACHE_SET_W-1:0];
      wire [CACHE_TAG_W-1:0] probe_tag = probe_page[PAGE_W-1:CACHE_SET_W];
      reg probe_match;
      reg [CPN_W-1:0] probe_match_cpn;
      reg [CACHE_WAY_W-1:0] probe_match_way;
      integer probe_way;

      always @(*) begin
        probe_match = 1'b0;
        probe_match_cpn = {CPN_W{1'b0}};
        probe_match_way = {CACHE_WAY_W{1'b0}};
        for (probe_way = 0; probe_way < CACHE_WAYS; probe_way = probe_way + 1) begin
          if (valid_reg[probe_set*CACHE_WAYS+probe_way] &&
              tag_reg[probe_set*CACHE_WAYS+probe_way] == probe_tag) begin
            probe_match = 1'b1;
            probe_match_cpn = cpn_reg[probe_set*CACHE_WAYS+probe_way];
            probe_match_way = probe_way[CACHE_WAY_W-1:0];
          end
        end
      end

      assign probe_hit[core] = probe_match;
      assign probe_cpn[core*CPN_W+:CPN_W] = probe_match_cpn;

      // Write port
      wire write_update = update_valid;
      wire write_install = install_valid && install_core == core && !update_select;
      wire [CPN_W-1:0] write_cpn = update_select ? update_cpn : install_cpn;
      wire write_identity = write_cpn == {1'b0, write_page};
      wire [CACHE_SET_W-1:0] write_set = probe_set;
      wire [CACHE_TAG_W-1:0] write_tag = probe_tag;
      wire write_match = probe_match;
      wire [CACHE_WAY_W-1:0] write_match_way = probe_match_way;
      reg write_free;
      reg [CACHE_WAY_W-1:0] write_free_way;
      integer write_way;

      always @(*) begin
        write_free = 1'b0;
        write_free_way = {CACHE_WAY_W{1'b0}};
        for (write_way = CACHE_WAYS - 1; write_way >= 0; write_way = write_way - 1) begin
          if (!valid_reg[write_set*CACHE_WAYS+write_way]) begin
            write_free = 1'b1;
            write_free_way = write_way[CACHE_WAY_W-1:0];
          end
        end
      end

      // A present page is rewritten in place. An install or a map update
      // that misses takes a free way, or else the set's round-robin victim.
      // A moved page whose update found no entry would otherwise be sent to
      // its home and forwarded there on every request.
      wire write_existing = (write_update || write_install) && write_match;
      wire write_allocate = (write_update || write_install) && !write_match && !write_identity;
      wire [CACHE_WAY_W-1:0] allocate_way = write_free ? write_free_way : victim_reg[write_set];
      wire [CACHE_WAY_W-1:0] write_way_index = write_existing ? write_match_way : allocate_way;
      wire [CACHE_SET_W+CACHE_WAY_W-1:0] write_index = {write_set, write_way_index};

      always @(*) begin
        valid_next = valid_reg;
        if (write_existing) begin
          valid_next[write_index] = !write_identity;
        end else if (write_allocate) begin
          valid_next[write_index] = 1'b1;
        end
      end

      integer set_index;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= {CACHE_ENTRIES{1'b0}};
          for (set_index = 0; set_index < CACHE_SETS; set_index = set_index + 1) begin
            victim_reg[set_index] <= {CACHE_WAY_W{1'b0}};
          end
        end else begin
          valid_reg <= valid_next;
          if (write_allocate && !write_free) begin
            victim_reg[write_set] <= victim_reg[write_set] + 1'b1;
          end
        end
      end

      // Entry payload
      always @(posedge clk) begin
        if (write_existing || write_allocate) begin
          tag_reg[write_index] <= write_tag;
          cpn_reg[write_index] <= write_cpn;
        end
      end
    end
  endgenerate

endmodule
