// Pin, page-query and maintenance commands, each sent to one bank over its
// own side-band and finished by that bank's answer. A pin or maintenance
// command completes its APB write at once and is refused while one of its
// kind runs. A page query holds its APB write until the answer is in, so a
// read of MAP_RESULT right after it sees DONE.
module zl2_csr_command #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    request_wdata,
    pin_page_write,
    pin_command_write,
    query_start,
    query_wait,
    maint_addr_lo_write,
    maint_addr_hi_write,
    maint_command_write,
    pin_refused,
    pin_fail_event,
    query_answer,
    maint_refused,
    maint_finished,
    running,
    pin_page,
    pin_busy,
    pin_done,
    pin_failed,
    pin_cause,
    map_done,
    map_page,
    map_cpn,
    map_pin,
    map_err,
    maint_line,
    maint_busy,
    maint_done,
    maint_error,
    maint_flags,
    maint_cause,
    m_pin_valid,
    m_pin_unpin,
    m_pin_page,
    m_pin_bank,
    s_pin_done_valid,
    s_pin_done_ok,
    s_pin_done_cause,
    m_query_valid,
    m_query_page,
    s_query_valid,
    s_query_cpn,
    s_query_pin,
    s_query_err,
    mig_running,
    m_maint_valid,
    m_maint_op,
    m_maint_setway,
    m_maint_addr,
    m_maint_set,
    m_maint_way,
    s_maint_done_valid,
    s_maint_done_flags,
    s_maint_done_cause
);

  `include "zl2_defs.vh"

  localparam APB_DATA_W = 32;

  // PIN_CMD and MAINT_CMD fields
  localparam PIN_UNPIN_BIT = 8;
  localparam MAINT_SETWAY_BIT = 2;
  localparam MAINT_WAY_LSB = 4;
  localparam MAINT_BANK_LSB = 8;
  localparam MAINT_SET_LSB = 16;
  localparam MAINT_ADDR_LO_W = 32 - LINE_OFFSET_W;
  localparam MAINT_ADDR_HI_W = LINE_ADDR_W - MAINT_ADDR_LO_W;

  input clk;
  input rst_n;

  // Register writes
  input [APB_DATA_W-1:0] request_wdata;
  input pin_page_write;
  input pin_command_write;
  input query_start;
  input query_wait;
  input maint_addr_lo_write;
  input maint_addr_hi_write;
  input maint_command_write;
  output pin_refused;
  output pin_fail_event;
  output query_answer;
  output maint_refused;
  output maint_finished;

  // Register contents
  output running;
  output [PAGE_W-1:0] pin_page;
  output pin_busy;
  output pin_done;
  output pin_failed;
  output [PIN_CAUSE_W-1:0] pin_cause;
  output map_done;
  output [PAGE_W-1:0] map_page;
  output [CPN_W-1:0] map_cpn;
  output map_pin;
  output map_err;
  output [LINE_ADDR_W-1:0] maint_line;
  output maint_busy;
  output maint_done;
  output maint_error;
  output [MAINT_FLAGS_W-1:0] maint_flags;
  output [MAINT_CAUSE_W-1:0] maint_cause;

  // Pins and page queries, to the page's OS home bank
  output [NUM_BANKS-1:0] m_pin_valid;
  output m_pin_unpin;
  output [PAGE_W-1:0] m_pin_page;
  output [BANK_W-1:0] m_pin_bank;
  input [NUM_BANKS-1:0] s_pin_done_valid;
  input [NUM_BANKS-1:0] s_pin_done_ok;
  input [NUM_BANKS*PIN_CAUSE_W-1:0] s_pin_done_cause;
  output [NUM_BANKS-1:0] m_query_valid;
  output [PAGE_W-1:0] m_query_page;
  input [NUM_BANKS-1:0] s_query_valid;
  input [NUM_BANKS*CPN_W-1:0] s_query_cpn;
  input [NUM_BANKS-1:0] s_query_pin;
  input [NUM_BANKS-1:0] s_query_err;
  input mig_running;

  // Maintenance commands, by address to the line's OS home bank or by set
  // and way to the named bank
  output [NUM_BANKS-1:0] m_maint_valid;
  output [MAINT_OP_W-1:0] m_maint_op;
  output m_maint_setway;
  output [LINE_ADDR_W-1:0] m_maint_addr;
  output [SET_W-1:0] m_maint_set;
  output [WAY_W-1:0] m_maint_way;
  input [NUM_BANKS-1:0] s_maint_done_valid;
  input [NUM_BANKS*MAINT_FLAGS_W-1:0] s_maint_done_flags;
  input [NUM_BANKS*MAINT_CAUSE_W-1:0] s_maint_done_cause;

  // Pin and page-query registers, and their side-band to the page's home

  reg pin_busy_reg;
  reg [PAGE_W-1:0] pin_page_reg;
  reg pin_done_reg;
  reg pin_failed_reg;
  reg [PIN_CAUSE_W-1:0] pin_cause_reg;
  reg map_done_reg;
  reg [PAGE_W-1:0] map_page_reg;
  reg [CPN_W-1:0] map_cpn_reg;
  reg map_pin_reg;
  reg map_err_reg;
  reg running_reg;
  reg query_answer_reg;

  wire pin_start = pin_command_write && !pin_busy_reg;
  assign pin_refused  = pin_command_write && pin_busy_reg;
  assign query_answer = query_wait && query_answer_reg;

  reg [NUM_BANKS-1:0] pin_valid_reg;
  reg pin_unpin_reg;
  reg [BANK_W-1:0] pin_bank_reg;
  reg [NUM_BANKS-1:0] query_valid_reg;
  reg [NUM_BANKS-1:0] pin_answer_valid_reg;
  reg [NUM_BANKS-1:0] pin_answer_ok_reg;
  reg [NUM_BANKS*PIN_CAUSE_W-1:0] pin_answer_cause_reg;
  reg [NUM_BANKS-1:0] query_answer_valid_reg;
  reg [NUM_BANKS*CPN_W-1:0] query_answer_cpn_reg;
  reg [NUM_BANKS-1:0] query_answer_pin_reg;
  reg [NUM_BANKS-1:0] query_answer_err_reg;

  wire [BANK_W-1:0] pin_home = pin_page_reg[BANK_W-1:0];
  wire [BANK_W-1:0] query_home = request_wdata[BANK_W-1:0];

  // Only one pin and one query run at a time, so at most one answer is up
  reg pin_answer_ok;
  reg [PIN_CAUSE_W-1:0] pin_answer_cause;
  reg [CPN_W-1:0] query_answer_cpn;
  reg query_answer_pin;
  reg query_answer_err;

  always @(*) begin : answers
    integer answer;
    pin_answer_ok = 1'b0;
    pin_answer_cause = PIN_CAUSE_NONE;
    query_answer_cpn = {CPN_W{1'b0}};
    query_answer_pin = 1'b0;
    query_answer_err = 1'b0;
    for (answer = 0; answer < NUM_BANKS; answer = answer + 1) begin
      if (pin_answer_valid_reg[answer]) begin
        pin_answer_ok = pin_answer_ok_reg[answer];
        pin_answer_cause = pin_answer_cause_reg[answer*PIN_CAUSE_W+:PIN_CAUSE_W];
      end
      if (query_answer_valid_reg[answer]) begin
        query_answer_cpn = query_answer_cpn_reg[answer*CPN_W+:CPN_W];
        query_answer_pin = query_answer_pin_reg[answer];
        query_answer_err = query_answer_err_reg[answer];
      end
    end
  end

  wire pin_finished = pin_busy_reg && |pin_answer_valid_reg;
  assign pin_fail_event = pin_finished && !pin_answer_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_page_reg <= {PAGE_W{1'b0}};
      pin_busy_reg <= 1'b0;
      pin_done_reg <= 1'b0;
      pin_failed_reg <= 1'b0;
      pin_cause_reg <= PIN_CAUSE_NONE;
      map_done_reg <= 1'b0;
      map_page_reg <= {PAGE_W{1'b0}};
      map_cpn_reg <= {CPN_W{1'b0}};
      map_pin_reg <= 1'b0;
      map_err_reg <= 1'b0;
      query_answer_reg <= 1'b0;
      running_reg <= 1'b0;
      pin_valid_reg <= {NUM_BANKS{1'b0}};
      query_valid_reg <= {NUM_BANKS{1'b0}};
      pin_answer_valid_reg <= {NUM_BANKS{1'b0}};
      query_answer_valid_reg <= {NUM_BANKS{1'b0}};
    end else begin
      running_reg <= mig_running;
      pin_answer_valid_reg <= s_pin_done_valid;
      query_answer_valid_reg <= s_query_valid;
      pin_valid_reg <= pin_start ? {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << pin_home : {NUM_BANKS{1'b0}};
      query_valid_reg <= query_start ? {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << query_home
                                     : {NUM_BANKS{1'b0}};

      if (pin_page_write) begin
        pin_page_reg <= request_wdata;
      end
      if (pin_start) begin
        pin_busy_reg   <= 1'b1;
        pin_done_reg   <= 1'b0;
        pin_failed_reg <= 1'b0;
        pin_cause_reg  <= PIN_CAUSE_NONE;
      end else if (pin_finished) begin
        pin_busy_reg   <= 1'b0;
        pin_done_reg   <= pin_answer_ok;
        pin_failed_reg <= !pin_answer_ok;
        pin_cause_reg  <= pin_answer_ok ? PIN_CAUSE_NONE : pin_answer_cause;
      end

      if (query_start) begin
        map_done_reg <= 1'b0;
        map_page_reg <= request_wdata;
      end
      if (query_wait && |query_answer_valid_reg) begin
        query_answer_reg <= 1'b1;
        map_done_reg <= 1'b1;
        map_cpn_reg <= query_answer_cpn;
        map_pin_reg <= query_answer_pin;
        map_err_reg <= query_answer_err;
      end else if (!query_wait) begin
        query_answer_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pin_start) begin
      pin_unpin_reg <= request_wdata[PIN_UNPIN_BIT];
      pin_bank_reg  <= request_wdata[BANK_W-1:0];
    end
    pin_answer_ok_reg <= s_pin_done_ok;
    pin_answer_cause_reg <= s_pin_done_cause;
    query_answer_cpn_reg <= s_query_cpn;
    query_answer_pin_reg <= s_query_pin;
    query_answer_err_reg <= s_query_err;
  end

  // Maintenance registers and their side-band

  // A MAINT_CMD write is also refused for operation 0
  reg maint_busy_reg;
  reg maint_done_reg;
  reg maint_error_reg;
  reg [MAINT_FLAGS_W-1:0] maint_flags_reg;
  reg [MAINT_CAUSE_W-1:0] maint_cause_reg;
  reg [LINE_ADDR_W-1:0] maint_line_reg;
  wire maint_op_valid = request_wdata[MAINT_OP_W-1:0] != {MAINT_OP_W{1'b0}};
  wire maint_start = maint_command_write && !maint_busy_reg && maint_op_valid;
  assign maint_refused = maint_command_write && (maint_busy_reg || !maint_op_valid);

  reg [NUM_BANKS-1:0] maint_valid_reg;
  reg [MAINT_OP_W-1:0] maint_op_reg;
  reg maint_setway_reg;
  reg [SET_W-1:0] maint_set_reg;
  reg [WAY_W-1:0] maint_way_reg;
  reg [NUM_BANKS-1:0] maint_answer_valid_reg;
  reg [NUM_BANKS*MAINT_FLAGS_W-1:0] maint_answer_flags_reg;
  reg [NUM_BANKS*MAINT_CAUSE_W-1:0] maint_answer_cause_reg;

  wire maint_setway = request_wdata[MAINT_SETWAY_BIT];
  wire [BANK_W-1:0] maint_line_home = maint_line_reg[LINE_IN_PAGE_W+:BANK_W];
  wire [BANK_W-1:0] maint_named_bank = request_wdata[MAINT_BANK_LSB+:BANK_W];
  wire [BANK_W-1:0] maint_bank = maint_setway ? maint_named_bank : maint_line_home;

  reg [MAINT_FLAGS_W-1:0] maint_answer_flags;
  reg [MAINT_CAUSE_W-1:0] maint_answer_cause;

  always @(*) begin : maint_answers
    integer answer;
    maint_answer_flags = {MAINT_FLAGS_W{1'b0}};
    maint_answer_cause = MAINT_CAUSE_NONE;
    for (answer = 0; answer < NUM_BANKS; answer = answer + 1) begin
      if (maint_answer_valid_reg[answer]) begin
        maint_answer_flags = maint_answer_flags_reg[answer*MAINT_FLAGS_W+:MAINT_FLAGS_W];
        maint_answer_cause = maint_answer_cause_reg[answer*MAINT_CAUSE_W+:MAINT_CAUSE_W];
      end
    end
  end

  assign maint_finished = maint_busy_reg && |maint_answer_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_line_reg <= {LINE_ADDR_W{1'b0}};
      maint_busy_reg <= 1'b0;
      maint_done_reg <= 1'b0;
      maint_error_reg <= 1'b0;
      maint_flags_reg <= {MAINT_FLAGS_W{1'b0}};
      maint_cause_reg <= MAINT_CAUSE_NONE;
      maint_valid_reg <= {NUM_BANKS{1'b0}};
      maint_answer_valid_reg <= {NUM_BANKS{1'b0}};
    end else begin
      maint_answer_valid_reg <= s_maint_done_valid;
      maint_valid_reg <= maint_start ? {{(NUM_BANKS - 1) {1'b0}}, 1'b1} << maint_bank
                                     : {NUM_BANKS{1'b0}};

      if (maint_addr_lo_write) begin
        maint_line_reg[MAINT_ADDR_LO_W-1:0] <= request_wdata[APB_DATA_W-1:LINE_OFFSET_W];
      end
      if (maint_addr_hi_write) begin
        maint_line_reg[LINE_ADDR_W-1:MAINT_ADDR_LO_W] <= request_wdata[MAINT_ADDR_HI_W-1:0];
      end

      if (maint_start) begin
        maint_busy_reg  <= 1'b1;
        maint_done_reg  <= 1'b0;
        maint_error_reg <= 1'b0;
        maint_flags_reg <= {MAINT_FLAGS_W{1'b0}};
        maint_cause_reg <= MAINT_CAUSE_NONE;
      end else if (maint_finished) begin
        maint_busy_reg  <= 1'b0;
        maint_done_reg  <= maint_answer_cause == MAINT_CAUSE_NONE;
        maint_error_reg <= maint_answer_cause != MAINT_CAUSE_NONE;
        maint_flags_reg <= maint_answer_flags;
        maint_cause_reg <= maint_answer_cause;
      end
    end
  end

  always @(posedge clk) begin
    if (maint_start) begin
      maint_op_reg <= request_wdata[MAINT_OP_W-1:0];
      maint_setway_reg <= maint_setway;
      maint_set_reg <= request_wdata[MAINT_SET_LSB+:SET_W];
      maint_way_reg <= request_wdata[MAINT_WAY_LSB+:WAY_W];
    end
    maint_answer_flags_reg <= s_maint_done_flags;
    maint_answer_cause_reg <= s_maint_done_cause;
  end

  // Outputs
  assign m_maint_valid = maint_valid_reg;
  assign m_maint_op = maint_op_reg;
  assign m_maint_setway = maint_setway_reg;
  assign m_maint_addr = maint_line_reg;
  assign m_maint_set = maint_set_reg;
  assign m_maint_way = maint_way_reg;

  assign m_pin_valid = pin_valid_reg;
  assign m_pin_unpin = pin_unpin_reg;
  assign m_pin_page = pin_page_reg;
  assign m_pin_bank = pin_bank_reg;
  assign m_query_valid = query_valid_reg;
  assign m_query_page = map_page_reg;

  assign running = running_reg;
  assign pin_page = pin_page_reg;
  assign pin_busy = pin_busy_reg;
  assign pin_done = pin_done_reg;
  assign pin_failed = pin_failed_reg;
  assign pin_cause = pin_cause_reg;
  assign map_done = map_done_reg;
  assign map_page = map_page_reg;
  assign map_cpn = map_cpn_reg;
  assign map_pin = map_pin_reg;
  assign map_err = map_err_reg;
  assign maint_line = maint_line_reg;
  assign maint_busy = maint_busy_reg;
  assign maint_done = maint_done_reg;
  assign maint_error = maint_error_reg;
  assign maint_flags = maint_flags_reg;
  assign maint_cause = maint_cause_reg;

endmodule
