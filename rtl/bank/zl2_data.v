// Bank data array.
// The array is two set-interleaved halves on single-port RAMs, picked by set
// bit 0, so a read and a write to different halves go in one cycle. Every
// access is registered in front of each macro row and reaches the RAM one
// cycle later. Every 64-bit word carries a SECDED code, and a read is
// corrected on its way out three cycles after the request. A corrected line
// can be queued for a scrub write, which takes a cycle where its half is
// otherwise unused.
module zl2_data #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    // Part of every bank unit's parameter list, not needed here
    /* verilator lint_off UNUSEDPARAM */
    parameter BANK_ID = 0
    /* verilator lint_on UNUSEDPARAM */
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
    scrub_enable,
    scrub_pending,
    m_ecc_corrected,
    m_ecc_uncorrectable
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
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
  input scrub_enable;
  output scrub_pending;
  output m_ecc_corrected;
  output m_ecc_uncorrectable;

  localparam HALF_DEPTH = SETS / DATA_HALVES * WAYS;
  localparam HALF_ADDR_W = $clog2(HALF_DEPTH);
  localparam LINE_ID_W = SET_W + WAY_W;
  localparam SCRUB_SLOTS = 2;

  // Line identifiers and half addresses
  wire [LINE_ID_W-1:0] rd_line = {rd_set, rd_way};
  wire [LINE_ID_W-1:0] wr_line = {wr_set, wr_way};
  wire rd_half = rd_set[0];
  wire wr_half = wr_set[0];

  // Scrub queue, slot 0 is the head
  reg [SCRUB_SLOTS-1:0] scrub_valid_reg;
  reg [LINE_ID_W-1:0] scrub_line_reg[0:SCRUB_SLOTS-1];
  reg [LINE_BITS-1:0] scrub_data_reg[0:SCRUB_SLOTS-1];

  wire [LINE_ID_W-1:0] scrub_head_line = scrub_line_reg[0];
  wire scrub_head_half = scrub_head_line[WAY_W];
  wire scrub_half_free = !(rd_valid && rd_half == scrub_head_half)
      && !(wr_valid && wr_half == scrub_head_half);
  wire scrub_head_cancel = scrub_valid_reg[0] && wr_valid && wr_line == scrub_head_line;
  // The queue is dropped in reset, so no scrub write may start in that cycle.
  wire scrub_issue = rst_n && scrub_valid_reg[0] && scrub_half_free && !scrub_head_cancel;

  // Write encoding, one encoder set per half
  wire [LINE_BITS-1:0] half_wdata_raw[0:DATA_HALVES-1];
  wire [LINE_ECC_BITS-1:0] half_wdata[0:DATA_HALVES-1];
  wire [LINE_ECC_BITS-1:0] half_rdata[0:DATA_HALVES-1];
  wire [DATA_HALVES-1:0] half_en;
  wire [DATA_HALVES-1:0] half_we;
  wire [HALF_ADDR_W-1:0] half_addr[0:DATA_HALVES-1];

  genvar h;
  genvar w;
  generate
    for (h = 0; h < DATA_HALVES; h = h + 1) begin : g_half
      wire rd_here = rd_valid && rd_half == h;
      wire wr_here = wr_valid && wr_half == h;
      wire scrub_here = scrub_issue && scrub_head_half == h;

      // Held low in reset, which clears the RAM's row enables
      assign half_en[h] = rst_n && (rd_here || wr_here || scrub_here);
      assign half_we[h] = wr_here || scrub_here;
      assign half_wdata_raw[h] = wr_here ? wr_data : scrub_data_reg[0];
      assign half_addr[h] = rd_here ? {rd_set[SET_W-1:1], rd_way}
          : wr_here ? {wr_set[SET_W-1:1], wr_way}
          : {scrub_head_line[LINE_ID_W-1:WAY_W+1], scrub_head_line[WAY_W-1:0]};

      for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_enc
        zl2_secded_enc u_enc (
            .data(half_wdata_raw[h][w*ECC_WORD_W+:ECC_WORD_W]),
            .code(half_wdata[h][w*ECC_CODE_W+:ECC_CODE_W])
        );
      end

      zl2_ram_sp #(
          .WIDTH(LINE_ECC_BITS),
          .DEPTH(HALF_DEPTH),
          .INPUT_REG(1)
      ) u_ram (
          .clk  (clk),
          .en   (half_en[h]),
          .we   (half_we[h]),
          .addr (half_addr[h]),
          .wdata(half_wdata[h]),
          .rdata(half_rdata[h])
      );
    end
  endgenerate

  // Read stage 1, RAM access
  reg rd_issue_valid_reg;
  reg rd_issue_half_reg;
  reg [LINE_ID_W-1:0] rd_issue_line_reg;
  reg wr_issue_valid_reg;
  reg [LINE_ID_W-1:0] wr_issue_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_issue_valid_reg <= 1'b0;
      wr_issue_valid_reg <= 1'b0;
    end else begin
      rd_issue_valid_reg <= rd_valid;
      wr_issue_valid_reg <= wr_valid;
    end
    rd_issue_half_reg <= rd_half;
    rd_issue_line_reg <= rd_line;
    wr_issue_line_reg <= wr_line;
  end

  // Read stage 2, RAM output
  reg rd_stage_valid_reg;
  reg rd_stage_half_reg;
  reg [LINE_ID_W-1:0] rd_stage_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_stage_valid_reg <= 1'b0;
    end else begin
      rd_stage_valid_reg <= rd_issue_valid_reg;
    end
    rd_stage_half_reg <= rd_issue_half_reg;
    rd_stage_line_reg <= rd_issue_line_reg;
  end

  // Correction
  wire [LINE_ECC_BITS-1:0] rd_code = half_rdata[rd_stage_half_reg];
  wire [LINE_BITS-1:0] rd_fixed;
  wire [ECC_WORDS-1:0] word_corrected;
  wire [ECC_WORDS-1:0] word_uncorrectable;

  generate
    for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_dec
      zl2_secded_dec u_dec (
          .code(rd_code[w*ECC_CODE_W+:ECC_CODE_W]),
          .data(rd_fixed[w*ECC_WORD_W+:ECC_WORD_W]),
          .corrected(word_corrected[w]),
          .uncorrectable(word_uncorrectable[w])
      );
    end
  endgenerate

  // A line with any uncorrectable word is reported only as uncorrectable and
  // is never scrubbed, because rewriting it would give the bad data a clean code.
  wire rd_uncorrectable = |word_uncorrectable;
  wire rd_corrected = |word_corrected && !rd_uncorrectable;

  // A write to the line one or two cycles after its read would be overwritten
  // by the scrub.
  wire scrub_offer = rd_stage_valid_reg && rd_corrected && scrub_enable
      && !(wr_valid && wr_line == rd_stage_line_reg)
      && !(wr_issue_valid_reg && wr_issue_line_reg == rd_stage_line_reg);

  // Read response
  reg rsp_valid_reg;
  reg rsp_corrected_reg;
  reg rsp_uncorrectable_reg;
  reg [LINE_BITS-1:0] rsp_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_corrected_reg <= 1'b0;
      rsp_uncorrectable_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= rd_stage_valid_reg;
      rsp_corrected_reg <= rd_stage_valid_reg && rd_corrected;
      rsp_uncorrectable_reg <= rd_stage_valid_reg && rd_uncorrectable;
    end
    rsp_data_reg <= rd_fixed;
  end

  assign rd_rsp_valid = rsp_valid_reg;
  assign rd_rsp_data = rsp_data_reg;
  assign rd_rsp_corrected = rsp_corrected_reg;
  assign rd_rsp_uncorrectable = rsp_uncorrectable_reg;
  assign m_ecc_corrected = rsp_corrected_reg;
  assign m_ecc_uncorrectable = rsp_uncorrectable_reg;

  // Scrub queue update
  wire scrub_keep_0 = scrub_valid_reg[0] && !scrub_issue && !scrub_head_cancel;
  wire scrub_keep_1 = scrub_valid_reg[1] && !(wr_valid && wr_line == scrub_line_reg[1]);
  wire scrub_push = scrub_offer && !(scrub_keep_0 && scrub_keep_1);

  reg [SCRUB_SLOTS-1:0] scrub_valid_next;
  reg [LINE_ID_W-1:0] scrub_line_next[0:SCRUB_SLOTS-1];
  reg [LINE_BITS-1:0] scrub_data_next[0:SCRUB_SLOTS-1];

  always @(*) begin
    scrub_valid_next = 2'b00;
    scrub_line_next[0] = scrub_line_reg[0];
    scrub_line_next[1] = scrub_line_reg[1];
    scrub_data_next[0] = scrub_data_reg[0];
    scrub_data_next[1] = scrub_data_reg[1];

    if (scrub_keep_0) begin
      scrub_valid_next[0] = 1'b1;
      if (scrub_keep_1) begin
        scrub_valid_next[1] = 1'b1;
      end else if (scrub_push) begin
        scrub_valid_next[1] = 1'b1;
        scrub_line_next[1] = rd_stage_line_reg;
        scrub_data_next[1] = rd_fixed;
      end
    end else if (scrub_keep_1) begin
      scrub_valid_next[0] = 1'b1;
      scrub_line_next[0] = scrub_line_reg[1];
      scrub_data_next[0] = scrub_data_reg[1];
      if (scrub_push) begin
        scrub_valid_next[1] = 1'b1;
        scrub_line_next[1] = rd_stage_line_reg;
        scrub_data_next[1] = rd_fixed;
      end
    end else if (scrub_push) begin
      scrub_valid_next[0] = 1'b1;
      scrub_line_next[0] = rd_stage_line_reg;
      scrub_data_next[0] = rd_fixed;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_valid_reg <= 2'b00;
    end else begin
      scrub_valid_reg <= scrub_valid_next;
    end
    scrub_line_reg[0] <= scrub_line_next[0];
    scrub_line_reg[1] <= scrub_line_next[1];
    scrub_data_reg[0] <= scrub_data_next[0];
    scrub_data_reg[1] <= scrub_data_next[1];
  end

  assign scrub_pending = |scrub_valid_reg;

endmodule
