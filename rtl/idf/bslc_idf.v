// Index derivation, one cipher lane per 64 output bits, cut into row fields.
module bslc_idf #(
    parameter LANES    = 3,
    parameter ROWS_OUT = 16,
    parameter ROW_W    = 10
) (
    input                       clk,
    input                       rst_n,
    input  [             127:0] key,
    input                       in_valid,
    input  [              31:0] in_tag,
    output                      out_valid,
    output [ROWS_OUT*ROW_W-1:0] out_rows
);

  // Shared constants, not all of them used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_idf.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BLOCK_W = BSLC_IDF_BLOCK_W;
  localparam FIELD_W = BSLC_ROW_FIELD_W;
  localparam LANE_PAD_W = BSLC_IDF_HALF_W - BSLC_IDF_LANE_W;

  // LANES
  // Every lane runs in step, so lane 0 stands for all valid flags. Row fields
  // use 160 of the 192 skewed bits and the low ROW_W bits of each field.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES*BLOCK_W-1:0] idf_lane_out;
  wire [        LANES-1:0] idf_lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar n;
  genvar j;
  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane
      localparam [31:0] LANE_WORD = n;
      wire [BLOCK_W-1:0] idf_lane_in = {{LANE_PAD_W{1'b0}}, LANE_WORD[BSLC_IDF_LANE_W-1:0], in_tag};

      bslc_idf_cipher u_cipher (
          .clk      (clk),
          .rst_n    (rst_n),
          .key      (key),
          .in_valid (in_valid),
          .in_block (idf_lane_in),
          .out_valid(idf_lane_valid[n]),
          .out_block(idf_lane_out[n*BLOCK_W+:BLOCK_W])
      );
    end

    // ROW FIELDS
    for (j = 0; j < ROWS_OUT; j = j + 1) begin : g_row
      assign out_rows[j*ROW_W+:ROW_W] = idf_lane_out[j*FIELD_W+:ROW_W];
    end
  endgenerate

  assign out_valid = idf_lane_valid[0];

endmodule
