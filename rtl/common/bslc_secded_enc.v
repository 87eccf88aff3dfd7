// Extended Hamming SECDED encoder.
module bslc_secded_enc #(
    parameter DATA_W  = 64,
    parameter CHECK_W = 8
) (
    input  [ DATA_W-1:0] data,
    output [CHECK_W-1:0] check
);

  localparam HAM_W = CHECK_W - 1;

  // Data bits fill, in order, the codeword positions from 3 upward that are not
  // powers of two. Check bit i covers the data bits whose position has bit i
  // set, and the top check bit makes the parity of the whole word even. A stored
  // 288-bit data beat is {check3, check2, check1, check0, word3, word2, word1,
  // word0}, where word k is beat bits 64k+63..64k and check k its eight bits.
  function [DATA_W-1:0] cover_mask;
    input integer check_index;
    integer position;
    integer bit_index;
    begin
      cover_mask = {DATA_W{1'b0}};
      bit_index  = 0;
      for (position = 3; position < (1 << HAM_W); position = position + 1) begin
        if (((position & (position - 1)) != 0) && (bit_index < DATA_W)) begin
          cover_mask[bit_index] = ((position >> check_index) & 1) != 0;
          bit_index = bit_index + 1;
        end
      end
    end
  endfunction

  // HAMMING CHECK BITS
  wire [HAM_W-1:0] enc_ham;

  genvar i;
  generate
    for (i = 0; i < HAM_W; i = i + 1) begin : g_check
      localparam [DATA_W-1:0] COVER = cover_mask(i);
      assign enc_ham[i] = ^(data & COVER);
    end
  endgenerate

  // OVERALL PARITY
  assign check = {(^data) ^ (^enc_ham), enc_ham};

endmodule
