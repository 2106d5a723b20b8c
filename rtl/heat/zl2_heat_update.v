// One access applied to a counter entry body. Only the requester's counter
// grows, so the maximum, second maximum and maximum cluster follow from the
// old values without comparing every counter.
module zl2_heat_update #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    fresh,
    tag,
    requester,
    body,
    body_next
);

  `include "zl2_defs.vh"

  // Body: the entry without valid and pin bits, parity on top
  localparam BODY_TAG_LSB = 0;
  localparam BODY_COUNT_LSB = BODY_TAG_LSB + TAG_W;
  localparam BODY_MAX_LSB = BODY_COUNT_LSB + NUM_CLUSTERS * HEAT_COUNT_W;
  localparam BODY_SECOND_LSB = BODY_MAX_LSB + HEAT_COUNT_W;
  localparam BODY_MAXCL_LSB = BODY_SECOND_LSB + HEAT_COUNT_W;
  localparam BODY_SHARERS_LSB = BODY_MAXCL_LSB + CLUSTER_W;
  localparam BODY_SINCE_LSB = BODY_SHARERS_LSB + NUM_CLUSTERS;
  localparam BODY_PARITY_BIT = BODY_SINCE_LSB + HEAT_SINCE_W;
  localparam BODY_W = BODY_PARITY_BIT + 1;

  input fresh;
  input [TAG_W-1:0] tag;
  input [CLUSTER_W-1:0] requester;
  input [BODY_W-1:0] body;
  output [BODY_W-1:0] body_next;

  localparam [HEAT_COUNT_W-1:0] COUNT_MAX = {HEAT_COUNT_W{1'b1}};
  localparam [HEAT_SINCE_W-1:0] SINCE_MAX = {HEAT_SINCE_W{1'b1}};

  // Old fields, zero for a fresh entry; tag and parity are rebuilt
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BODY_W-1:0] old = fresh ? {{(BODY_W - TAG_W) {1'b0}}, tag} : body;
  wire [NUM_CLUSTERS*HEAT_COUNT_W-1:0] counts = old[BODY_COUNT_LSB+:NUM_CLUSTERS*HEAT_COUNT_W];
  wire [HEAT_COUNT_W-1:0] max_count = old[BODY_MAX_LSB+:HEAT_COUNT_W];
  wire [HEAT_COUNT_W-1:0] second_count = old[BODY_SECOND_LSB+:HEAT_COUNT_W];
  wire [CLUSTER_W-1:0] max_cluster = old[BODY_MAXCL_LSB+:CLUSTER_W];
  wire [NUM_CLUSTERS-1:0] sharers = old[BODY_SHARERS_LSB+:NUM_CLUSTERS];
  wire [HEAT_SINCE_W-1:0] since = old[BODY_SINCE_LSB+:HEAT_SINCE_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Requester's counter
  wire [HEAT_COUNT_W-1:0] count = counts[requester*HEAT_COUNT_W+:HEAT_COUNT_W];
  wire [HEAT_COUNT_W-1:0] count_next = (count == COUNT_MAX) ? count : count + 1'b1;
  wire joined = !sharers[requester];

  reg [NUM_CLUSTERS*HEAT_COUNT_W-1:0] counts_next;
  reg [HEAT_COUNT_W-1:0] max_next;
  reg [HEAT_COUNT_W-1:0] second_next;
  reg [CLUSTER_W-1:0] max_cluster_next;
  reg [NUM_CLUSTERS-1:0] sharers_next;
  reg [HEAT_SINCE_W-1:0] since_next;
  reg [BODY_PARITY_BIT-1:0] fields_next;

  always @(*) begin
    counts_next = counts;
    counts_next[requester*HEAT_COUNT_W+:HEAT_COUNT_W] = count_next;

    // Maximum and second maximum
    max_next = max_count;
    second_next = second_count;
    max_cluster_next = max_cluster;
    if (requester == max_cluster) begin
      max_next = count_next;
    end else if (count_next > max_count) begin
      max_next = count_next;
      second_next = max_count;
      max_cluster_next = requester;
    end else if (count_next > second_count) begin
      second_next = count_next;
    end

    // Sharers and accesses since the last one joined
    sharers_next = sharers;
    sharers_next[requester] = 1'b1;
    if (joined) begin
      since_next = {HEAT_SINCE_W{1'b0}};
    end else if (since == SINCE_MAX) begin
      since_next = since;
    end else begin
      since_next = since + 1'b1;
    end

    fields_next = {
      since_next, sharers_next, max_cluster_next, second_next, max_next, counts_next, tag
    };
  end

  assign body_next = {^fields_next, fields_next};

endmodule
