// Hsiao (72,64) check matrix, included inside the SECDED encoder and decoder.
// Data columns 0 to 55 are the weight-3 subsets of the eight check bits in
// lexicographic order, and columns 56 to 63 are the weight-5 rotations
// {i..i+4} mod 8, which gives every check bit exactly 26 data bits.

localparam DATA_W = 64;
localparam CHECK_W = 8;

localparam [DATA_W-1:0] CHECK_ROW_0 = 64'hf1000000001fffff;
localparam [DATA_W-1:0] CHECK_ROW_1 = 64'he300000fffe0003f;
localparam [DATA_W-1:0] CHECK_ROW_2 = 64'hc7003ff003e007c1;
localparam [DATA_W-1:0] CHECK_ROW_3 = 64'h8f0fc0f03c207842;
localparam [DATA_W-1:0] CHECK_ROW_4 = 64'h1f71c711c4438884;
localparam [DATA_W-1:0] CHECK_ROW_5 = 64'h3eb65926488c9108;
localparam [DATA_W-1:0] CHECK_ROW_6 = 64'h7cdaaa4a91152210;
localparam [DATA_W-1:0] CHECK_ROW_7 = 64'hf8ed348d221a4420;

function automatic [DATA_W-1:0] check_row;
  input integer row;
  begin
    case (row)
      0: check_row = CHECK_ROW_0;
      1: check_row = CHECK_ROW_1;
      2: check_row = CHECK_ROW_2;
      3: check_row = CHECK_ROW_3;
      4: check_row = CHECK_ROW_4;
      5: check_row = CHECK_ROW_5;
      6: check_row = CHECK_ROW_6;
      default: check_row = CHECK_ROW_7;
    endcase
  end
endfunction

function automatic [CHECK_W-1:0] data_column;
  input integer bit_index;
  integer row;
  begin
    for (row = 0; row < CHECK_W; row = row + 1) begin
      data_column[row] = |(check_row(row) & ({{(DATA_W - 1) {1'b0}}, 1'b1} << bit_index));
    end
  end
endfunction
