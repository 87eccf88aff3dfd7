// Extended Hamming SECDED decoder and corrector.
module bslc_secded_dec #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  [ DATA_W-1:0] data,
    input  [CHECK_W-1:0] check,
    output [ DATA_W-1:0] data_corr,
    output               err_single,
    output               err_double,
    output [CHECK_W-1:0] syndrome
);

  localparam HAM_W = CHECK_W - 1;
  localparam [31:0] LAST_POSITION_WORD = DATA_W + HAM_W;
  localparam [HAM_W-1:0] LAST_POSITION = LAST_POSITION_WORD[HAM_W-1:0];

  // Position of data bit j in the codeword, as in the encoder.
  function [HAM_W-1:0] data_position;
    input integer bit_index;
    integer position;
    integer seen;
    begin
      data_position = {HAM_W{1'b0}};
      seen = 0;
      for (position = 3; position < (1 << HAM_W); position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (seen == bit_index) begin
            data_position = position[HAM_W-1:0];
          end
          seen = seen + 1;
        end
      end
    end
  endfunction

  // SYNDROME
  // Only the Hamming bits of the recomputed check are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHECK_W-1:0] dec_check_calc;
  /* verilator lint_on UNUSEDSIGNAL */

  bslc_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (data),
      .check(dec_check_calc)
  );

  wire [ HAM_W-1:0] dec_ham_syndrome = dec_check_calc[HAM_W-1:0] ^ check[HAM_W-1:0];
  // The parity of the whole codeword equals the stored parity check against
  // the recomputed one, and is taken flat so that it does not wait for the
  // syndrome.
  wire              dec_parity = (^data) ^ (^check);
  wire              dec_ham_zero = (dec_ham_syndrome == {HAM_W{1'b0}});
  wire              dec_in_range = (dec_ham_syndrome <= LAST_POSITION);

  // CORRECTION
  // An odd parity with a syndrome past the last position is a multi-bit error
  // and is reported as uncorrectable.
  wire [DATA_W-1:0] dec_flip;

  genvar j;
  generate
    for (j = 0; j < DATA_W; j = j + 1) begin : g_flip
      localparam [HAM_W-1:0] POSITION = data_position(j);
      assign dec_flip[j] = dec_parity && (dec_ham_syndrome == POSITION);
    end
  endgenerate

  assign data_corr  = data ^ dec_flip;
  assign err_single = dec_parity && dec_in_range;
  assign err_double = (!dec_parity && !dec_ham_zero) || (dec_parity && !dec_in_range);
  assign syndrome   = {dec_parity, dec_ham_syndrome};

endmodule
