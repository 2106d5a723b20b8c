// Encoder and decoder side by side, clocked only for the bench.
module zl2_secded_tb (
    input clk,
    input [63:0] enc_data,
    output [71:0] enc_code,
    input [71:0] dec_code,
    output [63:0] dec_data,
    output dec_corrected,
    output dec_uncorrectable
);

  zl2_secded_enc u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  zl2_secded_dec u_dec (
      .code(dec_code),
      .data(dec_data),
      .corrected(dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

endmodule
