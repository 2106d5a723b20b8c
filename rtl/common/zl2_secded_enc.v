// Hsiao (72,64) SECDED encoder, code = {check, data}.
module zl2_secded_enc (
    input  [63:0] data,
    output [71:0] code
);

  `include "zl2_secded_matrix.vh"

  wire [CHECK_W-1:0] check;

  genvar row;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_check
      assign check[row] = ^(data & check_row(row));
    end
  endgenerate

  assign code = {check, data};

endmodule
