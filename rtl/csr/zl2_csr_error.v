// Error log and interrupt status. Events from the banks and bridges are
// registered on arrival, and the lowest source of a cycle fills the log
// unless it already holds an event, in which case only the count and the
// multiple-error bit move. Every event also sets its IRQ_STATUS bit, and irq
// is raised while an enabled bit is set.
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

  // IRQ_STATUS bits set this cycle, the number of events, and the lowest
  // source for the log
  reg [IRQ_BITS-1:0] irq_set;
  reg [ERR_TOTAL_W-1:0] err_events;
  reg first_found;
  reg [ERR_SOURCE_W-1:0] first_source;
  reg [ERR_CAUSE_W-1:0] first_cause;
  reg [LINE_ADDR_W-1:0] first_line;

  always @(*) begin : error_pick
    integer source;
    /* verilator lint_off UNUSEDSIGNAL */
    integer number;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [ERR_CAUSE_W-1:0] cause;

    irq_set = {IRQ_BITS{1'b0}};
    err_events = {ERR_TOTAL_W{1'b0}};
    number = 0;
    first_found = 1'b0;
    first_source = {ERR_SOURCE_W{1'b0}};
    first_cause = {ERR_CAUSE_W{1'b0}};
    first_line = {LINE_ADDR_W{1'b0}};
    for (source = ERR_SOURCES - 1; source >= 0; source = source - 1) begin
      cause = err_cause_in_reg[source*ERR_CAUSE_W+:ERR_CAUSE_W];
      if (err_valid_in_reg[source]) begin
        irq_set = irq_set | err_causes_in_reg[source*ERR_CAUSES+:ERR_CAUSES];
        err_events = err_events
            + {{(ERR_TOTAL_W - ERR_COUNT_W) {1'b0}}, err_count_in_reg[source*ERR_COUNT_W+:ERR_COUNT_W]};
        first_found = 1'b1;
        number = (source < NUM_BANKS) ? source : BRIDGE_SOURCE_BASE + source - NUM_BANKS;
        first_source = number[ERR_SOURCE_W-1:0];
        first_cause = cause;
        first_line = err_addr_in_reg[source*LINE_ADDR_W+:LINE_ADDR_W];
      end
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
          | irq_set
          | ({{(IRQ_BITS - 1) {1'b0}}, pin_fail_event} << IRQ_PIN_FAILED)
          | ({{(IRQ_BITS - 1) {1'b0}}, maint_finished} << IRQ_MAINT_DONE);

      if (!err_info_kept && first_found) begin
        err_info_valid_reg <= 1'b1;
        err_multiple_reg <= err_events > {{(ERR_TOTAL_W - 1) {1'b0}}, 1'b1};
        err_total_reg <= err_events;
        err_source_reg <= first_source;
        err_cause_reg <= first_cause;
        err_line_reg <= first_line;
      end else if (err_info_kept && first_found) begin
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
