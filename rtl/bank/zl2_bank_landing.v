// Landing buffer for writeback, snoop and fill data. Each ejection port
// writes its own set of RAMs, so two flits can land in one cycle without a
// write conflict. A per-beat bit remembers which port's RAM holds the beat,
// and a read returns the assembled line a cycle later. Writes are registered
// and reach the RAMs one cycle after the port, so a line is never read in
// the cycle after one of its beats is written.
module zl2_bank_landing #(
    parameter NUM_BANKS = 16,
    parameter BANK_BYTES = 2097152,
    parameter RING_DATA_W = 512,
    parameter REMAP_ENTRIES = 1024,
    parameter ENTRIES = 32,
    parameter INDEX_W = 5
) (
    clk,
    rst_n,
    wr_valid,
    wr_index,
    wr_beat,
    wr_core,
    wr_snoop,
    wr_data,
    done_valid,
    done_index,
    done_core,
    done_snoop,
    rd_valid,
    rd_index,
    rd_line
);

  `include "zl2_defs.vh"

  input clk;
  input rst_n;
  input [1:0] wr_valid;
  input [2*INDEX_W-1:0] wr_index;
  input [1:0] wr_beat;
  input [2*CORE_W-1:0] wr_core;
  input [1:0] wr_snoop;
  input [2*RING_DATA_W-1:0] wr_data;
  output [1:0] done_valid;
  output [2*INDEX_W-1:0] done_index;
  output [2*CORE_W-1:0] done_core;
  output [1:0] done_snoop;
  input rd_valid;
  input [INDEX_W-1:0] rd_index;
  output [LINE_BITS-1:0] rd_line;

  reg [BEATS_PER_LINE-1:0] arrived_reg[0:ENTRIES-1];
  reg [BEATS_PER_LINE-1:0] port_reg[0:ENTRIES-1];
  reg [BEATS_PER_LINE-1:0] arrived_now[0:ENTRIES-1];
  reg [ENTRIES-1:0] complete;


  always @(*) begin : arrivals
    integer e;
    integer p;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      arrived_now[e] = arrived_reg[e];
      for (p = 0; p < 2; p = p + 1) begin
        if (wr_valid[p] && wr_index[p*INDEX_W+:INDEX_W] == e[INDEX_W-1:0]) begin
          arrived_now[e][wr_beat[p]] = 1'b1;
        end
      end
      complete[e] = arrived_now[e] == {BEATS_PER_LINE{1'b1}};
    end
  end

  always @(posedge clk) begin : arrival_bits
    integer e;
    integer p;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (!rst_n) begin
        arrived_reg[e] <= {BEATS_PER_LINE{1'b0}};
      end else begin
        arrived_reg[e] <= complete[e] ? {BEATS_PER_LINE{1'b0}} : arrived_now[e];
      end
      for (p = 0; p < 2; p = p + 1) begin
        if (wr_valid[p] && wr_index[p*INDEX_W+:INDEX_W] == e[INDEX_W-1:0]) begin
          port_reg[e][wr_beat[p]] <= p[0];
        end
      end
    end
  end

  // Completion, reported once per line. Each port looks up its own entry's
  // arrived beats and adds the beats of this cycle, so the index selects a
  // register and not the 32 entry decodes.
  wire [INDEX_W-1:0] index0 = wr_index[0+:INDEX_W];
  wire [INDEX_W-1:0] index1 = wr_index[INDEX_W+:INDEX_W];
  wire same_index = index0 == index1;
  wire same_entry = wr_valid[0] && wr_valid[1] && same_index;
  reg [BEATS_PER_LINE-1:0] line_beats0;
  reg [BEATS_PER_LINE-1:0] line_beats1;

  always @(*) begin : line_beats
    integer b;
    for (b = 0; b < BEATS_PER_LINE; b = b + 1) begin
      line_beats0[b] = arrived_reg[index0][b] || wr_beat[0] == b[0]
          || (wr_valid[1] && same_index && wr_beat[1] == b[0]);
      line_beats1[b] = arrived_reg[index1][b] || wr_beat[1] == b[0]
          || (wr_valid[0] && same_index && wr_beat[0] == b[0]);
    end
  end

  assign done_valid[0] = wr_valid[0] && &line_beats0;
  assign done_valid[1] = wr_valid[1] && &line_beats1 && !same_entry;
  assign done_index = wr_index;
  assign done_core = wr_core;
  assign done_snoop = wr_snoop;

  // Write stage
  // The ports drive only these registers and the completion, so the done
  // path shares no net with the macro pins and wr_data needs no hold buffer
  // at a macro. The data copy loads in every cycle.
  reg [1:0] stage_valid_reg;
  reg [2*INDEX_W-1:0] stage_index_reg;
  reg [1:0] stage_beat_reg;
  reg [2*RING_DATA_W-1:0] stage_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 2'b00;
    end else begin
      stage_valid_reg <= wr_valid;
    end
    stage_index_reg <= wr_index;
    stage_beat_reg  <= wr_beat;
    stage_data_reg  <= wr_data;
  end

  // Storage, one RAM per port and beat
  reg [BEATS_PER_LINE-1:0] rd_port_reg;
  wire [RING_DATA_W-1:0] beat_data[0:1][0:BEATS_PER_LINE-1];

  genvar gp;
  genvar gb;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_port
      for (gb = 0; gb < BEATS_PER_LINE; gb = gb + 1) begin : g_beat
        zl2_ram_1r1w #(
            .WIDTH(RING_DATA_W),
            .DEPTH(ENTRIES)
        ) u_ram (
            .clk  (clk),
            .re   (rd_valid),
            .raddr(rd_index),
            .rdata(beat_data[gp][gb]),
            .we   (stage_valid_reg[gp] && stage_beat_reg[gp] == gb),
            .waddr(stage_index_reg[gp*INDEX_W+:INDEX_W]),
            .wdata(stage_data_reg[gp*RING_DATA_W+:RING_DATA_W])
        );
      end
    end
  endgenerate

  // Loaded in every cycle, because rd_valid comes late from the stage C
  // decision and the line is used only in the cycle after its read.
  always @(posedge clk) begin
    rd_port_reg <= port_reg[rd_index];
  end

  genvar gl;
  generate
    for (gl = 0; gl < BEATS_PER_LINE; gl = gl + 1) begin : g_line
      assign rd_line[gl*RING_DATA_W+:RING_DATA_W] = rd_port_reg[gl] ? beat_data[1][gl] : beat_data[0][gl];
    end
  endgenerate

endmodule
