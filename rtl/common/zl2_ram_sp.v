// Single-port RAM with registered read data.
module zl2_ram_sp #(
    parameter WIDTH = 64,
    parameter DEPTH = 256
) (
    input clk,
    input en,
    input we,
    input [$clog2(DEPTH)-1:0] addr,
    input [WIDTH-1:0] wdata,
    output [WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  assign rdata = rdata_reg;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_reg <= mem[addr];
      end
    end
  end

endmodule
