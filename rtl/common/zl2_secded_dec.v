// Hsiao (72,64) SECDED decoder. The syndrome is the recomputed check bits
// against the stored ones. A syndrome equal to one data column flips that
// bit, a single-bit syndrome is a check-bit error, and anything else nonzero
// is reported as uncorrectable with the data passed through unchanged.
module zl2_secded_dec (
    input [71:0] code,
    output [63:0] data,
    output corrected,
    output uncorrectable
);

  `include "zl2_secded_matrix.vh"

  wire [ DATA_W-1:0] stored_data = code[DATA_W-1:0];
  wire [CHECK_W-1:0] stored_check = code[DATA_W+:CHECK_W];
  wire [CHECK_W-1:0] syndrome;
  wire [ DATA_W-1:0] flip;

  genvar row;
  genvar bit_index;
  generate
    for (row = 0; row < CHECK_W; row = row + 1) begin : g_syndrome
      assign syndrome[row] = ^(stored_data & check_row(row)) ^ stored_check[row];
    end

    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_flip
      assign flip[bit_index] = syndrome == data_column(bit_index);
    end
  endgenerate

  wire syndrome_zero = syndrome == {CHECK_W{1'b0}};
  wire check_bit_error = (syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}} && !syndrome_zero;
  wire data_bit_error = |flip;

  assign data = stored_data ^ flip;
  assign corrected = data_bit_error || check_bit_error;
  assign uncorrectable = !syndrome_zero && !corrected;

endmodule
