// Cover points of the decoupled slice control: the draw, captures and trackers.
`include "bslc_cover.svh"

module bslc_cover_draw #(
    parameter int DENT_W = 14,
    parameter int MSHRS  = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cand_valid,
    input logic [      DENT_W-1:0] cand_dent,
    input logic                    cand_held,
    input logic [       MSHRS-1:0] mshr_dent_lock,
    input logic [MSHRS*DENT_W-1:0] mshr_dent,
    input logic                    draw_valid_s7,
    input logic                    draw_take_s8
);

  localparam string COVER_UNIT = "draw";

  logic mshr_held;
  always_comb begin
    mshr_held = 1'b0;
    for (int m = 0; m < MSHRS; m++)
      if (mshr_dent_lock[m] && mshr_dent[DENT_W*m+:DENT_W] == cand_dent) mshr_held = 1'b1;
  end

  `BSLC_COVER(corner_draw_meets_mshr_entry, cand_valid && mshr_held)
  `BSLC_COVER(draw_meets_held_entry, cand_valid && cand_held)
  `BSLC_COVER(bu8_draw_taken, draw_valid_s7 && draw_take_s8)

endmodule

module bslc_cover_dec_reloc (
    input logic        clk,
    input logic        rst_n,
    input logic        capture_drop,
    input logic [23:0] trk_busy
);

  localparam string COVER_UNIT = "dec_reloc";

  `BSLC_COVER(le4_capture_abandoned, capture_drop)
  `BSLC_COVER(le7_trackers_past_16, $countones(trk_busy) > 16)

endmodule

// BINDS
// A name that the bound unit does not declare would become an undriven
// implicit net, so implicit nets are off here.
`default_nettype none

bind bslc_sctl_draw bslc_cover_draw #(
    .DENT_W(DENT_W),
    .MSHRS (MSHRS)
) u_cover_draw (
    .clk           (clk),
    .rst_n         (rst_n),
    .cand_valid    (cand_valid_q),
    .cand_dent     (cand_dent_q),
    .cand_held     (cand_held_c),
    .mshr_dent_lock(mshr_dent_lock),
    .mshr_dent     (mshr_dent),
    .draw_valid_s7 (draw_valid_s7),
    .draw_take_s8  (draw_take_s8)
);

bind bslc_sctl_dec_reloc bslc_cover_dec_reloc u_cover_dec_reloc (
    .clk         (clk),
    .rst_n       (rst_n),
    .capture_drop(reloc_drop),
    .trk_busy    (trk_busy)
);

bind bslc_sctl_dec_decide bslc_cover_decide u_cover_decide (
    .clk            (clk),
    .rst_n          (rst_n),
    .lk_valid_s7    (lk_valid_s7),
    .lk_tag         (lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W]),
    .lk_write       (lk_write),
    .lk_wfull       (lk_wfull),
    .err_answer     (!lk_act_retry && !lk_act_squash && u_chain.lk_q2_valid &&
                     u_chain.lk_q2[SCTL_Q_KIND_LSB+:SCTL_Q_KIND_W] == SCTL_DOP_RD_ERR),
    .lk_poisoned    (lk_poisoned),
    .loss           (loss),
    .over_cap_s7    (over_cap_s7),
    .wbt_hit        (wbt_match_s7 != '0),
    .move_victim    (lk_valid_s7 && lk_move && lk_vic_any && lk_pick_dirty && !lk_act_retry &&
                     !lk_act_squash),
    .move_victim_tag(lk_pick_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W])
);

`default_nettype wire
