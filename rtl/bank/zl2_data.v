// Bank data array.
// The array is four set-interleaved sub-banks on single-port RAMs, picked by
// set bits 1:0, and takes a read and a write of each issue lane in one cycle
// as long as all four fall in different sub-banks, which the scheduler
// guarantees. Every access is registered in front of each macro row and
// reaches the RAM one cycle later. Every 64-bit word carries a SECDED code,
// and each lane's read is corrected by its own decoder three cycles after the
// request. A corrected demand line can be queued for a scrub write, which
// takes a cycle where its sub-bank is otherwise unused.
module zl2_data #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024
) (
    clk,
    rst_n,
    rd_valid,
    rd_set,
    rd_way,
    rd_rsp_valid,
    rd_rsp_data,
    rd_rsp_corrected,
    rd_rsp_uncorrectable,
    wr_valid,
    wr_set,
    wr_way,
    wr_data,
    le_rd_valid,
    le_rd_set,
    le_rd_way,
    le_rd_poisoned,
    le_rd_rsp_valid,
    le_rd_rsp_data,
    le_rd_rsp_corrected,
    le_rd_rsp_uncorrectable,
    le_wr_valid,
    le_wr_set,
    le_wr_way,
    le_wr_data,
    scrub_enable,
    scrub_pending,
    m_ecc_corrected,
    m_ecc_uncorrectable,
    m_le_ecc_corrected,
    m_le_ecc_uncorrectable
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  // Lane D
  input rd_valid;
  input [SET_W-1:0] rd_set;
  input [WAY_W-1:0] rd_way;
  output rd_rsp_valid;
  output [LINE_BITS-1:0] rd_rsp_data;
  output rd_rsp_corrected;
  output rd_rsp_uncorrectable;
  input wr_valid;
  input [SET_W-1:0] wr_set;
  input [WAY_W-1:0] wr_way;
  input [LINE_BITS-1:0] wr_data;
  // Lane E
  input le_rd_valid;
  input [SET_W-1:0] le_rd_set;
  input [WAY_W-1:0] le_rd_way;
  input le_rd_poisoned;
  output le_rd_rsp_valid;
  output [LINE_BITS-1:0] le_rd_rsp_data;
  output le_rd_rsp_corrected;
  output le_rd_rsp_uncorrectable;
  input le_wr_valid;
  input [SET_W-1:0] le_wr_set;
  input [WAY_W-1:0] le_wr_way;
  input [LINE_BITS-1:0] le_wr_data;
  // Scrub and events
  input scrub_enable;
  output scrub_pending;
  output m_ecc_corrected;
  output m_ecc_uncorrectable;
  output m_le_ecc_corrected;
  output m_le_ecc_uncorrectable;

  localparam SUB_W = 2;
  localparam SUB_DEPTH = SETS / DATA_SUBBANKS * WAYS;
  localparam SUB_ADDR_W = $clog2(SUB_DEPTH);
  localparam LINE_ID_W = SET_W + WAY_W;
  localparam SCRUB_SLOTS = 2;
  localparam SCRUB_STORES = 3;
  localparam STORE_W = 2;

  // Line identifiers and sub-banks
  wire [LINE_ID_W-1:0] rd_line = {rd_set, rd_way};
  wire [LINE_ID_W-1:0] wr_line = {wr_set, wr_way};
  wire [LINE_ID_W-1:0] le_wr_line = {le_wr_set, le_wr_way};
  wire [SUB_W-1:0] rd_sub = rd_set[SUB_W-1:0];
  wire [SUB_W-1:0] wr_sub = wr_set[SUB_W-1:0];
  wire [SUB_W-1:0] le_rd_sub = le_rd_set[SUB_W-1:0];
  wire [SUB_W-1:0] le_wr_sub = le_wr_set[SUB_W-1:0];

  // Scrub queue, slot 0 is the head. The two slots point into three stores,
  // and the corrected line is written into the free store in every cycle, so
  // the line registers never wait for the late scrub issue.
  reg [SCRUB_SLOTS-1:0] scrub_valid_reg;
  reg [STORE_W-1:0] scrub_store_reg[0:SCRUB_SLOTS-1];
  reg [LINE_ID_W-1:0] store_line_reg[0:SCRUB_STORES-1];
  reg [LINE_BITS-1:0] store_data_reg[0:SCRUB_STORES-1];

  wire [STORE_W-1:0] head_store = scrub_store_reg[0];
  wire [STORE_W-1:0] second_store = scrub_store_reg[1];
  wire [LINE_ID_W-1:0] scrub_head_line = store_line_reg[head_store];
  wire [LINE_ID_W-1:0] scrub_second_line = store_line_reg[second_store];
  wire [LINE_BITS-1:0] scrub_head_data = store_data_reg[head_store];
  wire [SUB_W-1:0] scrub_head_sub = scrub_head_line[WAY_W+:SUB_W];
  wire scrub_sub_free = !(rd_valid && rd_sub == scrub_head_sub)
      && !(wr_valid && wr_sub == scrub_head_sub)
      && !(le_rd_valid && le_rd_sub == scrub_head_sub)
      && !(le_wr_valid && le_wr_sub == scrub_head_sub);
  wire scrub_head_cancel = scrub_valid_reg[0]
      && ((wr_valid && wr_line == scrub_head_line)
      || (le_wr_valid && le_wr_line == scrub_head_line));
  // The queue is dropped in reset, so no scrub write may start in that cycle.
  wire scrub_ready = rst_n && scrub_valid_reg[0] && !scrub_head_cancel;
  wire scrub_issue = scrub_ready && scrub_sub_free;

  // Write encoding, one encoder set per write source
  wire [LINE_ECC_BITS-1:0] wr_code;
  wire [LINE_ECC_BITS-1:0] le_wr_code;
  wire [LINE_ECC_BITS-1:0] scrub_code;

  genvar s;
  genvar w;
  generate
    for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_enc
      zl2_secded_enc u_enc_wr (
          .data(wr_data[w*ECC_WORD_W+:ECC_WORD_W]),
          .code(wr_code[w*ECC_CODE_W+:ECC_CODE_W])
      );
      zl2_secded_enc u_enc_le (
          .data(le_wr_data[w*ECC_WORD_W+:ECC_WORD_W]),
          .code(le_wr_code[w*ECC_CODE_W+:ECC_CODE_W])
      );
      zl2_secded_enc u_enc_scrub (
          .data(scrub_head_data[w*ECC_WORD_W+:ECC_WORD_W]),
          .code(scrub_code[w*ECC_CODE_W+:ECC_CODE_W])
      );
    end
  endgenerate

  // Sub-bank ports
  wire [LINE_ECC_BITS-1:0] sub_rdata[0:DATA_SUBBANKS-1];

  generate
    for (s = 0; s < DATA_SUBBANKS; s = s + 1) begin : g_sub
      wire rd_here = rd_valid && rd_sub == s;
      wire wr_here = wr_valid && wr_sub == s;
      wire le_rd_here = le_rd_valid && le_rd_sub == s;
      wire le_wr_here = le_wr_valid && le_wr_sub == s;
      wire lane_here = rd_here || wr_here || le_rd_here || le_wr_here;

      // The scrub takes its sub-bank only when no lane uses it. We decide
      // that again per sub-bank rather than from scrub_issue, so that the
      // read valid from the stage C decision enters the row enables last.
      wire scrub_wants = scrub_ready && scrub_head_sub == s;
      wire scrub_here = scrub_wants && !lane_here;

      // Held low in reset, which clears the RAM's row enables
      wire sub_en = rst_n && (lane_here || scrub_wants);
      wire sub_we = wr_here || le_wr_here || scrub_here;
      wire [LINE_ECC_BITS-1:0] sub_wdata = wr_here ? wr_code : le_wr_here ? le_wr_code : scrub_code;
      wire [SUB_ADDR_W-1:0] sub_addr = rd_here ? {rd_set[SET_W-1:SUB_W], rd_way}
          : wr_here ? {wr_set[SET_W-1:SUB_W], wr_way}
          : le_rd_here ? {le_rd_set[SET_W-1:SUB_W], le_rd_way}
          : le_wr_here ? {le_wr_set[SET_W-1:SUB_W], le_wr_way}
          : {scrub_head_line[LINE_ID_W-1:WAY_W+SUB_W], scrub_head_line[WAY_W-1:0]};

      zl2_ram_sp #(
          .WIDTH(LINE_ECC_BITS),
          .DEPTH(SUB_DEPTH),
          .INPUT_REG(1)
      ) u_ram (
          .clk  (clk),
          .en   (sub_en),
          .we   (sub_we),
          .addr (sub_addr),
          .wdata(sub_wdata),
          .rdata(sub_rdata[s])
      );
    end
  endgenerate

  // Read stage 1, RAM access
  reg rd_issue_valid_reg;
  reg [SUB_W-1:0] rd_issue_sub_reg;
  reg [LINE_ID_W-1:0] rd_issue_line_reg;
  reg le_issue_valid_reg;
  reg le_issue_poisoned_reg;
  reg [SUB_W-1:0] le_issue_sub_reg;
  reg wr_issue_valid_reg;
  reg [LINE_ID_W-1:0] wr_issue_line_reg;
  reg le_wr_issue_valid_reg;
  reg [LINE_ID_W-1:0] le_wr_issue_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_issue_valid_reg <= 1'b0;
      le_issue_valid_reg <= 1'b0;
      wr_issue_valid_reg <= 1'b0;
      le_wr_issue_valid_reg <= 1'b0;
    end else begin
      rd_issue_valid_reg <= rd_valid;
      le_issue_valid_reg <= le_rd_valid;
      wr_issue_valid_reg <= wr_valid;
      le_wr_issue_valid_reg <= le_wr_valid;
    end
    rd_issue_sub_reg <= rd_sub;
    rd_issue_line_reg <= rd_line;
    le_issue_sub_reg <= le_rd_sub;
    le_issue_poisoned_reg <= le_rd_poisoned;
    wr_issue_line_reg <= wr_line;
    le_wr_issue_line_reg <= le_wr_line;
  end

  // Read stage 2, RAM output
  reg rd_stage_valid_reg;
  reg [SUB_W-1:0] rd_stage_sub_reg;
  reg [LINE_ID_W-1:0] rd_stage_line_reg;
  reg le_stage_valid_reg;
  reg le_stage_poisoned_reg;
  reg [SUB_W-1:0] le_stage_sub_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_stage_valid_reg <= 1'b0;
      le_stage_valid_reg <= 1'b0;
    end else begin
      rd_stage_valid_reg <= rd_issue_valid_reg;
      le_stage_valid_reg <= le_issue_valid_reg;
    end
    rd_stage_sub_reg <= rd_issue_sub_reg;
    rd_stage_line_reg <= rd_issue_line_reg;
    le_stage_sub_reg <= le_issue_sub_reg;
    le_stage_poisoned_reg <= le_issue_poisoned_reg;
  end

  // Correction, one decoder set per lane
  wire [LINE_ECC_BITS-1:0] rd_code = sub_rdata[rd_stage_sub_reg];
  wire [LINE_ECC_BITS-1:0] le_code = sub_rdata[le_stage_sub_reg];
  wire [LINE_BITS-1:0] rd_fixed;
  wire [LINE_BITS-1:0] le_fixed;
  wire [ECC_WORDS-1:0] word_corrected;
  wire [ECC_WORDS-1:0] word_uncorrectable;
  wire [ECC_WORDS-1:0] le_word_corrected;
  wire [ECC_WORDS-1:0] le_word_uncorrectable;

  generate
    for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_dec
      zl2_secded_dec u_dec (
          .code(rd_code[w*ECC_CODE_W+:ECC_CODE_W]),
          .data(rd_fixed[w*ECC_WORD_W+:ECC_WORD_W]),
          .corrected(word_corrected[w]),
          .uncorrectable(word_uncorrectable[w])
      );
      zl2_secded_dec u_dec_le (
          .code(le_code[w*ECC_CODE_W+:ECC_CODE_W]),
          .data(le_fixed[w*ECC_WORD_W+:ECC_WORD_W]),
          .corrected(le_word_corrected[w]),
          .uncorrectable(le_word_uncorrectable[w])
      );
    end
  endgenerate

  // A line with any uncorrectable word is reported only as uncorrectable and
  // is never scrubbed, because rewriting it would give the bad data a clean code.
  wire rd_uncorrectable = |word_uncorrectable;
  wire rd_corrected = |word_corrected && !rd_uncorrectable;
  wire le_uncorrectable = |le_word_uncorrectable;
  wire le_corrected = |le_word_corrected && !le_uncorrectable;

  // A write to the line one or two cycles after its read would be overwritten
  // by the scrub.
  wire scrub_offer = rd_stage_valid_reg && rd_corrected && scrub_enable
      && !(wr_valid && wr_line == rd_stage_line_reg)
      && !(wr_issue_valid_reg && wr_issue_line_reg == rd_stage_line_reg)
      && !(le_wr_valid && le_wr_line == rd_stage_line_reg)
      && !(le_wr_issue_valid_reg && le_wr_issue_line_reg == rd_stage_line_reg);

  // Read responses
  reg rsp_valid_reg;
  reg rsp_corrected_reg;
  reg rsp_uncorrectable_reg;
  reg [LINE_BITS-1:0] rsp_data_reg;
  reg le_rsp_valid_reg;
  reg le_rsp_corrected_reg;
  reg le_rsp_uncorrectable_reg;
  reg le_rsp_poisoned_reg;
  reg [LINE_BITS-1:0] le_rsp_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_corrected_reg <= 1'b0;
      rsp_uncorrectable_reg <= 1'b0;
      le_rsp_valid_reg <= 1'b0;
      le_rsp_corrected_reg <= 1'b0;
      le_rsp_uncorrectable_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= rd_stage_valid_reg;
      rsp_corrected_reg <= rd_stage_valid_reg && rd_corrected;
      rsp_uncorrectable_reg <= rd_stage_valid_reg && rd_uncorrectable;
      le_rsp_valid_reg <= le_stage_valid_reg;
      le_rsp_corrected_reg <= le_stage_valid_reg && le_corrected;
      le_rsp_uncorrectable_reg <= le_stage_valid_reg && le_uncorrectable;
    end
    rsp_data_reg <= rd_fixed;
    le_rsp_data_reg <= le_fixed;
    le_rsp_poisoned_reg <= le_stage_poisoned_reg;
  end

  assign rd_rsp_valid = rsp_valid_reg;
  assign rd_rsp_data = rsp_data_reg;
  assign rd_rsp_corrected = rsp_corrected_reg;
  assign rd_rsp_uncorrectable = rsp_uncorrectable_reg;
  assign le_rd_rsp_valid = le_rsp_valid_reg;
  assign le_rd_rsp_data = le_rsp_data_reg;
  assign le_rd_rsp_corrected = le_rsp_corrected_reg;
  assign le_rd_rsp_uncorrectable = le_rsp_uncorrectable_reg;

  // ECC events, one per lane. A lane-E line that was already poisoned is
  // not a new error and is not counted.
  assign m_ecc_corrected = rsp_corrected_reg;
  assign m_ecc_uncorrectable = rsp_uncorrectable_reg;
  assign m_le_ecc_corrected = le_rsp_corrected_reg;
  assign m_le_ecc_uncorrectable = le_rsp_uncorrectable_reg && !le_rsp_poisoned_reg;

  // Scrub queue update
  wire scrub_keep_0 = scrub_valid_reg[0] && !scrub_issue && !scrub_head_cancel;
  wire scrub_keep_1 = scrub_valid_reg[1] && !(wr_valid && wr_line == scrub_second_line)
      && !(le_wr_valid && le_wr_line == scrub_second_line);
  wire scrub_push = scrub_offer && !(scrub_keep_0 && scrub_keep_1);

  // Free store
  wire store_0_used = (scrub_valid_reg[0] && head_store == 2'd0)
      || (scrub_valid_reg[1] && second_store == 2'd0);
  wire store_1_used = (scrub_valid_reg[0] && head_store == 2'd1)
      || (scrub_valid_reg[1] && second_store == 2'd1);
  wire [STORE_W-1:0] free_store = !store_0_used ? 2'd0 : !store_1_used ? 2'd1 : 2'd2;

  reg [SCRUB_SLOTS-1:0] scrub_valid_next;
  reg [STORE_W-1:0] scrub_store_next[0:SCRUB_SLOTS-1];

  always @(*) begin
    scrub_valid_next = 2'b00;
    scrub_store_next[0] = head_store;
    scrub_store_next[1] = second_store;

    if (scrub_keep_0) begin
      scrub_valid_next[0] = 1'b1;
      if (scrub_keep_1) begin
        scrub_valid_next[1] = 1'b1;
      end else if (scrub_push) begin
        scrub_valid_next[1] = 1'b1;
        scrub_store_next[1] = free_store;
      end
    end else if (scrub_keep_1) begin
      scrub_valid_next[0] = 1'b1;
      scrub_store_next[0] = second_store;
      if (scrub_push) begin
        scrub_valid_next[1] = 1'b1;
        scrub_store_next[1] = free_store;
      end
    end else if (scrub_push) begin
      scrub_valid_next[0] = 1'b1;
      scrub_store_next[0] = free_store;
    end
  end

  always @(posedge clk) begin : scrub_state
    integer i;
    if (!rst_n) begin
      scrub_valid_reg <= 2'b00;
      scrub_store_reg[0] <= {STORE_W{1'b0}};
      scrub_store_reg[1] <= {STORE_W{1'b0}};
    end else begin
      scrub_valid_reg <= scrub_valid_next;
      scrub_store_reg[0] <= scrub_store_next[0];
      scrub_store_reg[1] <= scrub_store_next[1];
    end
    for (i = 0; i < SCRUB_STORES; i = i + 1) begin
      if (free_store == i[STORE_W-1:0]) begin
        store_line_reg[i] <= rd_stage_line_reg;
        store_data_reg[i] <= rd_fixed;
      end
    end
  end

  assign scrub_pending = |scrub_valid_reg;

endmodule
