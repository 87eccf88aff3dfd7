// SECDED code of one line for the two data columns, with poisoned words marked.
module bslc_sdat_lenc (
    input  [511:0] line,
    input  [  7:0] poison,
    output [287:0] col0,
    output [287:0] col1
);

  // verilator lint_off UNUSEDPARAM
  `include "bslc_sdat_defs.vh"
  // verilator lint_on UNUSEDPARAM

  wire [575:0] cols;

  genvar w;
  generate
    for (w = 0; w < 8; w = w + 1) begin : g_word
      localparam BASE = 288 * (w / 4);
      localparam SUB = w % 4;
      wire [63:0] data = poison[w] ? 64'd0 : line[64*w+:64];
      wire [ 7:0] check;

      bslc_secded_enc #(
          .DATA_W (64),
          .CHECK_W(8)
      ) u_enc (
          .data (data),
          .check(check)
      );

      assign cols[BASE+64*SUB+:64] = data;
      assign cols[BASE+BSLC_COL_CHECK_LSB+8*SUB+:8] = poison[w] ? check ^ BSLC_POISON_FLIP : check;
    end
  endgenerate

  assign col0 = cols[287:0];
  assign col1 = cols[575:288];

endmodule
