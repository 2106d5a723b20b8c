// Single-port RAM with registered read data.
//
// Simulation always uses the behavioural array. In synthesis an array over
// 4,096 bits is tiled from the ASAP7 fakeram7 macro whose tiles, counted with
// their 2 um placement halo, take the least area. The macros have no write
// mask, so a tile column holds whole slices of every word and the spare top
// bits of the last column are written as zero. With INPUT_REG set, every
// macro row gets its own register stage in front of its macros, which adds a
// cycle to every access.
module zl2_ram_sp #(
    parameter WIDTH = 64,
    parameter DEPTH = 256,
    parameter INPUT_REG = 0
) (
    input clk,
    input en,
    input we,
    input [$clog2(DEPTH)-1:0] addr,
    input [WIDTH-1:0] wdata,
    output [WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam SHAPES = 9;

  // Macro shapes and their footprint with halo, in square microns
  function automatic integer shape_depth;
    input integer shape;
    begin
      case (shape)
        0: shape_depth = 2048;
        1: shape_depth = 256;
        2: shape_depth = 64;
        3: shape_depth = 128;
        4: shape_depth = 256;
        5: shape_depth = 256;
        6: shape_depth = 64;
        7: shape_depth = 64;
        default: shape_depth = 64;
      endcase
    end
  endfunction

  function automatic integer shape_width;
    input integer shape;
    begin
      case (shape)
        0: shape_width = 39;
        1: shape_width = 256;
        2: shape_width = 256;
        3: shape_width = 64;
        4: shape_width = 32;
        5: shape_width = 34;
        6: shape_width = 28;
        7: shape_width = 25;
        default: shape_width = 21;
      endcase
    end
  endfunction

  function automatic integer shape_area;
    input integer shape;
    begin
      case (shape)
        0: shape_area = 4151;
        1: shape_area = 3278;
        2: shape_area = 1892;
        3: shape_area = 530;
        4: shape_area = 569;
        5: shape_area = 595;
        6: shape_area = 186;
        7: shape_area = 171;
        default: shape_area = 145;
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
      // Macro read data is valid in the cycle after the read only, because a
      // write to the same tile row changes it.
      wire [WIDE_ADDR_W-1:0] wide_addr = addr;
      wire [MACRO_ADDR_W-1:0] tile_addr = wide_addr[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] tile_row = wide_addr[MACRO_ADDR_W+:ROW_W];
      wire [PADDED_W-1:0] padded_wdata;
      wire [PADDED_W-1:0] row_rdata[0:ROWS-1];
      wire macro_read;
      wire [ROW_W-1:0] macro_read_row;
      reg [ROW_W-1:0] read_row_reg;

      assign padded_wdata[WIDTH-1:0] = wdata;
      if (PADDED_W > WIDTH) begin : g_pad
        assign padded_wdata[PADDED_W-1:WIDTH] = {(PADDED_W - WIDTH) {1'b0}};
      end

      // Read row at the macros
      if (INPUT_REG) begin : g_read_stage
        reg read_stage_reg;
        reg [ROW_W-1:0] read_stage_row_reg;

        always @(posedge clk) begin
          read_stage_reg <= en && !we;
          if (en && !we) begin
            read_stage_row_reg <= tile_row;
          end
        end

        assign macro_read = read_stage_reg;
        assign macro_read_row = read_stage_row_reg;
      end else begin : g_read_direct
        assign macro_read = en && !we;
        assign macro_read_row = tile_row;
      end

      always @(posedge clk) begin
        if (macro_read) begin
          read_row_reg <= macro_read_row;
        end
      end

      assign rdata = row_rdata[read_row_reg][WIDTH-1:0];

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_hit = en && tile_row == row;
        wire tile_ce;
        wire tile_we;
        wire [MACRO_ADDR_W-1:0] row_addr;
        wire [PADDED_W-1:0] row_wdata;

        // Each row keeps its own copy of the controls, address and data, so
        // no net drives more than one row of macro pins. The enable copy has
        // no reset and is cleared by any cycle with en low, so the user must
        // hold en low during reset. The data copy loads in every cycle,
        // because a load enable from en and we would put the user's late
        // controls in front of a row-wide buffer tree, and the macros ignore
        // it unless the row writes.
        if (INPUT_REG) begin : g_stage
          reg ce_reg;
          reg we_reg;
          reg [MACRO_ADDR_W-1:0] addr_reg;
          reg [PADDED_W-1:0] wdata_reg;

          always @(posedge clk) begin
            ce_reg <= row_hit;
            if (row_hit) begin
              we_reg   <= we;
              addr_reg <= tile_addr;
            end
            wdata_reg <= padded_wdata;
          end

          assign tile_ce   = ce_reg;
          assign tile_we   = we_reg;
          assign row_addr  = addr_reg;
          assign row_wdata = wdata_reg;
        end else begin : g_direct
          assign tile_ce   = row_hit;
          assign tile_we   = we;
          assign row_addr  = tile_addr;
          assign row_wdata = padded_wdata;
        end

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_W-1:0] tile_wdata = row_wdata[col*MACRO_W+:MACRO_W];
          wire [MACRO_W-1:0] tile_rdata;

          assign row_rdata[row][col*MACRO_W+:MACRO_W] = tile_rdata;

          case (SHAPE)
            0: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(tile_we),
                  .addr_in(row_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            1: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(tile_we),
                  .addr_in(row_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            2: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(tile_we),
                  .addr_in(row_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            3: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(tile_we),
                  .addr_in(row_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            4: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(tile_we),
                  .addr_in(row_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            5: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(tile_we),
                  .addr_in(row_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            6: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(tile_we),
                  .addr_in(row_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            7: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(tile_we),
                  .addr_in(row_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
            default:
            begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk(clk),
                  .ce_in(tile_ce),
                  .we_in(tile_we),
                  .addr_in(row_addr),
                  .wd_in(tile_wdata),
                  .rd_out(tile_rdata)
              );
            end
          endcase
        end
      end
    end else begin : g_flops
      wire array_en;
      wire array_we;
      wire [ADDR_W-1:0] array_addr;
      wire [WIDTH-1:0] array_wdata;

      if (INPUT_REG) begin : g_stage
        reg en_reg;
        reg we_reg;
        reg [ADDR_W-1:0] addr_reg;
        reg [WIDTH-1:0] wdata_reg;

        always @(posedge clk) begin
          en_reg <= en;
          if (en) begin
            we_reg   <= we;
            addr_reg <= addr;
          end
          wdata_reg <= wdata;
        end

        assign array_en = en_reg;
        assign array_we = we_reg;
        assign array_addr = addr_reg;
        assign array_wdata = wdata_reg;
      end else begin : g_direct
        assign array_en = en;
        assign array_we = we;
        assign array_addr = addr;
        assign array_wdata = wdata;
      end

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
        fresh_reg <= array_en && !array_we;
        scramble_reg <= scramble_mix ^ (scramble_mix << 17) | SCRAMBLE_ONE;
      end

      assign rdata = fresh_reg ? rdata_reg : rdata_reg ^ scramble_reg;
`endif

      always @(posedge clk) begin
        if (array_en) begin
          if (array_we) begin
            mem[array_addr] <= array_wdata;
          end else begin
            rdata_reg <= mem[array_addr];
          end
        end
      end
    end
  endgenerate

endmodule
