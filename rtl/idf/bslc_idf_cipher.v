// Keyed 64-bit Feistel permutation, two rounds in each of three pipeline stages.
module bslc_idf_cipher (
    input          clk,
    input          rst_n,
    input  [127:0] key,
    input          in_valid,
    input  [ 63:0] in_block,
    output         out_valid,
    output [ 63:0] out_block
);

  // Shared constants, not all of them used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_idf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_W = BSLC_IDF_HALF_W;
  localparam BLOCK_W = BSLC_IDF_BLOCK_W;

  // ROUND FUNCTION
  function [HALF_W-1:0] rotl;
    input [HALF_W-1:0] value;
    input integer amount;
    begin
      rotl = (value << amount) | (value >> (HALF_W - amount));
    end
  endfunction

  function [3:0] sbox;
    input [3:0] nibble;
    begin
      case (nibble)
        4'h0: sbox = 4'hC;
        4'h1: sbox = 4'h5;
        4'h2: sbox = 4'h6;
        4'h3: sbox = 4'hB;
        4'h4: sbox = 4'h9;
        4'h5: sbox = 4'h0;
        4'h6: sbox = 4'hA;
        4'h7: sbox = 4'hD;
        4'h8: sbox = 4'h3;
        4'h9: sbox = 4'hE;
        4'hA: sbox = 4'hF;
        4'hB: sbox = 4'h8;
        4'hC: sbox = 4'h4;
        4'hD: sbox = 4'h7;
        4'hE: sbox = 4'h1;
        default: sbox = 4'h2;
      endcase
    end
  endfunction

  function [HALF_W-1:0] round_f;
    input [HALF_W-1:0] half;
    input [HALF_W-1:0] round_key;
    reg [HALF_W-1:0] mixed;
    reg [HALF_W-1:0] substituted;
    integer nibble_index;
    begin
      mixed = half ^ round_key;
      for (nibble_index = 0; nibble_index < HALF_W / 4; nibble_index = nibble_index + 1) begin
        substituted[4*nibble_index+:4] = sbox(mixed[4*nibble_index+:4]);
      end
      round_f = substituted ^ rotl(substituted, BSLC_IDF_MIX_ROT_A) ^
          rotl(substituted, BSLC_IDF_MIX_ROT_B);
    end
  endfunction

  // The block is {L, R} with L in the upper half.
  function [BLOCK_W-1:0] two_rounds;
    input [BLOCK_W-1:0] block;
    input [HALF_W-1:0] first_key;
    input [HALF_W-1:0] second_key;
    reg [HALF_W-1:0] left;
    reg [HALF_W-1:0] right;
    reg [HALF_W-1:0] next_right;
    begin
      left = block[BLOCK_W-1:HALF_W];
      right = block[HALF_W-1:0];
      next_right = left ^ round_f(right, first_key);
      two_rounds = {next_right, right ^ round_f(next_right, second_key)};
    end
  endfunction

  // KEY SCHEDULE
  wire [ HALF_W-1:0] idf_word0 = key[31:0];
  wire [ HALF_W-1:0] idf_word1 = key[63:32];
  wire [ HALF_W-1:0] idf_word2 = key[95:64];
  wire [ HALF_W-1:0] idf_word3 = key[127:96];

  wire [ HALF_W-1:0] idf_rk0 = idf_word0 ^ rotl(idf_word1, BSLC_IDF_KEY_ROT) ^ BSLC_IDF_RC0;
  wire [ HALF_W-1:0] idf_rk1 = idf_word1 ^ rotl(idf_word2, BSLC_IDF_KEY_ROT) ^ BSLC_IDF_RC1;
  wire [ HALF_W-1:0] idf_rk2 = idf_word2 ^ rotl(idf_word3, BSLC_IDF_KEY_ROT) ^ BSLC_IDF_RC2;
  wire [ HALF_W-1:0] idf_rk3 = idf_word3 ^ rotl(idf_word0, BSLC_IDF_KEY_ROT) ^ BSLC_IDF_RC3;
  wire [ HALF_W-1:0] idf_rk4 = idf_word0 ^ rotl(idf_word1, BSLC_IDF_KEY_ROT) ^ BSLC_IDF_RC4;
  wire [ HALF_W-1:0] idf_rk5 = idf_word1 ^ rotl(idf_word2, BSLC_IDF_KEY_ROT) ^ BSLC_IDF_RC5;

  // PIPELINE
  reg                idf_valid_s1;
  reg                idf_valid_s2;
  reg                idf_valid_s3;
  reg  [BLOCK_W-1:0] idf_block_s1;
  reg  [BLOCK_W-1:0] idf_block_s2;
  reg  [BLOCK_W-1:0] idf_block_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idf_valid_s1 <= 1'b0;
      idf_valid_s2 <= 1'b0;
      idf_valid_s3 <= 1'b0;
    end else begin
      idf_valid_s1 <= in_valid;
      idf_valid_s2 <= idf_valid_s1;
      idf_valid_s3 <= idf_valid_s2;
    end
  end

  // The block registers load in every cycle and only the valid flags say
  // what they hold. Enables would hang every block bit on the S0 grant and on
  // the valid flags, which synthesis merges with the pipeline's own.
  always @(posedge clk) begin
    idf_block_s1 <= two_rounds(in_block, idf_rk0, idf_rk1);
    idf_block_s2 <= two_rounds(idf_block_s1, idf_rk2, idf_rk3);
    idf_block_s3 <= two_rounds(idf_block_s2, idf_rk4, idf_rk5);
  end

  assign out_valid = idf_valid_s3;
  assign out_block = idf_block_s3;

endmodule
