// Error log and interrupt status. Events from the banks and bridges are
// registered on arrival, and in the next cycle we pick the lowest source and
// add up the counts of each group of sources. One cycle later the lowest
// source fills the log unless it already holds an event, in which case only
// the count and the multiple-error bit move. Every event also sets its
// IRQ_STATUS bit, and irq is raised while an enabled bit is set.
module zl2_csr_error #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    s_err_valid,
    s_err_cause,
    s_err_addr,
    s_err_causes,
    s_err_count,
    pin_fail_event,
    maint_finished,
    irq_status_write,
    irq_enable_write,
    irq_write_data,
    err_clear,
    irq_status,
    irq_enable,
    err_info_valid,
    err_multiple,
    err_total,
    err_source,
    err_cause,
    err_line,
    irq
);

  `include "zl2_defs.vh"

  localparam ERR_CAUSE_W = 4;
  localparam ERR_SOURCES = NUM_BANKS + NUM_BRIDGES;
  localparam ERR_SOURCE_W = 5;
  localparam IRQ_BITS = 8;
  localparam integer BRIDGE_SOURCE_BASE = 16;
  localparam ERR_TOTAL_W = 8;
  localparam IRQ_PIN_FAILED = 6;
  localparam IRQ_MAINT_DONE = 7;
  localparam SUM_GROUP = 6;
  localparam SUM_GROUPS = (ERR_SOURCES + SUM_GROUP - 1) / SUM_GROUP;

  input clk;
  input rst_n;

  // Error events, banks first, then bridges 0 and 1
  input [ERR_SOURCES-1:0] s_err_valid;
  input [ERR_SOURCES*ERR_CAUSE_W-1:0] s_err_cause;
  input [ERR_SOURCES*LINE_ADDR_W-1:0] s_err_addr;
  // Every event of a source in that cycle, the first one included
  input [ERR_SOURCES*ERR_CAUSES-1:0] s_err_causes;
  input [ERR_SOURCES*ERR_COUNT_W-1:0] s_err_count;

  // Command events
  input pin_fail_event;
  input maint_finished;

  // Register writes
  input irq_status_write;
  input irq_enable_write;
  input [IRQ_BITS-1:0] irq_write_data;
  input err_clear;

  // Register contents
  output [IRQ_BITS-1:0] irq_status;
  output [IRQ_BITS-1:0] irq_enable;
  output err_info_valid;
  output err_multiple;
  output [ERR_TOTAL_W-1:0] err_total;
  output [ERR_SOURCE_W-1:0] err_source;
  output [ERR_CAUSE_W-1:0] err_cause;
  output [LINE_ADDR_W-1:0] err_line;
  output irq;

  reg [IRQ_BITS-1:0] irq_status_reg;
  reg [IRQ_BITS-1:0] irq_enable_reg;
  reg err_info_valid_reg;
  reg err_multiple_reg;
  reg [ERR_TOTAL_W-1:0] err_total_reg;
  reg [ERR_SOURCE_W-1:0] err_source_reg;
  reg [ERR_CAUSE_W-1:0] err_cause_reg;
  reg [LINE_ADDR_W-1:0] err_line_reg;

  // Error events, registered on arrival
  reg [ERR_SOURCES-1:0] err_valid_in_reg;
  reg [ERR_SOURCES*ERR_CAUSE_W-1:0] err_cause_in_reg;
  reg [ERR_SOURCES*LINE_ADDR_W-1:0] err_addr_in_reg;
  reg [ERR_SOURCES*ERR_CAUSES-1:0] err_causes_in_reg;
  reg [ERR_SOURCES*ERR_COUNT_W-1:0] err_count_in_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_in_reg <= {ERR_SOURCES{1'b0}};
    end else begin
      err_valid_in_reg <= s_err_valid;
    end
  end

  always @(posedge clk) begin
    err_cause_in_reg  <= s_err_cause;
    err_addr_in_reg   <= s_err_addr;
    err_causes_in_reg <= s_err_causes;
    err_count_in_reg  <= s_err_count;
  end

  // Lowest source and the IRQ_STATUS bits of the cycle
  reg [IRQ_BITS-1:0] irq_set_next;
  reg first_found_next;
  reg [ERR_SOURCE_W-1:0] first_source_next;
  reg [ERR_CAUSE_W-1:0] first_cause_next;
  reg [LINE_ADDR_W-1:0] first_line_next;

  always @(*) begin : error_pick
    integer source;
    /* verilator lint_off UNUSEDSIGNAL */
    integer number;
    /* verilator lint_on UNUSEDSIGNAL */

    irq_set_next = {IRQ_BITS{1'b0}};
    number = 0;
    first_found_next = 1'b0;
    first_source_next = {ERR_SOURCE_W{1'b0}};
    first_cause_next = {ERR_CAUSE_W{1'b0}};
    first_line_next = {LINE_ADDR_W{1'b0}};
    for (source = ERR_SOURCES - 1; source >= 0; source = source - 1) begin
      if (err_valid_in_reg[source]) begin
        irq_set_next = irq_set_next | err_causes_in_reg[source*ERR_CAUSES+:ERR_CAUSES];
        first_found_next = 1'b1;
        number = (source < NUM_BANKS) ? source : BRIDGE_SOURCE_BASE + source - NUM_BANKS;
        first_source_next = number[ERR_SOURCE_W-1:0];
        first_cause_next = err_cause_in_reg[source*ERR_CAUSE_W+:ERR_CAUSE_W];
        first_line_next = err_addr_in_reg[source*LINE_ADDR_W+:LINE_ADDR_W];
      end
    end
  end

  // Event counts per group of sources
  reg [SUM_GROUPS*ERR_TOTAL_W-1:0] group_events_next;

  always @(*) begin : group_sum
    integer source;
    integer group;

    group_events_next = {(SUM_GROUPS * ERR_TOTAL_W) {1'b0}};
    for (source = 0; source < ERR_SOURCES; source = source + 1) begin
      group = source / SUM_GROUP;
      if (err_valid_in_reg[source]) begin
        group_events_next[group*ERR_TOTAL_W+:ERR_TOTAL_W] = group_events_next[group*ERR_TOTAL_W+:ERR_TOTAL_W]
            + {{(ERR_TOTAL_W - ERR_COUNT_W) {1'b0}}, err_count_in_reg[source*ERR_COUNT_W+:ERR_COUNT_W]};
      end
    end
  end

  // We register the picked event and the group sums ahead of the log update,
  // because adding every source and the running total in one cycle misses
  // 2.5 ns at the full build.
  reg [IRQ_BITS-1:0] irq_set_reg;
  reg first_found_reg;
  reg [ERR_SOURCE_W-1:0] first_source_reg;
  reg [ERR_CAUSE_W-1:0] first_cause_reg;
  reg [LINE_ADDR_W-1:0] first_line_reg;
  reg [SUM_GROUPS*ERR_TOTAL_W-1:0] group_events_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_set_reg <= {IRQ_BITS{1'b0}};
      first_found_reg <= 1'b0;
    end else begin
      irq_set_reg <= irq_set_next;
      first_found_reg <= first_found_next;
    end
  end

  always @(posedge clk) begin
    first_source_reg <= first_source_next;
    first_cause_reg  <= first_cause_next;
    first_line_reg   <= first_line_next;
    group_events_reg <= group_events_next;
  end

  // Events of the cycle
  reg [ERR_TOTAL_W-1:0] err_events;

  always @(*) begin : event_sum
    integer group;

    err_events = {ERR_TOTAL_W{1'b0}};
    for (group = 0; group < SUM_GROUPS; group = group + 1) begin
      err_events = err_events + group_events_reg[group*ERR_TOTAL_W+:ERR_TOTAL_W];
    end
  end

  // Events since the log was cleared, saturating
  wire [ERR_TOTAL_W:0] err_total_sum = {1'b0, err_total_reg} + {1'b0, err_events};
  wire [ERR_TOTAL_W-1:0] err_total_next = err_total_sum[ERR_TOTAL_W] ? {ERR_TOTAL_W{1'b1}}
      : err_total_sum[ERR_TOTAL_W-1:0];

  // Log and interrupt updates
  wire err_info_kept = err_info_valid_reg && !err_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_BITS{1'b0}};
      irq_enable_reg <= {IRQ_BITS{1'b0}};
      err_info_valid_reg <= 1'b0;
      err_multiple_reg <= 1'b0;
      err_total_reg <= {ERR_TOTAL_W{1'b0}};
      err_source_reg <= {ERR_SOURCE_W{1'b0}};
      err_cause_reg <= {ERR_CAUSE_W{1'b0}};
      err_line_reg <= {LINE_ADDR_W{1'b0}};
    end else begin
      if (irq_enable_write) begin
        irq_enable_reg <= irq_write_data;
      end

      // An event in the cycle of a clear wins over the clear
      irq_status_reg <= (irq_status_write ? irq_status_reg & ~irq_write_data : irq_status_reg)
          | irq_set_reg
          | ({{(IRQ_BITS - 1) {1'b0}}, pin_fail_event} << IRQ_PIN_FAILED)
          | ({{(IRQ_BITS - 1) {1'b0}}, maint_finished} << IRQ_MAINT_DONE);

      if (!err_info_kept && first_found_reg) begin
        err_info_valid_reg <= 1'b1;
        err_multiple_reg <= err_events > {{(ERR_TOTAL_W - 1) {1'b0}}, 1'b1};
        err_total_reg <= err_events;
        err_source_reg <= first_source_reg;
        err_cause_reg <= first_cause_reg;
        err_line_reg <= first_line_reg;
      end else if (err_info_kept && first_found_reg) begin
        err_multiple_reg <= 1'b1;
        err_total_reg <= err_total_next;
      end else if (err_clear) begin
        err_info_valid_reg <= 1'b0;
        err_multiple_reg <= 1'b0;
        err_total_reg <= {ERR_TOTAL_W{1'b0}};
        err_source_reg <= {ERR_SOURCE_W{1'b0}};
        err_cause_reg <= {ERR_CAUSE_W{1'b0}};
        err_line_reg <= {LINE_ADDR_W{1'b0}};
      end
    end
  end

  assign irq_status = irq_status_reg;
  assign irq_enable = irq_enable_reg;
  assign err_info_valid = err_info_valid_reg;
  assign err_multiple = err_multiple_reg;
  assign err_total = err_total_reg;
  assign err_source = err_source_reg;
  assign err_cause = err_cause_reg;
  assign err_line = err_line_reg;
  assign irq = |(irq_status_reg & irq_enable_reg);

endmodule
