// Proof harness of zl2_tagdir_array: a set word read back is legal
module zl2_tagdir_array_formal #(
    parameter NUM_BANKS = 2,
    parameter BANK_BYTES = 65536,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 16
) (
    input clk,
    input rst_n,
    input rd_valid,
    input le_rd_valid,
    input wr_valid,
    input le_wr_valid
);

  `include "zl2_defs.vh"

  // The array moves whole set words and never looks inside them, so every
  // bit of a word takes the same path. A word of one entry's valid, sharer
  // and owner bits therefore stands for every entry of the real word.
  localparam WORD_W = NUM_CORES + 2;
  localparam WBUF_DEPTH = 12;
  localparam WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);

  (* anyseq *) reg [SET_W-1:0] rd_set;
  (* anyseq *) reg [SET_W-1:0] le_rd_set;
  (* anyseq *) reg [SET_W-1:0] wr_set;
  (* anyseq *) reg [SET_W-1:0] le_wr_set;
  (* anyseq *) reg [WORD_W-1:0] wr_word;
  (* anyseq *) reg [WORD_W-1:0] le_wr_word;

  function automatic word_legal;
    input [WORD_W-1:0] word;
    reg [NUM_CORES-1:0] sharers;
    reg owner;
    begin
      sharers = word[1+:NUM_CORES];
      owner = word[WORD_W-1];
      word_legal = (word[0] || (sharers == {NUM_CORES{1'b0}} && !owner))
          && (!owner || (sharers != {NUM_CORES{1'b0}}
                         && (sharers & (sharers - 1'b1)) == {NUM_CORES{1'b0}}));
    end
  endfunction

  // Reset in the first cycle only
  reg first_reg = 1'b1;
  reg second_reg = 1'b0;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    second_reg <= first_reg;
  end

  always @(*) begin
    if (first_reg) assume (!rst_n);
    else assume (rst_n);
  end

  wire init_done;
  wire [WORD_W-1:0] rd_word;
  wire [WORD_W-1:0] le_rd_word;
  wire [WBUF_COUNT_W-1:0] wbuf_count;

  zl2_tagdir_array #(
      .NUM_BANKS(NUM_BANKS),
      .BANK_BYTES(BANK_BYTES),
      .RING_DATA_W(RING_DATA_W),
      .REMAP_ENTRIES(REMAP_ENTRIES),
      .SET_WORD_W(WORD_W),
      .WBUF_DEPTH(WBUF_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_word(rd_word),
      .le_rd_valid(le_rd_valid),
      .le_rd_set(le_rd_set),
      .le_rd_word(le_rd_word),
      .wr_valid(wr_valid),
      .wr_set(wr_set),
      .wr_word(wr_word),
      .le_wr_valid(le_wr_valid),
      .le_wr_set(le_wr_set),
      .le_wr_word(le_wr_word),
      .wbuf_count(wbuf_count)
  );

  // The scheduler picks only after the init sweep, and the pipeline writes
  // only legal words
  always @(*) begin
    if (!init_done) assume (!rd_valid && !le_rd_valid && !wr_valid && !le_wr_valid);
    if (wr_valid) assume (word_legal(wr_word));
    if (le_wr_valid) assume (word_legal(le_wr_word));
  end

  reg rd_valid_reg;
  reg le_rd_valid_reg;
  reg init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      le_rd_valid_reg <= 1'b0;
      init_done_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_valid;
      le_rd_valid_reg <= le_rd_valid;
      init_done_reg <= init_done;
    end
  end

  // The pipe task assumes the ready signal behaves so
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      read_word_legal : assert (!rd_valid_reg || word_legal(rd_word));
      lane_e_read_word_legal : assert (!le_rd_valid_reg || word_legal(le_rd_word));
      not_ready_after_reset : assert (!second_reg || !init_done);
      ready_stays : assert (!init_done_reg || init_done);
    end
  end

  // Reachability: an owned line read back from the staged write, and from a
  // sub-bank once the buffer has drained
  wire rd_owned = rd_valid_reg && rd_word[0] && rd_word[WORD_W-1];
  wire wr_owned = wr_valid && wr_word[0] && wr_word[WORD_W-1];
  reg [1:0] owned_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_age_reg <= 2'd0;
    end else if (wr_owned && owned_age_reg == 2'd0) begin
      owned_age_reg <= 2'd1;
    end else if (owned_age_reg != 2'd0 && owned_age_reg != 2'd3) begin
      owned_age_reg <= owned_age_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      owned_from_stage : cover (rd_owned && owned_age_reg == 2'd2);
      owned_from_ram : cover (rd_owned && wbuf_count == {WBUF_COUNT_W{1'b0}});
      lane_e_owned : cover (le_rd_valid_reg && le_rd_word[0] && le_rd_word[WORD_W-1]);
    end
  end

endmodule
