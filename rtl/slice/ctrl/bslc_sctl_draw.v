// Data-entry draw of the decoupled build, with checked candidates ready for S7.
module bslc_sctl_draw #(
    parameter DENT_W   = 14,
    parameter MSHRS    = 64,
    parameter WBTS     = 64,
    parameter TRACKERS = 24,
    parameter READY    = 4
) (
    input clk,
    input rst_n,

    input              draw_run,
    input [DENT_W-1:0] draw_random,

    // holder tables
    input [          MSHRS-1:0] mshr_dent_lock,
    input [   MSHRS*DENT_W-1:0] mshr_dent,
    input [           WBTS-1:0] wbt_dent_lock,
    input [    WBTS*DENT_W-1:0] wbt_dent,
    input [       TRACKERS-1:0] trk_dent_lock,
    input [TRACKERS*DENT_W-1:0] trk_dent,

    // entries that become held at S8
    input [                1:0] draw_hold_valid_s8,
    input [       2*DENT_W-1:0] draw_hold_dent_s8,
    input [       TRACKERS-1:0] draw_cap_valid_s8,
    input [TRACKERS*DENT_W-1:0] draw_cap_dent_s8,

    // S7 offer and S8 take
    output              draw_valid_s7,
    output [DENT_W-1:0] draw_dent_s7,
    output              draw_seq_s7,
    input               draw_take_s8
);

  localparam SLOT_W = (READY > 1) ? $clog2(READY) : 1;
  localparam [DENT_W-1:0] LAST_ENTRY = {DENT_W{1'b1}};

  integer              i;

  // STATE
  reg                  cand_valid_q;
  reg     [DENT_W-1:0] cand_dent_q;
  reg                  cand_seq_q;
  reg     [DENT_W-1:0] draw_seq_ptr_q;
  reg                  draw_seq_phase_q;  // the pointer has not wrapped since reset

  reg     [ READY-1:0] slot_valid_q;
  reg     [ READY-1:0] slot_seq_q;
  reg     [DENT_W-1:0] slot_dent_q                                                  [0:READY-1];
  reg                  draw_shown_valid_q;
  reg     [SLOT_W-1:0] draw_shown_q;  // slot offered to the op that is now at S8

  // HOLD AT S8
  // Entries allocated by the op at S8 are in the holder tables only from the
  // next cycle, so the ready slots and the candidate are compared with them
  // directly. Every input is an argument, so that @* sees it. The function is
  // automatic because two always blocks call it, and a static copy would give
  // their arguments one set of variables with two drivers in some readers.
  function automatic held_at_s8;
    input [DENT_W-1:0] dent;
    input [1:0] hold_valid;
    input [2*DENT_W-1:0] hold_dent;
    input [TRACKERS-1:0] cap_valid;
    input [TRACKERS*DENT_W-1:0] cap_dent;
    integer k;
    begin
      held_at_s8 = 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        if (hold_valid[k] && (hold_dent[DENT_W*k+:DENT_W] == dent)) begin
          held_at_s8 = 1'b1;
        end
      end
      for (k = 0; k < TRACKERS; k = k + 1) begin
        if (cap_valid[k] && (cap_dent[DENT_W*k+:DENT_W] == dent)) begin
          held_at_s8 = 1'b1;
        end
      end
    end
  endfunction

  // CANDIDATE CHECK
  reg cand_held_c;
  reg cand_dup_c;
  always @* begin
    cand_held_c = held_at_s8(cand_dent_q, draw_hold_valid_s8, draw_hold_dent_s8, draw_cap_valid_s8,
                             draw_cap_dent_s8);
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (mshr_dent_lock[i] && (mshr_dent[DENT_W*i+:DENT_W] == cand_dent_q)) begin
        cand_held_c = 1'b1;
      end
    end
    for (i = 0; i < WBTS; i = i + 1) begin
      if (wbt_dent_lock[i] && (wbt_dent[DENT_W*i+:DENT_W] == cand_dent_q)) begin
        cand_held_c = 1'b1;
      end
    end
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (trk_dent_lock[i] && (trk_dent[DENT_W*i+:DENT_W] == cand_dent_q)) begin
        cand_held_c = 1'b1;
      end
    end
    cand_dup_c = 1'b0;
    for (i = 0; i < READY; i = i + 1) begin
      if (slot_valid_q[i] && (slot_dent_q[i] == cand_dent_q)) begin
        cand_dup_c = 1'b1;
      end
    end
  end

  // FREE SLOT
  reg              draw_free_any_c;
  reg [SLOT_W-1:0] draw_free_c;
  always @* begin
    draw_free_any_c = 1'b0;
    draw_free_c     = {SLOT_W{1'b0}};
    for (i = READY - 1; i >= 0; i = i - 1) begin
      if (!slot_valid_q[i]) begin
        draw_free_any_c = 1'b1;
        draw_free_c     = i[SLOT_W-1:0];
      end
    end
  end

  // A sequential candidate is never dropped, so every entry of the first pass
  // reaches a slot exactly once. No holder can have such an entry yet, so it
  // waits only in the unexpected case of a match.
  wire cand_reject = cand_held_c || cand_dup_c;
  wire cand_insert = cand_valid_q && !cand_reject && draw_free_any_c;
  wire cand_drop = cand_valid_q && cand_reject && !cand_seq_q;
  wire cand_load = draw_run && (!cand_valid_q || cand_insert || cand_drop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q     <= 1'b0;
      cand_dent_q      <= {DENT_W{1'b0}};
      cand_seq_q       <= 1'b0;
      draw_seq_ptr_q   <= {DENT_W{1'b0}};
      draw_seq_phase_q <= 1'b1;
    end else begin
      if (cand_load) begin
        cand_valid_q <= 1'b1;
        cand_seq_q   <= draw_seq_phase_q;
        if (draw_seq_phase_q) begin
          cand_dent_q    <= draw_seq_ptr_q;
          draw_seq_ptr_q <= draw_seq_ptr_q + 1'b1;
          if (draw_seq_ptr_q == LAST_ENTRY) begin
            draw_seq_phase_q <= 1'b0;
          end
        end else begin
          cand_dent_q <= draw_random;
        end
      end else if (cand_insert || cand_drop) begin
        cand_valid_q <= 1'b0;
      end
    end
  end

  // OFFER
  // The slot offered last cycle is not offered again while the op at S8
  // commits with it, even where that op allocates no MSHR. Sequential
  // entries go first and the oldest slot before the others, so the first
  // pass hands entries out in pointer order unless an op that took one
  // fails to commit.
  reg     [READY*READY-1:0] slot_older_q;  // bit READY * i + j: slot i entered before slot j
  reg     [      READY-1:0] slot_kill_c;
  reg     [      READY-1:0] slot_offer_c;
  reg     [      READY-1:0] slot_pick_c;
  reg     [      READY-1:0] slot_first_c;
  integer                   j;
  reg                       draw_offer_any_c;
  reg     [     SLOT_W-1:0] draw_offer_c;
  always @* begin
    for (i = 0; i < READY; i = i + 1) begin
      slot_kill_c[i] = slot_valid_q[i] &&
          held_at_s8(slot_dent_q[i], draw_hold_valid_s8, draw_hold_dent_s8, draw_cap_valid_s8,
                     draw_cap_dent_s8);
      slot_offer_c[i] = slot_valid_q[i] && !slot_kill_c[i] &&
          !(draw_take_s8 && draw_shown_valid_q && (draw_shown_q == i[SLOT_W-1:0]));
    end
    slot_pick_c = (|(slot_offer_c & slot_seq_q)) ? (slot_offer_c & slot_seq_q) : slot_offer_c;
    for (i = 0; i < READY; i = i + 1) begin
      slot_first_c[i] = slot_pick_c[i];
      for (j = 0; j < READY; j = j + 1) begin
        if (slot_pick_c[j] && slot_older_q[READY*j+i]) begin
          slot_first_c[i] = 1'b0;
        end
      end
    end
    draw_offer_any_c = |slot_offer_c;
    draw_offer_c = {SLOT_W{1'b0}};
    for (i = READY - 1; i >= 0; i = i - 1) begin
      if (slot_first_c[i]) begin
        draw_offer_c = i[SLOT_W-1:0];
      end
    end
  end

  // SLOTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q       <= {READY{1'b0}};
      slot_seq_q         <= {READY{1'b0}};
      slot_older_q       <= {(READY * READY) {1'b0}};
      draw_shown_valid_q <= 1'b0;
      draw_shown_q       <= {SLOT_W{1'b0}};
    end else begin
      for (i = 0; i < READY; i = i + 1) begin
        if (slot_kill_c[i] || (draw_take_s8 && draw_shown_valid_q &&
                               (draw_shown_q == i[SLOT_W-1:0]))) begin
          slot_valid_q[i] <= 1'b0;
        end
      end
      if (cand_insert) begin
        slot_valid_q[draw_free_c] <= 1'b1;
        slot_seq_q[draw_free_c]   <= cand_seq_q;
      end
      for (i = 0; i < READY; i = i + 1) begin
        for (j = 0; j < READY; j = j + 1) begin
          if (cand_insert && (i[SLOT_W-1:0] == draw_free_c) && (i != j)) begin
            slot_older_q[READY*j+i] <= 1'b1;
            slot_older_q[READY*i+j] <= 1'b0;
          end
        end
      end
      draw_shown_valid_q <= draw_offer_any_c;
      draw_shown_q       <= draw_offer_c;
    end
  end

  always @(posedge clk) begin
    if (cand_insert) begin
      slot_dent_q[draw_free_c] <= cand_dent_q;
    end
  end

  assign draw_valid_s7 = draw_offer_any_c;
  assign draw_dent_s7  = slot_dent_q[draw_offer_c];
  assign draw_seq_s7   = slot_seq_q[draw_offer_c];

endmodule
