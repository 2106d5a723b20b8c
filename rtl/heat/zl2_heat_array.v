// Counter table storage: one RAM per way, one row per page set. With a single
// page set the rows are registers, because a one-word RAM has no address.
module zl2_heat_array #(
    parameter WIDTH = 64,
    parameter SETS = 32,
    parameter SET_IDX_W = 5,
    parameter WAYS = 16
) (
    input clk,
    input re,
    // No address with a single page set
    /* verilator lint_off UNUSEDSIGNAL */
    input [SET_IDX_W-1:0] raddr,
    output [WAYS*WIDTH-1:0] rdata,
    input we,
    input [WAYS-1:0] wway,
    input [SET_IDX_W-1:0] waddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input [WIDTH-1:0] wdata
);

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      if (SETS > 1) begin : g_ram
        zl2_ram_1r1w #(
            .WIDTH(WIDTH),
            .DEPTH(SETS)
        ) u_ram (
            .clk  (clk),
            .re   (re),
            .raddr(raddr),
            .rdata(rdata[way*WIDTH+:WIDTH]),
            .we   (we && wway[way]),
            .waddr(waddr),
            .wdata(wdata)
        );
      end else begin : g_row
        reg [WIDTH-1:0] row_reg;
        reg [WIDTH-1:0] rdata_reg;

        // Same timing as the RAM: read data in the next cycle, old word on a
        // read of the word being written
        always @(posedge clk) begin
          if (re) begin
            rdata_reg <= row_reg;
          end
          if (we && wway[way]) begin
            row_reg <= wdata;
          end
        end

        assign rdata[way*WIDTH+:WIDTH] = rdata_reg;
      end
    end
  endgenerate

endmodule
