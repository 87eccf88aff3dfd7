// Tag-side ECC report: per-bank flags registered at S8, one error chosen into the S9 record.
module bslc_sctl_decide_ecc #(
    parameter BANKS  = 16,
    parameter RSETS  = 16,
    parameter ROW_W  = 10,
    parameter DENT_W = 14,
    parameter TE_W   = 39
) (
    input clk,
    input rst_n,

    // S7 lookup
    input                   lk_valid_s7,
    input [      BANKS-1:0] lk_ecc_single_s7,
    input [      BANKS-1:0] lk_ecc_double_s7,
    input [      BANKS-1:0] lk_retire_s7,
    input [    BANKS*7-1:0] lk_syndrome_s7,
    input [RSETS*ROW_W-1:0] lk_rows_s7,
    input                   lk_rp_single_s7,
    input                   lk_rp_double_s7,
    input [            5:0] lk_rp_syndrome_s7,
    input [     DENT_W-1:0] lk_dent_s7,
    input                   lk_limit_s7,     // the op is past its repeat limit
    input [      BANKS-1:0] lk_repaired_s7,
    input [ BANKS*TE_W-1:0] lk_corr_s7,

    // the one failing entry that the pass rewrites, chosen as the report
    output reg [BANKS-1:0] pick_s7,

    // S8 errors for the repair table
    output [BANKS-1:0] err_s8,
    output             upd_s8,
    output [      4:0] upd_bank_s8,
    output [ROW_W-1:0] upd_row_s8,
    output             upd_retire_s8,

    // S9 record
    output reg              ecc_valid_s9,
    output reg              ecc_uncorr_s9,
    output reg [       1:0] ecc_array_s9,
    output reg [       4:0] ecc_bank_s9,
    output reg [ ROW_W-1:0] ecc_row_s9,
    output reg [DENT_W-1:0] ecc_dent_s9,
    output reg [       6:0] ecc_syndrome_s9,
    output reg              ecc_line_valid_s9,
    output reg [      31:0] ecc_tag_s9
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SET_BANKS = BANKS / RSETS;

  integer b;

  // S7 WRITE CHOICE
  // Only the reported entry is rewritten. The others fail again on the
  // repeated pass and are reported there, so every error is counted.
  wire [BANKS-1:0] pk_err = lk_ecc_single_s7 | lk_ecc_double_s7;
  wire [BANKS-1:0] pk_uncorr = lk_ecc_double_s7 | lk_retire_s7;

  // Each class takes its lowest bank in groups of eight, from a flat OR of
  // the groups below and a flat pick inside the group, and the class choice
  // only steers the two results. A priority chain through the banks here was
  // the longest path from the tag RAM output register.
  localparam GROUP = 8;
  localparam GROUPS = (BANKS + GROUP - 1) / GROUP;

  function [BANKS-1:0] lowest_bank;
    input [BANKS-1:0] bits;
    reg [GROUPS*GROUP-1:0] padded;
    reg [GROUPS*GROUP-1:0] lowest;
    reg [GROUPS-1:0] group_any;
    reg group_below;
    reg bank_below;
    integer g;
    integer k;
    integer n;
    begin
      padded = {{(GROUPS * GROUP - BANKS) {1'b0}}, bits};
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_any[g] = |padded[GROUP*g+:GROUP];
      end
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_below = 1'b0;
        for (n = 0; n < g; n = n + 1) begin
          group_below = group_below | group_any[n];
        end
        for (k = 0; k < GROUP; k = k + 1) begin
          bank_below = 1'b0;
          for (n = 0; n < k; n = n + 1) begin
            bank_below = bank_below | padded[GROUP*g+n];
          end
          lowest[GROUP*g+k] = padded[GROUP*g+k] && !bank_below && !group_below;
        end
      end
      lowest_bank = lowest[BANKS-1:0];
    end
  endfunction

  wire [BANKS-1:0] pk_first_uncorr = lowest_bank(pk_uncorr);
  wire [BANKS-1:0] pk_first_err = lowest_bank(pk_err);
  always @* begin
    pick_s7 = (|pk_uncorr) ? pk_first_uncorr : pk_first_err;
  end

  // A correctable entry invalidated past the limit without a table record
  // loses nothing when its corrected entry is invalid or clean. It is then
  // reported as correctable, with the line address of the corrected entry.
  // The keep flags and corrected tags of every bank are registered as they
  // leave the decoders and picked at S8, so no pick of the corrected words
  // follows the priority chain in the cycle of the RAM output register.
  reg [BANKS-1:0] pk_keep;
  reg [BANKS*32-1:0] pk_tags;
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      pk_keep[b] = lk_limit_s7 && lk_ecc_single_s7[b] && !lk_repaired_s7[b] &&
          !(lk_corr_s7[TE_W*b+BSLC_TE_VALID_BIT] && lk_corr_s7[TE_W*b+BSLC_TE_DIRTY_BIT]);
      pk_tags[32*b+:32] = lk_corr_s7[TE_W*b+BSLC_TE_TAG_LSB+:BSLC_TAG_W];
    end
  end

  // S8 FLAGS
  // The flags and syndromes of every bank are registered as they leave the
  // decoders, so the choice of the reported bank starts from registers.
  reg                   ecc_valid_q;
  reg [      BANKS-1:0] ecc_single_q;
  reg [      BANKS-1:0] ecc_double_q;
  reg [      BANKS-1:0] ecc_retire_q;
  reg [    BANKS*7-1:0] ecc_syndrome_q;
  reg [RSETS*ROW_W-1:0] ecc_rows_q;
  reg                   ecc_rp_single_q;
  reg                   ecc_rp_double_q;
  reg [            5:0] ecc_rp_syndrome_q;
  reg [     DENT_W-1:0] ecc_dent_q;
  reg [      BANKS-1:0] ecc_keep_q;
  reg [   BANKS*32-1:0] ecc_tags_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_valid_q     <= 1'b0;
      ecc_single_q    <= {BANKS{1'b0}};
      ecc_double_q    <= {BANKS{1'b0}};
      ecc_retire_q    <= {BANKS{1'b0}};
      ecc_rp_single_q <= 1'b0;
      ecc_rp_double_q <= 1'b0;
      ecc_keep_q      <= {BANKS{1'b0}};
    end else begin
      ecc_valid_q     <= lk_valid_s7;
      ecc_single_q    <= lk_valid_s7 ? lk_ecc_single_s7 : {BANKS{1'b0}};
      ecc_double_q    <= lk_valid_s7 ? lk_ecc_double_s7 : {BANKS{1'b0}};
      ecc_retire_q    <= lk_valid_s7 ? lk_retire_s7 : {BANKS{1'b0}};
      ecc_rp_single_q <= lk_valid_s7 && lk_rp_single_s7;
      ecc_rp_double_q <= lk_valid_s7 && lk_rp_double_s7;
      ecc_keep_q      <= lk_valid_s7 ? pk_keep : {BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    ecc_syndrome_q    <= lk_syndrome_s7;
    ecc_rows_q        <= lk_rows_s7;
    ecc_rp_syndrome_q <= lk_rp_syndrome_s7;
    ecc_dent_q        <= lk_dent_s7;
    ecc_tags_q        <= pk_tags;
  end

  // S8 CHOICE
  // The lowest failing bank is reported, uncorrectable ones first. An entry
  // retired here counts as uncorrectable. A tag error goes ahead of a
  // reverse-pointer error, because it repeats the lookup and the pointer is
  // read again.
  wire [BANKS-1:0] ecc_err = ecc_single_q | ecc_double_q;
  wire [BANKS-1:0] ecc_uncorr_vec = ecc_double_q | ecc_retire_q;
  wire             ecc_tag_err = |ecc_err;
  wire             ecc_any_uncorr = |ecc_uncorr_vec;
  wire [BANKS-1:0] ecc_cand = ecc_any_uncorr ? ecc_uncorr_vec : ecc_err;

  reg  [      4:0] ecc_pick_bank;
  reg  [BANKS-1:0] ecc_pick_vec;
  always @* begin
    ecc_pick_bank = 5'd0;
    ecc_pick_vec  = {BANKS{1'b0}};
    for (b = BANKS - 1; b >= 0; b = b - 1) begin
      if (ecc_cand[b]) begin
        ecc_pick_bank = b[4:0];
        ecc_pick_vec  = {{(BANKS - 1) {1'b0}}, 1'b1} << b;
      end
    end
  end

  reg [      6:0] ecc_pick_syndrome;
  reg [ROW_W-1:0] ecc_pick_row;
  reg             ecc_pick_retire;
  reg             ecc_pick_keep;
  reg [     31:0] ecc_pick_tag;
  always @* begin
    ecc_pick_syndrome = 7'd0;
    ecc_pick_row      = {ROW_W{1'b0}};
    ecc_pick_retire   = 1'b0;
    ecc_pick_keep     = 1'b0;
    ecc_pick_tag      = 32'd0;
    for (b = 0; b < BANKS; b = b + 1) begin
      ecc_pick_keep = ecc_pick_keep || (ecc_pick_vec[b] && ecc_keep_q[b]);
      ecc_pick_tag = ecc_pick_tag | ({32{ecc_pick_vec[b]}} & ecc_tags_q[32*b+:32]);
      ecc_pick_syndrome = ecc_pick_syndrome | ({7{ecc_pick_vec[b]}} & ecc_syndrome_q[7*b+:7]);
      ecc_pick_row = ecc_pick_row |
          ({ROW_W{ecc_pick_vec[b]}} & ecc_rows_q[ROW_W*(b/SET_BANKS)+:ROW_W]);
      ecc_pick_retire = ecc_pick_retire || (ecc_pick_vec[b] && ecc_retire_q[b]);
    end
  end

  assign err_s8        = ecc_err;
  assign upd_s8        = ecc_valid_q && ecc_tag_err;
  assign upd_bank_s8   = ecc_pick_bank;
  assign upd_row_s8    = ecc_pick_row;
  assign upd_retire_s8 = ecc_pick_retire;

  // S9 RECORD
  wire ecc_pick_uncorr = ecc_any_uncorr && !ecc_pick_keep;
  wire ecc_rp_err = ecc_rp_single_q || ecc_rp_double_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_valid_s9 <= 1'b0;
    end else begin
      ecc_valid_s9 <= ecc_valid_q && (ecc_tag_err || ecc_rp_err);
    end
  end

  always @(posedge clk) begin
    ecc_uncorr_s9     <= ecc_tag_err ? ecc_pick_uncorr : ecc_rp_double_q;
    ecc_array_s9      <= ecc_tag_err ? BSLC_ARR_TAG : BSLC_ARR_RPTR;
    ecc_bank_s9       <= ecc_pick_bank;
    ecc_row_s9        <= ecc_pick_row;
    ecc_dent_s9       <= ecc_dent_q;
    ecc_syndrome_s9   <= ecc_tag_err ? ecc_pick_syndrome : {1'b0, ecc_rp_syndrome_q};
    ecc_line_valid_s9 <= ecc_tag_err && !ecc_pick_uncorr;
    ecc_tag_s9        <= ecc_pick_uncorr ? 32'd0 : ecc_pick_tag;
  end

endmodule
