// ECC error counts and first-error capture over the tag and data channels of every slice.
module bslc_regs_ecc (
    clk,
    rst_n,
    ev_tecc_valid,
    ev_tecc_uncorr,
    ev_tecc_array,
    ev_tecc_loc,
    ev_tecc_line_valid,
    ev_tecc_line,
    ev_tecc_syndrome,
    ev_decc_valid,
    ev_decc_uncorr,
    ev_decc_array,
    ev_decc_loc,
    ev_decc_line_valid,
    ev_decc_line,
    ev_decc_syndrome,
    ev_decc_refetch,
    ecc_clear,
    ecc_corr_count,
    ecc_uncorr_count,
    ecc_info,
    ecc_loc,
    ecc_line,
    ecc_lost,
    ecc_fixed
);

  parameter ROWS = 1024;

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = BSLC_NUM_SLICES;
  localparam NC = 2 * NS;  // channel 2s is the data side of slice s, 2s+1 its tag side
  localparam CH_W = 3;
  localparam INC_W = 4;
  localparam CNT_W = 32;
  localparam LOC_W = 16;
  localparam SYN_W = 8;
  localparam ARRAY_W = 2;
  localparam ECC_LOC_W = BSLC_ECC_LOC_W;
  localparam INFO_W = BSLC_ECC_INFO_W;
  localparam ENTRY_W = BSLC_ECC_LOC_DATA_ENTRY_W;
  localparam BANK_W = BSLC_ECC_LOC_TAG_BANK_W;
  localparam REG_ROW_W = BSLC_ECC_LOC_TAG_ROW_W;
  localparam ROW_W = $clog2(ROWS);
  localparam TAG_SYN_W = 7;
  localparam RPTR_SYN_W = 6;
  localparam DATA_BEAT_BIT = 14;  // beat bit of a data location from the slice

  input clk;
  input rst_n;

  // tag channel, slice s in field s
  input [NS-1:0] ev_tecc_valid;
  input [NS-1:0] ev_tecc_uncorr;
  input [NS*ARRAY_W-1:0] ev_tecc_array;
  input [NS*LOC_W-1:0] ev_tecc_loc;
  input [NS-1:0] ev_tecc_line_valid;
  input [NS*BSLC_LA_W-1:0] ev_tecc_line;
  input [NS*SYN_W-1:0] ev_tecc_syndrome;

  // data channel, slice s in field s
  input [NS-1:0] ev_decc_valid;
  input [NS-1:0] ev_decc_uncorr;
  input [NS*ARRAY_W-1:0] ev_decc_array;
  input [NS*LOC_W-1:0] ev_decc_loc;
  input [NS-1:0] ev_decc_line_valid;
  input [NS*BSLC_LA_W-1:0] ev_decc_line;
  input [NS*SYN_W-1:0] ev_decc_syndrome;
  input [NS-1:0] ev_decc_refetch;

  input ecc_clear;
  output [CNT_W-1:0] ecc_corr_count;
  output [CNT_W-1:0] ecc_uncorr_count;
  output [INFO_W-1:0] ecc_info;
  output [ECC_LOC_W-1:0] ecc_loc;
  output [BSLC_LA_W-1:0] ecc_line;
  output ecc_lost;
  output ecc_fixed;

  // CHANNEL PACKING
  wire [NC-1:0] ecc_valid;
  wire [NC-1:0] ecc_uncorr;
  wire [NC-1:0] ecc_refetch;
  wire [NC*ARRAY_W-1:0] ecc_array;
  wire [NC*LOC_W-1:0] ecc_loc_in;
  wire [NC-1:0] ecc_line_valid;
  wire [NC*BSLC_LA_W-1:0] ecc_line_in;
  wire [NC*SYN_W-1:0] ecc_syndrome;

  genvar s;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_chan
      assign ecc_valid[2*s]                            = ev_decc_valid[s];
      assign ecc_valid[2*s+1]                          = ev_tecc_valid[s];
      assign ecc_uncorr[2*s]                           = ev_decc_uncorr[s];
      assign ecc_uncorr[2*s+1]                         = ev_tecc_uncorr[s];
      assign ecc_refetch[2*s]                          = ev_decc_refetch[s];
      assign ecc_refetch[2*s+1]                        = 1'b0;
      assign ecc_array[2*s*ARRAY_W+:ARRAY_W]           = ev_decc_array[s*ARRAY_W+:ARRAY_W];
      assign ecc_array[(2*s+1)*ARRAY_W+:ARRAY_W]       = ev_tecc_array[s*ARRAY_W+:ARRAY_W];
      assign ecc_loc_in[2*s*LOC_W+:LOC_W]              = ev_decc_loc[s*LOC_W+:LOC_W];
      assign ecc_loc_in[(2*s+1)*LOC_W+:LOC_W]          = ev_tecc_loc[s*LOC_W+:LOC_W];
      assign ecc_line_valid[2*s]                       = ev_decc_line_valid[s];
      assign ecc_line_valid[2*s+1]                     = ev_tecc_line_valid[s];
      assign ecc_line_in[2*s*BSLC_LA_W+:BSLC_LA_W]     = ev_decc_line[s*BSLC_LA_W+:BSLC_LA_W];
      assign ecc_line_in[(2*s+1)*BSLC_LA_W+:BSLC_LA_W] = ev_tecc_line[s*BSLC_LA_W+:BSLC_LA_W];
      assign ecc_syndrome[2*s*SYN_W+:SYN_W]            = ev_decc_syndrome[s*SYN_W+:SYN_W];
      assign ecc_syndrome[(2*s+1)*SYN_W+:SYN_W]        = ev_tecc_syndrome[s*SYN_W+:SYN_W];
    end
  endgenerate

  // EVENT COUNTS
  function [INC_W-1:0] count_ones;
    input [NC-1:0] bits;
    integer k;
    begin
      count_ones = {INC_W{1'b0}};
      for (k = 0; k < NC; k = k + 1) begin
        count_ones = count_ones + {{(INC_W - 1) {1'b0}}, bits[k]};
      end
    end
  endfunction

  wire [       INC_W-1:0] ecc_corr_inc = count_ones(ecc_valid & ~ecc_uncorr);
  wire [       INC_W-1:0] ecc_uncorr_inc = count_ones(ecc_valid & ecc_uncorr);

  // A clean line refetched after an uncorrectable data error lost nothing. It
  // counts as uncorrectable but raises the corrected status.
  wire                    ecc_lost_any = |(ecc_valid & ecc_uncorr & ~ecc_refetch);
  wire                    ecc_fixed_any = |(ecc_valid & (~ecc_uncorr | ecc_refetch));

  // EVENT INPUT REGISTERS
  reg  [          NC-1:0] ecc_valid_q;
  reg  [          NC-1:0] ecc_uncorr_q;
  reg  [  NC*ARRAY_W-1:0] ecc_array_q;
  reg  [    NC*LOC_W-1:0] ecc_loc_q;
  reg  [          NC-1:0] ecc_line_valid_q;
  reg  [NC*BSLC_LA_W-1:0] ecc_line_q;
  reg  [    NC*SYN_W-1:0] ecc_syndrome_q;
  reg  [       INC_W-1:0] ecc_corr_inc_q;
  reg  [       INC_W-1:0] ecc_uncorr_inc_q;
  reg                     ecc_lost_q;
  reg                     ecc_fixed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_valid_q      <= {NC{1'b0}};
      ecc_uncorr_q     <= {NC{1'b0}};
      ecc_array_q      <= {NC * ARRAY_W{1'b0}};
      ecc_loc_q        <= {NC * LOC_W{1'b0}};
      ecc_line_valid_q <= {NC{1'b0}};
      ecc_line_q       <= {NC * BSLC_LA_W{1'b0}};
      ecc_syndrome_q   <= {NC * SYN_W{1'b0}};
      ecc_corr_inc_q   <= {INC_W{1'b0}};
      ecc_uncorr_inc_q <= {INC_W{1'b0}};
      ecc_lost_q       <= 1'b0;
      ecc_fixed_q      <= 1'b0;
    end else begin
      ecc_valid_q      <= ecc_valid;
      ecc_uncorr_q     <= ecc_uncorr;
      ecc_array_q      <= ecc_array;
      ecc_loc_q        <= ecc_loc_in;
      ecc_line_valid_q <= ecc_line_valid;
      ecc_line_q       <= ecc_line_in;
      ecc_syndrome_q   <= ecc_syndrome;
      ecc_corr_inc_q   <= ecc_corr_inc;
      ecc_uncorr_inc_q <= ecc_uncorr_inc;
      ecc_lost_q       <= ecc_lost_any;
      ecc_fixed_q      <= ecc_fixed_any;
    end
  end

  // CAPTURE PRIORITY
  // Uncorrectable errors come first, then the lower slice, then the data side.
  wire [  NC-1:0] ecc_hard = ecc_valid_q & ecc_uncorr_q;
  wire [  NC-1:0] ecc_cand = (|ecc_hard) ? ecc_hard : ecc_valid_q;
  reg  [CH_W-1:0] ecc_first;

  always @(*) begin : b_first
    integer i;
    ecc_first = {CH_W{1'b0}};
    for (i = NC - 1; i >= 0; i = i - 1) begin
      if (ecc_cand[i]) begin
        ecc_first = i[CH_W-1:0];
      end
    end
  end

  // CAPTURED LOCATION AND SYNDROME
  // A slice packs a tag location as bank above a ROW_W-bit row. The register
  // always shows the row in [9:0] and the bank in [14:10].
  wire [  ARRAY_W-1:0] ecc_sel_array = ecc_array_q[ecc_first*ARRAY_W+:ARRAY_W];
  wire [    LOC_W-1:0] ecc_sel_loc = ecc_loc_q[ecc_first*LOC_W+:LOC_W];
  wire [    SYN_W-1:0] ecc_sel_syndrome = ecc_syndrome_q[ecc_first*SYN_W+:SYN_W];
  wire                 ecc_sel_line_valid = ecc_line_valid_q[ecc_first];
  wire [BSLC_LA_W-1:0] ecc_sel_line = ecc_line_q[ecc_first*BSLC_LA_W+:BSLC_LA_W];
  reg  [REG_ROW_W-1:0] ecc_tag_row;
  reg  [ECC_LOC_W-1:0] ecc_cap_loc;
  reg  [    SYN_W-1:0] ecc_cap_syndrome;

  always @(*) begin
    ecc_tag_row = {REG_ROW_W{1'b0}};
    ecc_tag_row[ROW_W-1:0] = ecc_sel_loc[ROW_W-1:0];
    ecc_cap_loc = {ECC_LOC_W{1'b0}};
    ecc_cap_syndrome = {SYN_W{1'b0}};
    case (ecc_sel_array)
      BSLC_ECC_INFO_ARRAY_TAG: begin
        ecc_cap_loc = {ecc_sel_loc[ROW_W+:BANK_W], ecc_tag_row};
        ecc_cap_syndrome[TAG_SYN_W-1:0] = ecc_sel_syndrome[TAG_SYN_W-1:0];
      end
      BSLC_ECC_INFO_ARRAY_DATA: begin
        ecc_cap_loc = {ecc_sel_loc[DATA_BEAT_BIT], ecc_sel_loc[ENTRY_W-1:0]};
        ecc_cap_syndrome = ecc_sel_syndrome;
      end
      BSLC_ECC_INFO_ARRAY_RPTR: begin
        ecc_cap_loc[ENTRY_W-1:0] = ecc_sel_loc[ENTRY_W-1:0];
        ecc_cap_syndrome[RPTR_SYN_W-1:0] = ecc_sel_syndrome[RPTR_SYN_W-1:0];
      end
      default: begin
        ecc_cap_loc = {ecc_sel_loc[ROW_W+:BANK_W], ecc_tag_row};
      end
    endcase
  end

  // COUNTS
  // The clear selects after the saturating add, because it comes from the
  // APB access phase. A cleared count restarts at the events of that cycle.
  reg [CNT_W-1:0] ecc_corr_count_q;
  reg [CNT_W-1:0] ecc_uncorr_count_q;

  wire [      CNT_W:0] ecc_corr_sum = {1'b0, ecc_corr_count_q} + {{(CNT_W + 1 - INC_W) {1'b0}}, ecc_corr_inc_q};
  wire [CNT_W:0] ecc_uncorr_sum = {1'b0, ecc_uncorr_count_q} +
      {{(CNT_W + 1 - INC_W) {1'b0}}, ecc_uncorr_inc_q};
  wire [CNT_W-1:0] ecc_corr_sat = ecc_corr_sum[CNT_W] ? {CNT_W{1'b1}} : ecc_corr_sum[CNT_W-1:0];
  wire [CNT_W-1:0] ecc_uncorr_sat = ecc_uncorr_sum[CNT_W] ? {CNT_W{1'b1}} :
      ecc_uncorr_sum[CNT_W-1:0];
  wire [CNT_W-1:0] ecc_corr_restart = {{(CNT_W - INC_W) {1'b0}}, ecc_corr_inc_q};
  wire [CNT_W-1:0] ecc_uncorr_restart = {{(CNT_W - INC_W) {1'b0}}, ecc_uncorr_inc_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_count_q   <= {CNT_W{1'b0}};
      ecc_uncorr_count_q <= {CNT_W{1'b0}};
    end else begin
      ecc_corr_count_q   <= ecc_clear ? ecc_corr_restart : ecc_corr_sat;
      ecc_uncorr_count_q <= ecc_clear ? ecc_uncorr_restart : ecc_uncorr_sat;
    end
  end

  // FIRST-ERROR CAPTURE
  // Events of the clearing cycle are applied after the clear. The clear comes
  // from the APB access phase, so it is the last select of every capture
  // register and both outcomes are formed ahead of it.
  reg ecc_cap_valid_q;
  reg ecc_cap_uncorr_q;
  reg [ARRAY_W-1:0] ecc_cap_array_q;
  reg [BSLC_SLICE_W-1:0] ecc_cap_slice_q;
  reg ecc_cap_line_valid_q;
  reg ecc_overflow_q;
  reg [SYN_W-1:0] ecc_cap_syndrome_q;
  reg [ECC_LOC_W-1:0] ecc_cap_loc_q;
  reg [BSLC_LA_W-1:0] ecc_cap_line_q;

  wire ecc_found = |ecc_valid_q;
  wire ecc_several = (ecc_corr_inc_q + ecc_uncorr_inc_q) > {{(INC_W - 1) {1'b0}}, 1'b1};
  wire ecc_capture_kept = ecc_found && !ecc_cap_valid_q;
  wire ecc_overflow_kept = ecc_found && (ecc_cap_valid_q || ecc_several);
  wire ecc_overflow_cleared = ecc_found && ecc_several;

  // captured record, packed
  localparam CAP_W = 1 + 1 + ARRAY_W + BSLC_SLICE_W + 1 + SYN_W + ECC_LOC_W + BSLC_LA_W;

  wire [CAP_W-1:0] ecc_cap_held = {
    ecc_cap_valid_q,
    ecc_cap_uncorr_q,
    ecc_cap_array_q,
    ecc_cap_slice_q,
    ecc_cap_line_valid_q,
    ecc_cap_syndrome_q,
    ecc_cap_loc_q,
    ecc_cap_line_q
  };
  wire [CAP_W-1:0] ecc_cap_new = {
    1'b1,
    ecc_uncorr_q[ecc_first],
    ecc_sel_array,
    ecc_first[CH_W-1:1],
    ecc_sel_line_valid,
    ecc_cap_syndrome,
    ecc_cap_loc,
    ecc_sel_line_valid ? ecc_sel_line : {BSLC_LA_W{1'b0}}
  };
  wire [CAP_W-1:0] ecc_cap_kept = ecc_capture_kept ? ecc_cap_new : ecc_cap_held;
  wire [CAP_W-1:0] ecc_cap_cleared = ecc_found ? ecc_cap_new : {CAP_W{1'b0}};
  wire [CAP_W-1:0] ecc_cap_next = ecc_clear ? ecc_cap_cleared : ecc_cap_kept;
  wire ecc_overflow_next = ecc_clear ? ecc_overflow_cleared : (ecc_overflow_kept || ecc_overflow_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_cap_valid_q      <= 1'b0;
      ecc_cap_uncorr_q     <= 1'b0;
      ecc_cap_array_q      <= {ARRAY_W{1'b0}};
      ecc_cap_slice_q      <= {BSLC_SLICE_W{1'b0}};
      ecc_cap_line_valid_q <= 1'b0;
      ecc_cap_syndrome_q   <= {SYN_W{1'b0}};
      ecc_cap_loc_q        <= {ECC_LOC_W{1'b0}};
      ecc_cap_line_q       <= {BSLC_LA_W{1'b0}};
      ecc_overflow_q       <= 1'b0;
    end else begin
      {
        ecc_cap_valid_q,
        ecc_cap_uncorr_q,
        ecc_cap_array_q,
        ecc_cap_slice_q,
        ecc_cap_line_valid_q,
        ecc_cap_syndrome_q,
        ecc_cap_loc_q,
        ecc_cap_line_q
      } <= ecc_cap_next;
      ecc_overflow_q <= ecc_overflow_next;
    end
  end

  // OUTPUTS
  reg [INFO_W-1:0] ecc_info_word;

  always @(*) begin
    ecc_info_word = {INFO_W{1'b0}};
    ecc_info_word[BSLC_ECC_INFO_VALID_LSB] = ecc_cap_valid_q;
    ecc_info_word[BSLC_ECC_INFO_UNCORR_LSB] = ecc_cap_uncorr_q;
    ecc_info_word[BSLC_ECC_INFO_ARRAY_LSB+:BSLC_ECC_INFO_ARRAY_W] = ecc_cap_array_q;
    ecc_info_word[BSLC_ECC_INFO_SLICE_LSB+:BSLC_ECC_INFO_SLICE_W] = ecc_cap_slice_q;
    ecc_info_word[BSLC_ECC_INFO_LINE_VALID_LSB] = ecc_cap_line_valid_q;
    ecc_info_word[BSLC_ECC_INFO_OVERFLOW_LSB] = ecc_overflow_q;
    ecc_info_word[BSLC_ECC_INFO_SYNDROME_LSB+:BSLC_ECC_INFO_SYNDROME_W] = ecc_cap_syndrome_q;
  end

  assign ecc_corr_count   = ecc_corr_count_q;
  assign ecc_uncorr_count = ecc_uncorr_count_q;
  assign ecc_info         = ecc_info_word;
  assign ecc_loc          = ecc_cap_loc_q;
  assign ecc_line         = ecc_cap_line_q;
  assign ecc_lost         = ecc_lost_q;
  assign ecc_fixed        = ecc_fixed_q;

endmodule
