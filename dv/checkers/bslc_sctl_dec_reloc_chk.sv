module bslc_sctl_dec_reloc_chk #(
    parameter int ROWS   = 1024,
    parameter int DENT_W = 14
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 reloc_take,
    input logic                 reloc_capture,
    input logic [          4:0] reloc_trk,
    input logic                 capture_busy,
    input logic                 pause_seen,
    input logic                 paused,
    input logic                 cap_commit_s8,
    input logic                 cap_retry_s8,
    input logic                 abandon_s8,
    input logic                 move_commit_s8,
    input logic                 move_fail_s8,
    input logic [          4:0] move_trk_s8,
    input logic                 motion_wr_s8,
    input logic [          4:0] motion_wr_trk_s8,
    input logic [         23:0] trk_busy,
    input logic [         23:0] trk_pend,
    input logic [24*DENT_W-1:0] trk_dent,
    input logic [         10:0] reloc_ptr,
    input logic                 kc_trans_active
);

  logic dup_dent;
  always_comb begin
    dup_dent = 1'b0;
    for (int i = 0; i < 24; i++) begin
      for (int j = i + 1; j < 24; j++) begin
        if (trk_busy[i] && trk_busy[j] && trk_dent[DENT_W*i+:DENT_W] == trk_dent[DENT_W*j+:DENT_W])
          dup_dent = 1'b1;
      end
    end
  end

  // Values of the previous cycle
  logic [10:0] ptr_q;
  logic        trans_q;
  logic        step_q;
  logic        move_q;
  logic [ 4:0] move_trk_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q      <= '0;
      trans_q    <= 1'b0;
      step_q     <= 1'b0;
      move_q     <= 1'b0;
      move_trk_q <= '0;
    end else begin
      ptr_q      <= reloc_ptr;
      trans_q    <= kc_trans_active;
      step_q     <= cap_commit_s8 && !abandon_s8 && !cap_retry_s8;
      move_q     <= move_commit_s8;
      move_trk_q <= move_trk_s8;
    end
  end

  a_dent_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_dent)
  else $error("%m: two trackers hold one data entry");

  a_capture_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      reloc_take && reloc_capture |-> (trk_busy == '0) && !capture_busy && !pause_seen)
  else $error("%m: capture started while a row is in motion or paused");

  a_pass_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      reloc_take && !reloc_capture |-> reloc_trk < 24 && trk_pend[reloc_trk])
  else $error("%m: destination pass for tracker %0d, which owes none", $sampled(reloc_trk));

  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cap_commit_s8 || cap_retry_s8, move_commit_s8, move_fail_s8, motion_wr_s8}
  ))
  else $error("%m: two relocation commits in one cycle");

  a_move_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      move_commit_s8 || move_fail_s8 |-> trk_busy[move_trk_s8] && !trk_pend[move_trk_s8])
  else $error("%m: destination pass commit for free tracker %0d", $sampled(move_trk_s8));

  a_release_at_move :
  assert property (@(posedge clk) disable iff (!rst_n) move_q |-> !trk_busy[move_trk_q])
  else $error("%m: tracker %0d not released at its move", move_trk_q);

  a_motion_busy :
  assert property (@(posedge clk) disable iff (!rst_n) motion_wr_s8 |-> trk_busy[motion_wr_trk_s8])
  else $error("%m: write in motion for free tracker %0d", $sampled(motion_wr_trk_s8));


  a_ptr_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      trans_q |-> (reloc_ptr == ptr_q) || ((reloc_ptr == ptr_q + 11'd1) && step_q))
  else $error("%m: pointer moved from %0d to %0d without a completed capture", ptr_q, reloc_ptr);

  a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reloc_ptr) <= ROWS)
  else $error("%m: pointer %0d past the last row", reloc_ptr);

  a_paused_idle :
  assert property (@(posedge clk) disable iff (!rst_n) paused |-> (trk_busy == '0) && !capture_busy)
  else $error("%m: paused with a row in motion");

endmodule

`default_nettype none

bind bslc_sctl_dec_reloc bslc_sctl_dec_reloc_chk #(
    .ROWS  (ROWS),
    .DENT_W(DENT_W)
) u_dec_reloc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reloc_take      (reloc_take),
    .reloc_capture   (reloc_capture),
    .reloc_trk       (reloc_trk),
    .capture_busy    (reloc_capture_busy_q),
    .pause_seen      (reloc_pause_q),
    .paused          (reloc_paused_q),
    .cap_commit_s8   (cap_commit_s8),
    .cap_retry_s8    (cap_retry_s8),
    .abandon_s8      (cap_abandon_s8),
    .move_commit_s8  (move_commit_s8),
    .move_fail_s8    (move_fail_s8),
    .move_trk_s8     (move_trk_s8),
    .motion_wr_s8    (motion_wr_s8),
    .motion_wr_trk_s8(motion_wr_trk_s8),
    .trk_busy        (trk_busy_q),
    .trk_pend        (trk_pend_q),
    .trk_dent        (trk_dent),
    .reloc_ptr       (reloc_ptr_q),
    .kc_trans_active (kc_trans_active)
);

`default_nettype wire
