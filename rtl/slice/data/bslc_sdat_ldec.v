// SECDED check of one stored line, two columns of four (72,64) words.
module bslc_sdat_ldec (
    input  [287:0] col0,
    input  [287:0] col1,
    output [511:0] line,
    output [  7:0] err_single,
    output [  7:0] err_double,
    output [ 63:0] syndrome
);

  // verilator lint_off UNUSEDPARAM
  `include "bslc_sdat_defs.vh"
  // verilator lint_on UNUSEDPARAM

  wire [575:0] cols = {col1, col0};

  genvar w;
  generate
    for (w = 0; w < 8; w = w + 1) begin : g_word
      localparam BASE = 288 * (w / 4);
      localparam SUB = w % 4;

      bslc_secded_dec #(
          .DATA_W (64),
          .CHECK_W(8)
      ) u_dec (
          .data      (cols[BASE+64*SUB+:64]),
          .check     (cols[BASE+BSLC_COL_CHECK_LSB+8*SUB+:8]),
          .data_corr (line[64*w+:64]),
          .err_single(err_single[w]),
          .err_double(err_double[w]),
          .syndrome  (syndrome[8*w+:8])
      );
    end
  endgenerate

endmodule
