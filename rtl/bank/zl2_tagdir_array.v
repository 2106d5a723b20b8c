// Tag and directory array in four set-interleaved single-port sub-banks.
// It takes a read from each issue lane per cycle, in different sub-banks, and
// reads always win their sub-bank. The writes of both lanes go into a write
// buffer that drains into every sub-bank left idle by the reads, and each
// read is merged with the buffer a cycle later. After reset the valid bits
// are cleared by a sweep that writes one set in every sub-bank per cycle.
module zl2_tagdir_array #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter SET_WORD_W = 736,
    parameter WBUF_DEPTH = 12
) (
    clk,
    rst_n,
    init_done,
    rd_valid,
    rd_set,
    rd_word,
    le_rd_valid,
    le_rd_set,
    le_rd_word,
    wr_valid,
    wr_set,
    wr_word,
    le_wr_valid,
    le_wr_set,
    le_wr_word,
    wbuf_count
);

  `include "zl2_defs.vh"

  localparam WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);

  input clk;
  input rst_n;
  output init_done;
  input rd_valid;
  input [SET_W-1:0] rd_set;
  output [SET_WORD_W-1:0] rd_word;
  input le_rd_valid;
  input [SET_W-1:0] le_rd_set;
  output [SET_WORD_W-1:0] le_rd_word;
  input wr_valid;
  input [SET_W-1:0] wr_set;
  input [SET_WORD_W-1:0] wr_word;
  input le_wr_valid;
  input [SET_W-1:0] le_wr_set;
  input [SET_WORD_W-1:0] le_wr_word;
  output [WBUF_COUNT_W-1:0] wbuf_count;

  localparam SUB_W = 2;
  localparam SUB_DEPTH = SETS / TAG_SUBBANKS;
  localparam SUB_ADDR_W = SET_W - SUB_W;

  // Init sweep
  reg sweep_busy_reg;
  reg [SUB_ADDR_W-1:0] sweep_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy_reg <= 1'b1;
      sweep_addr_reg <= {SUB_ADDR_W{1'b0}};
    end else if (sweep_busy_reg) begin
      sweep_addr_reg <= sweep_addr_reg + 1'b1;
      if (sweep_addr_reg == {SUB_ADDR_W{1'b1}}) begin
        sweep_busy_reg <= 1'b0;
      end
    end
  end

  assign init_done = !sweep_busy_reg;

  // Write buffer
  reg [WBUF_DEPTH-1:0] wbuf_valid_reg;
  reg [SET_W-1:0] wbuf_set_reg[0:WBUF_DEPTH-1];
  reg [SET_WORD_W-1:0] wbuf_word_reg[0:WBUF_DEPTH-1];

  wire [SUB_W-1:0] rd_sub = rd_set[SUB_W-1:0];
  wire [SUB_W-1:0] le_rd_sub = le_rd_set[SUB_W-1:0];

  // Drain choice, the first buffered entry of each sub-bank. It is made from
  // the buffer alone and the read only masks its own sub-bank at the end, to
  // keep the read set off the long select chain into the macro inputs.
  reg [TAG_SUBBANKS*WBUF_DEPTH-1:0] drain_first;
  reg [TAG_SUBBANKS-1:0] sub_has;
  reg [TAG_SUBBANKS-1:0] sub_read;
  reg [WBUF_DEPTH-1:0] drain;
  reg [WBUF_DEPTH-1:0] wr_hit;
  reg [WBUF_DEPTH-1:0] free_pick;
  reg wr_placed;
  reg [WBUF_DEPTH-1:0] le_wr_hit;
  reg [WBUF_DEPTH-1:0] le_free_pick;
  reg le_wr_placed;

  always @(*) begin : drain_choice
    integer i;
    integer s;
    drain = {WBUF_DEPTH{1'b0}};
    drain_first = {(TAG_SUBBANKS * WBUF_DEPTH) {1'b0}};
    for (s = 0; s < TAG_SUBBANKS; s = s + 1) begin
      sub_has[s] = 1'b0;
      sub_read[s] = (rd_valid && rd_sub == s[SUB_W-1:0]) || (le_rd_valid && le_rd_sub == s[SUB_W-1:0]);
      for (i = 0; i < WBUF_DEPTH; i = i + 1) begin
        if (wbuf_valid_reg[i] && wbuf_set_reg[i][SUB_W-1:0] == s[SUB_W-1:0] && !sub_has[s]) begin
          drain_first[s*WBUF_DEPTH+i] = 1'b1;
          sub_has[s] = 1'b1;
        end
      end
      if (!sub_read[s]) begin
        drain = drain | drain_first[s*WBUF_DEPTH+:WBUF_DEPTH];
      end
    end
  end

  // The tag pipeline registers its writes a cycle after stage C, and such a
  // staged write counts as a buffer entry and is merged into reads like one.
  // The two lanes' writes of one cycle are always in different sets. A new
  // write to a set already buffered replaces that entry in place, so
  // the buffer never holds two versions of one set. The lane-E write takes
  // the first free entry after the one that the lane-D write takes.
  always @(*) begin : write_placement
    integer i;
    wr_hit = {WBUF_DEPTH{1'b0}};
    free_pick = {WBUF_DEPTH{1'b0}};
    wr_placed = 1'b0;
    le_wr_hit = {WBUF_DEPTH{1'b0}};
    le_free_pick = {WBUF_DEPTH{1'b0}};
    le_wr_placed = 1'b0;
    for (i = 0; i < WBUF_DEPTH; i = i + 1) begin
      if (wbuf_valid_reg[i] && wbuf_set_reg[i] == wr_set) begin
        wr_hit[i] = wr_valid;
      end
      if (wbuf_valid_reg[i] && wbuf_set_reg[i] == le_wr_set) begin
        le_wr_hit[i] = le_wr_valid;
      end
    end
    for (i = 0; i < WBUF_DEPTH; i = i + 1) begin
      if (wr_valid && !wbuf_valid_reg[i] && !wr_placed && !(|wr_hit)) begin
        free_pick[i] = 1'b1;
        wr_placed = 1'b1;
      end else if (!wbuf_valid_reg[i] && !le_wr_placed && !(|le_wr_hit)) begin
        le_free_pick[i] = le_wr_valid;
        le_wr_placed = 1'b1;
      end
    end
  end

  always @(posedge clk) begin : write_buffer
    integer i;
    if (!rst_n) begin
      wbuf_valid_reg <= {WBUF_DEPTH{1'b0}};
    end else begin
      for (i = 0; i < WBUF_DEPTH; i = i + 1) begin
        if (wr_hit[i] || free_pick[i] || le_wr_hit[i] || le_free_pick[i]) begin
          wbuf_valid_reg[i] <= 1'b1;
        end else if (drain[i]) begin
          wbuf_valid_reg[i] <= 1'b0;
        end
      end
    end
    for (i = 0; i < WBUF_DEPTH; i = i + 1) begin
      if (wr_hit[i] || free_pick[i]) begin
        wbuf_set_reg[i]  <= wr_set;
        wbuf_word_reg[i] <= wr_word;
      end else if (le_wr_hit[i] || le_free_pick[i]) begin
        wbuf_set_reg[i]  <= le_wr_set;
        wbuf_word_reg[i] <= le_wr_word;
      end
    end
  end

  reg [WBUF_COUNT_W-1:0] count;
  always @(*) begin : buffer_count
    integer i;
    count = {{(WBUF_COUNT_W - 1) {1'b0}}, wr_valid}
        + {{(WBUF_COUNT_W - 1) {1'b0}}, le_wr_valid};
    for (i = 0; i < WBUF_DEPTH; i = i + 1) begin
      count = count + {{(WBUF_COUNT_W - 1) {1'b0}}, wbuf_valid_reg[i]};
    end
  end

  assign wbuf_count = count;

  // Sub-bank ports
  reg  [TAG_SUBBANKS-1:0] sub_en;
  reg  [TAG_SUBBANKS-1:0] sub_we;
  reg  [  SUB_ADDR_W-1:0] sub_addr [0:TAG_SUBBANKS-1];
  reg  [  SET_WORD_W-1:0] sub_wdata[0:TAG_SUBBANKS-1];
  wire [  SET_WORD_W-1:0] sub_rdata[0:TAG_SUBBANKS-1];

  always @(*) begin : sub_bank_ports
    integer i;
    integer s;
    for (s = 0; s < TAG_SUBBANKS; s = s + 1) begin
      sub_en[s] = sweep_busy_reg;
      sub_we[s] = sweep_busy_reg;
      sub_addr[s] = sweep_addr_reg;
      sub_wdata[s] = {SET_WORD_W{1'b0}};
      for (i = 0; i < WBUF_DEPTH; i = i + 1) begin
        if (drain_first[s*WBUF_DEPTH+i] && (!sweep_busy_reg || !sub_read[s])) begin
          sub_wdata[s] = wbuf_word_reg[i];
        end
      end
      if (sub_read[s]) begin
        if (!sweep_busy_reg) begin
          sub_en[s] = 1'b1;
          sub_addr[s] = (rd_valid && rd_sub == s[SUB_W-1:0])
              ? rd_set[SET_W-1:SUB_W] : le_rd_set[SET_W-1:SUB_W];
        end
      end else begin
        for (i = 0; i < WBUF_DEPTH; i = i + 1) begin
          if (drain_first[s*WBUF_DEPTH+i]) begin
            sub_en[s]   = 1'b1;
            sub_we[s]   = 1'b1;
            sub_addr[s] = wbuf_set_reg[i][SET_W-1:SUB_W];
          end
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < TAG_SUBBANKS; g = g + 1) begin : g_sub
      zl2_ram_sp #(
          .WIDTH(SET_WORD_W),
          .DEPTH(SUB_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (sub_en[g]),
          .we   (sub_we[g]),
          .addr (sub_addr[g]),
          .wdata(sub_wdata[g]),
          .rdata(sub_rdata[g])
      );
    end
  endgenerate

  // Read merge, one per lane
  reg [SET_W-1:0] rd_set_reg;
  reg [SET_W-1:0] le_rd_set_reg;
  reg [SET_WORD_W-1:0] merged;
  reg [SET_WORD_W-1:0] le_merged;

  always @(posedge clk) begin
    rd_set_reg <= rd_set;
    le_rd_set_reg <= le_rd_set;
  end

  always @(*) begin : read_merge
    integer i;
    merged = sub_rdata[rd_set_reg[SUB_W-1:0]];
    le_merged = sub_rdata[le_rd_set_reg[SUB_W-1:0]];
    for (i = 0; i < WBUF_DEPTH; i = i + 1) begin
      if (wbuf_valid_reg[i] && wbuf_set_reg[i] == rd_set_reg) begin
        merged = wbuf_word_reg[i];
      end
      if (wbuf_valid_reg[i] && wbuf_set_reg[i] == le_rd_set_reg) begin
        le_merged = wbuf_word_reg[i];
      end
    end
    if (wr_valid && wr_set == rd_set_reg) begin
      merged = wr_word;
    end
    if (le_wr_valid && le_wr_set == rd_set_reg) begin
      merged = le_wr_word;
    end
    if (wr_valid && wr_set == le_rd_set_reg) begin
      le_merged = wr_word;
    end
    if (le_wr_valid && le_wr_set == le_rd_set_reg) begin
      le_merged = le_wr_word;
    end
  end

  assign rd_word = merged;
  assign le_rd_word = le_merged;

endmodule
