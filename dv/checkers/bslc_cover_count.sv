// Cover points of the counter wraps and the ECC count saturation, also bound in the register unit bench.
`include "bslc_cover.svh"

module bslc_cover_counters #(
    parameter int PARTS = 16,
    parameter int INC_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic [     31:0] hit [PARTS],
    input logic [     31:0] miss[PARTS],
    input logic [INC_W-1:0] hit_inc [PARTS],
    input logic [INC_W-1:0] miss_inc[PARTS]
);

  localparam string COVER_UNIT = "counters";

  logic hit_wrap;
  logic miss_wrap;
  always_comb begin
    hit_wrap  = 1'b0;
    miss_wrap = 1'b0;
    for (int p = 0; p < PARTS; p++) begin
      if (33'(hit[p]) + 33'(hit_inc[p]) > 33'h0_FFFF_FFFF) hit_wrap = 1'b1;
      if (33'(miss[p]) + 33'(miss_inc[p]) > 33'h0_FFFF_FFFF) miss_wrap = 1'b1;
    end
  end

  `BSLC_COVER(hit_counter_wrap, hit_wrap)
  `BSLC_COVER(miss_counter_wrap, miss_wrap)

endmodule

module bslc_cover_ecc_count (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] corr,
    input logic [31:0] uncorr
);

  localparam string COVER_UNIT = "ecc_log";

  `BSLC_COVER(ecc_corr_saturated, corr == 32'hFFFF_FFFF)
  `BSLC_COVER(ecc_uncorr_saturated, uncorr == 32'hFFFF_FFFF)

endmodule

// BINDS
// A name that the bound unit does not declare would become an undriven
// implicit net, so implicit nets are off here.
`default_nettype none

bind bslc_regs_cnt bslc_cover_counters #(
    .PARTS(NP),
    .INC_W(INC_W)
) u_cover_counters (
    .clk     (clk),
    .rst_n   (rst_n),
    .hit     (cnt_hit_q),
    .miss    (cnt_miss_q),
    .hit_inc (cnt_hit_inc_q),
    .miss_inc(cnt_miss_inc_q)
);

bind bslc_regs_ecc bslc_cover_ecc_count u_cover_ecc_count (
    .clk   (clk),
    .rst_n (rst_n),
    .corr  (ecc_corr_count_q),
    .uncorr(ecc_uncorr_count_q)
);

`default_nettype wire
