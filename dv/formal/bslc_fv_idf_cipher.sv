// Table stand-in for the IDF cipher in the slice-control proofs.
module bslc_idf_cipher (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [127:0] key,
    input  logic         in_valid,
    input  logic [ 63:0] in_block,
    output logic         out_valid,
    output logic [ 63:0] out_block
);

  `include "bslc_idf.vh"

  // Output bit i of lane n for line t is key bit 4 * (64 * n + i) + t, modulo
  // 128. The row bits the slice uses at ROWS = 2 then read distinct key bits
  // for each of the four lines of the proof, so a free key gives every row
  // table. The random-source lane gets a free block instead.
  function automatic logic [63:0] row_table(input logic [127:0] table_key,
                                            input logic [63:0] block);
    logic [1:0] lane;
    logic [1:0] line;
    logic [6:0] index;
    lane = block[33:32];
    line = block[1:0];
    for (int i = 0; i < 64; i++) begin
      index = 7'(4 * (64 * lane + i) + line);
      row_table[i] = table_key[index];
    end
  endfunction

  logic        fv_valid_s1;
  logic        fv_valid_s2;
  logic        fv_valid_s3;
  logic [63:0] fv_block_s1;
  logic [63:0] fv_block_s2;
  logic [63:0] fv_block_s3;
  logic [63:0] fv_random;  // left undriven, so the proof makes it a free input

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_valid_s1 <= 1'b0;
      fv_valid_s2 <= 1'b0;
      fv_valid_s3 <= 1'b0;
    end else begin
      fv_valid_s1 <= in_valid;
      fv_valid_s2 <= fv_valid_s1;
      fv_valid_s3 <= fv_valid_s2;
    end
  end

  // The last stage reads the key of its own cycle, as the last two rounds of
  // the cipher do.
  always_ff @(posedge clk) begin
    fv_block_s1 <= in_block;
    fv_block_s2 <= fv_block_s1;
    fv_block_s3 <= (fv_block_s2[33:32] == BSLC_IDF_LANE_PRNG) ? fv_random : row_table(
        key, fv_block_s2
    );
  end

  assign out_valid = fv_valid_s3;
  assign out_block = fv_block_s3;

endmodule
