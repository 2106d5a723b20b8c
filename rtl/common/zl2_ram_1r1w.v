// One-read one-write RAM with registered read data.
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

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  assign rdata = rdata_reg;

  // A read of the address being written returns the old word
  always @(posedge clk) begin
    if (re) begin
      rdata_reg <= mem[raddr];
    end
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

endmodule
