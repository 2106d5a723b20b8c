// Simulation models of the ASAP7 fakeram7 and fakeregfile macros used by the
// make pnr build, from the pin lists of their LEF and Liberty files.
//
// A single-port fakeram7 returns read data only in the cycle after a read,
// and we drive X in every other cycle, so a netlist that uses read data late
// or after a write shows it. A fakeregfile returns the old word when one
// address is read and written in the same cycle, as the RAM wrappers assume.

module zl2_fakeram_model #(
    parameter WIDTH = 64,
    parameter DEPTH = 128,
    parameter ADDR_W = 7
) (
    input clk,
    input ce_in,
    input we_in,
    input [ADDR_W-1:0] addr_in,
    input [WIDTH-1:0] wd_in,
    output reg [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    rd_out <= {WIDTH{1'bx}};
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
      end else if (we_in === 1'b0) begin
        rd_out <= mem[addr_in];
      end else begin
        mem[addr_in] <= {WIDTH{1'bx}};
      end
    end else if (ce_in !== 1'b0) begin
      mem[addr_in] <= {WIDTH{1'bx}};
    end
  end

endmodule

module zl2_fakeregfile_model #(
    parameter WIDTH = 46,
    parameter DEPTH = 32,
    parameter ADDR_W = 5
) (
    input rclk,
    input ren_in,
    input [ADDR_W-1:0] raddr_in,
    output reg [WIDTH-1:0] rdata_out,
    input wclk,
    input wen_in,
    input [ADDR_W-1:0] waddr_in,
    input [WIDTH-1:0] wdata_in,
    input [WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge rclk) begin
    rdata_out <= {WIDTH{1'bx}};
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= {WIDTH{1'bx}};
    end
  end

endmodule

// Macro shapes of the make pnr build

module fakeram7_128x64 (
    input clk,
    input ce_in,
    input we_in,
    input [6:0] addr_in,
    input [63:0] wd_in,
    output [63:0] rd_out
);

  zl2_fakeram_model #(
      .WIDTH (64),
      .DEPTH (128),
      .ADDR_W(7)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x28 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [27:0] wd_in,
    output [27:0] rd_out
);

  zl2_fakeram_model #(
      .WIDTH (28),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeregfile_32x46 (
    input rclk,
    input ren_in,
    input [4:0] raddr_in,
    output [45:0] rdata_out,
    input wclk,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in
);

  zl2_fakeregfile_model #(
      .WIDTH (46),
      .DEPTH (32),
      .ADDR_W(5)
  ) u_model (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule
