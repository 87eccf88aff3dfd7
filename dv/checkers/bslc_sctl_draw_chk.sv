// Invariants of the data-entry draw slots.
module bslc_sctl_draw_chk #(
    parameter int DENT_W = 14,
    parameter int READY  = 4,
    parameter int SLOT_W = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic [ READY-1:0] slot_valid,
    input logic [DENT_W-1:0] slot_dent  [READY],
    input logic              shown_valid,
    input logic [SLOT_W-1:0] shown,
    input logic              offer_valid,
    input logic [SLOT_W-1:0] offer,
    input logic              take_s8,
    input logic              seq_phase,
    input logic              cand_valid,
    input logic              cand_seq
);

  logic dup_dent;
  always_comb begin
    dup_dent = 1'b0;
    for (int i = 0; i < READY; i++) begin
      for (int j = i + 1; j < READY; j++) begin
        if (slot_valid[i] && slot_valid[j] && slot_dent[i] == slot_dent[j]) dup_dent = 1'b1;
      end
    end
  end

  a_slots_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_dent)
  else $error("%m: two ready slots hold one data entry");

  a_offer_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid |-> slot_valid[offer])
  else $error("%m: offer of an empty slot");

  a_offer_not_at_s8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid && shown_valid && take_s8 |-> offer != shown)
  else $error("%m: the slot that the S8 op commits is offered again");

  a_take_after_offer :
  assert property (@(posedge clk) disable iff (!rst_n) take_s8 |-> shown_valid && slot_valid[shown])
  else $error("%m: take without an offered entry");

  a_phase_once :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_phase |=> !seq_phase)
  else $error("%m: sequential phase entered again");

  a_cand_seq_phase :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && !cand_seq |-> !seq_phase)
  else $error("%m: random candidate during the sequential phase");

endmodule

`default_nettype none

bind bslc_sctl_draw bslc_sctl_draw_chk #(
    .DENT_W(DENT_W),
    .READY (READY),
    .SLOT_W(SLOT_W)
) u_draw_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_valid (slot_valid_q),
    .slot_dent  (slot_dent_q),
    .shown_valid(draw_shown_valid_q),
    .shown      (draw_shown_q),
    .offer_valid(draw_offer_any_c),
    .offer      (draw_offer_c),
    .take_s8    (draw_take_s8),
    .seq_phase  (draw_seq_phase_q),
    .cand_valid (cand_valid_q),
    .cand_seq   (cand_seq_q)
);

`default_nettype wire
