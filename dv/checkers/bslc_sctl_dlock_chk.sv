// One holder of each kind per data entry, which the hit-entry encoding relies on.
module bslc_sctl_dlock_chk #(
    parameter int DENT_W   = 14,
    parameter int MSHRS    = 64,
    parameter int TRACKERS = 24
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [          MSHRS-1:0] mshr_dent_lock,
    input logic [   MSHRS*DENT_W-1:0] mshr_dent,
    input logic [       TRACKERS-1:0] trk_dent_lock,
    input logic [TRACKERS*DENT_W-1:0] trk_dent,
    input logic                       alloc_valid_s8,
    input logic [                5:0] alloc_idx_s8,
    input logic [         DENT_W-1:0] alloc_dent_s8,
    input logic                       hit_valid_s7,
    input logic [         DENT_W-1:0] hit_dent_s7
);

  int mshr_matches;
  int trk_matches;
  always_comb begin
    mshr_matches = 0;
    trk_matches  = 0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_dent_lock[m] && mshr_dent[DENT_W*m+:DENT_W] == hit_dent_s7 &&
          !(alloc_valid_s8 && alloc_idx_s8 == m))
        mshr_matches++;
    end
    if (alloc_valid_s8 && alloc_dent_s8 == hit_dent_s7) mshr_matches++;
    for (int t = 0; t < TRACKERS; t++) begin
      if (trk_dent_lock[t] && trk_dent[DENT_W*t+:DENT_W] == hit_dent_s7) trk_matches++;
    end
  end

  a_one_mshr_holder :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid_s7 |-> mshr_matches <= 1)
  else $error("%m: %0d MSHRs hold data entry %0d", $sampled(mshr_matches), $sampled(hit_dent_s7));

  a_one_tracker_holder :
  assert property (@(posedge clk) disable iff (!rst_n) hit_valid_s7 |-> trk_matches <= 1)
  else $error("%m: %0d trackers hold data entry %0d", $sampled(trk_matches), $sampled(hit_dent_s7));

endmodule

`default_nettype none

bind bslc_sctl_dlock bslc_sctl_dlock_chk #(
    .DENT_W  (DENT_W),
    .MSHRS   (MSHRS),
    .TRACKERS(TRACKERS)
) u_dlock_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mshr_dent_lock(mshr_dent_lock),
    .mshr_dent     (mshr_dent),
    .trk_dent_lock (trk_dent_lock),
    .trk_dent      (trk_dent),
    .alloc_valid_s8(dlock_alloc_valid_s8),
    .alloc_idx_s8  (dlock_alloc_idx_s8),
    .alloc_dent_s8 (dlock_alloc_dent_s8),
    .hit_valid_s7  (lk_hit_valid_s7),
    .hit_dent_s7   (lk_hit_dent_s7)
);

`default_nettype wire
