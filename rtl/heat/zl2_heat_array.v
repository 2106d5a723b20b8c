// Counter table storage, one row of every way per page set. With a single
// page set the row is a register, because a one-word RAM has no address.
module zl2_heat_array #(
    parameter WIDTH = 64,
    parameter SETS = 32,
    parameter SET_IDX_W = 5
) (
    input clk,
    input re,
    // No address with a single page set
    /* verilator lint_off UNUSEDSIGNAL */
    input [SET_IDX_W-1:0] raddr,
    input [SET_IDX_W-1:0] waddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output [WIDTH-1:0] rdata,
    input we,
    input [WIDTH-1:0] wdata
);

  generate
    if (SETS > 1) begin : g_ram
      zl2_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(SETS)
      ) u_ram (
          .clk  (clk),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata)
      );
    end else begin : g_row
      reg [WIDTH-1:0] row_reg;
      reg [WIDTH-1:0] rdata_reg;

      // Same timing as the RAM: read data in the next cycle, and the old word
      // on a read of the word being written
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= row_reg;
        end
        if (we) begin
          row_reg <= wdata;
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
