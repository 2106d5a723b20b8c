// One-read one-write RAM with registered read data.
//
// Simulation always uses the behavioural array. In synthesis an array over
// 4,096 bits is tiled from the ASAP7 fakeregfile macro whose tiles, counted
// with their 2 um placement halo, take the least area. Every write enables
// all mask bits, and the spare top bits of the last column are written as zero.
module zl2_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 256
) (
    input clk,
    input re,
    input [$clog2(DEPTH)-1:0] raddr,
    output [WIDTH-1:0] rdata,
    input we,
    input [$clog2(DEPTH)-1:0] waddr,
    input [WIDTH-1:0] wdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam SHAPES = 3;

  // Macro shapes and their footprint with halo, in square microns
  function automatic integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 128;
        1: shape_depth = 64;
        default: shape_depth = 32;
      endcase
    end
  endfunction

  function automatic integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 64;
        1: shape_width = 64;
        default: shape_width = 46;
      endcase
    end
  endfunction

  function automatic integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = 465;
        1: shape_area = 396;
        default: shape_area = 210;
      endcase
    end
  endfunction

  `include "zl2_ram_tiling.vh"

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  genvar row;
  genvar col;
  generate
    if (USE_MACRO) begin : g_macro
      // The macro Liberty model gives no read-during-write result, so a read
      // of the address being written is assumed to return the old word as in
      // the behavioural model. Read data is valid in the cycle after the read.
      wire [WIDE_ADDR_W-1:0] wide_raddr = raddr;
      wire [WIDE_ADDR_W-1:0] wide_waddr = waddr;
      wire [MACRO_ADDR_W-1:0] tile_raddr = wide_raddr[MACRO_ADDR_W-1:0];
      wire [MACRO_ADDR_W-1:0] tile_waddr = wide_waddr[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] read_row = wide_raddr[MACRO_ADDR_W+:ROW_W];
      wire [ROW_W-1:0] write_row = wide_waddr[MACRO_ADDR_W+:ROW_W];
      wire [PADDED_W-1:0] padded_wdata;
      wire [PADDED_W-1:0] row_rdata[0:ROWS-1];
      reg [ROW_W-1:0] read_row_reg;

      assign padded_wdata[WIDTH-1:0] = wdata;
      if (PADDED_W > WIDTH) begin : g_pad
        assign padded_wdata[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      always @(posedge clk) begin
        if (re) begin
          read_row_reg <= read_row;
        end
      end

      assign rdata = row_rdata[read_row_reg][WIDTH-1:0];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_re = re && read_row == row;
        wire tile_we = we && write_row == row;

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_W-1:0] tile_wdata = padded_wdata[col*MACRO_W+:MACRO_W];
          wire [MACRO_W-1:0] tile_rdata;

          assign row_rdata[row][col*MACRO_W+:MACRO_W] = tile_rdata;

          case (SHAPE)
            0: begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_re),
                  .raddr_in(tile_raddr),
                  .rdata_out(tile_rdata),
                  .wclk(clk),
                  .wen_in(tile_we),
                  .waddr_in(tile_waddr),
                  .wdata_in(tile_wdata),
                  .wmask_in({MACRO_W{1'b1}})
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk(clk),
                  .ren_in(tile_re),
                  .raddr_in(tile_raddr),
                  .rdata_out(tile_rdata),
                  .wclk(clk),
                  .wen_in(tile_we),
                  .waddr_in(tile_waddr),
                  .wdata_in(tile_wdata),
                  .wmask_in({MACRO_W{1'b1}})
              );
            end
            default:
            begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk(clk),
                  .ren_in(tile_re),
                  .raddr_in(tile_raddr),
                  .rdata_out(tile_rdata),
                  .wclk(clk),
                  .wen_in(tile_we),
                  .waddr_in(tile_waddr),
                  .wdata_in(tile_wdata),
                  .wmask_in({MACRO_W{1'b1}})
              );
            end
          endcase
        end
      end
    end else begin : g_flops
`ifdef SYNTHESIS
      assign rdata = rdata_reg;
`else
      // The macros keep read data for the cycle after the read only. Past
      // that cycle the model returns the word XORed with a xorshift pattern
      // that changes every cycle, so a late use fails in simulation.
      localparam [WIDTH-1:0] SCRAMBLE_ONE = 1;

      reg fresh_reg;
      reg [WIDTH-1:0] scramble_reg;
      wire [WIDTH-1:0] scramble_shift = scramble_reg ^ (scramble_reg << 13);
      wire [WIDTH-1:0] scramble_mix = scramble_shift ^ (scramble_shift >> 7);

      always @(posedge clk) begin
        fresh_reg <= re;
        scramble_reg <= scramble_mix ^ (scramble_mix << 17) | SCRAMBLE_ONE;
      end

      assign rdata = fresh_reg ? rdata_reg : rdata_reg ^ scramble_reg;
`endif

      // A read of the address being written returns the old word
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem[raddr];
        end
        if (we) begin
          mem[waddr] <= wdata;
        end
      end
    end
  endgenerate

endmodule
