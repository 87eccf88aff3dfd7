// Data-location locks of the decoupled build, per bank at S7 and for the hit entry at S8.
module bslc_sctl_dlock #(
    parameter BANKS    = 24,
    parameter DENT_W   = 14,
    parameter MSHRS    = 64,
    parameter TRACKERS = 24
) (
    input clk,
    input rst_n,

    // holder tables
    input [          MSHRS-1:0] mshr_dent_lock,
    input [          MSHRS-1:0] mshr_evict_pending,
    input [   MSHRS*DENT_W-1:0] mshr_dent,
    input [        MSHRS*2-1:0] mshr_gen,
    input [       TRACKERS-1:0] trk_dent_lock,
    input [TRACKERS*DENT_W-1:0] trk_dent,
    input [     TRACKERS*2-1:0] trk_gen,

    // data entry written into an MSHR by the op at S8
    input              dlock_alloc_valid_s8,
    input [       5:0] dlock_alloc_idx_s8,
    input [DENT_W-1:0] dlock_alloc_dent_s8,
    input              dlock_alloc_evict_s8,  // its evict pass is still to commit
    input              dlock_alloc_new_s8,    // a new allocation, so the generation steps

    // stored pointers of the op at S7
    input  [BANKS*DENT_W-1:0] dlock_fptr_s7,
    output [       BANKS-1:0] dent_held_s7,

    // hit entry of the op at S7, result for the same op at S8
    input               lk_hit_valid_s7,
    input  [DENT_W-1:0] lk_hit_dent_s7,
    output              dlock_hit_s8,
    output [       2:0] dlock_kind_s8,
    output [      10:0] dlock_idx_s8,
    output [       1:0] dlock_gen_s8
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  integer b;
  integer m;
  integer t;

  // EVICT-PENDING ENTRIES PER BANK
  // An owner that an evict pass is about to invalidate must not become a
  // victim whose data entry is reused, and must not be captured. The op at S8
  // is compared as well, because its MSHR is in the table only from the next
  // cycle.
  reg [BANKS-1:0] dent_held_c;
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      dent_held_c[b] = dlock_alloc_valid_s8 && dlock_alloc_evict_s8 &&
          (dlock_alloc_dent_s8 == dlock_fptr_s7[DENT_W*b+:DENT_W]);
      for (m = 0; m < MSHRS; m = m + 1) begin
        if (mshr_evict_pending[m] &&
            (mshr_dent[DENT_W*m+:DENT_W] == dlock_fptr_s7[DENT_W*b+:DENT_W])) begin
          dent_held_c[b] = 1'b1;
        end
      end
    end
  end

  assign dent_held_s7 = dent_held_c;

  // HIT ENTRY
  // A data entry has at most one holder of each kind, so the index and the
  // generation are ORed over the matches instead of taken by priority. An
  // MSHR goes ahead of a tracker.
  reg       hit_mshr_c;
  reg [5:0] hit_mshr_idx_c;
  reg [1:0] hit_mshr_gen_c;
  reg       hit_trk_c;
  reg [4:0] hit_trk_idx_c;
  reg [1:0] hit_trk_gen_c;
  reg [1:0] alloc_gen_c;

  always @* begin
    alloc_gen_c = mshr_gen[2*dlock_alloc_idx_s8+:2] + {1'b0, dlock_alloc_new_s8};
    hit_mshr_c = dlock_alloc_valid_s8 && (dlock_alloc_dent_s8 == lk_hit_dent_s7);
    hit_mshr_idx_c = hit_mshr_c ? dlock_alloc_idx_s8 : 6'd0;
    hit_mshr_gen_c = hit_mshr_c ? alloc_gen_c : 2'd0;
    for (m = 0; m < MSHRS; m = m + 1) begin
      if (mshr_dent_lock[m] && (mshr_dent[DENT_W*m+:DENT_W] == lk_hit_dent_s7)) begin
        hit_mshr_c     = 1'b1;
        hit_mshr_idx_c = hit_mshr_idx_c | m[5:0];
        hit_mshr_gen_c = hit_mshr_gen_c | mshr_gen[2*m+:2];
      end
    end

    hit_trk_c     = 1'b0;
    hit_trk_idx_c = 5'd0;
    hit_trk_gen_c = 2'd0;
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (trk_dent_lock[t] && (trk_dent[DENT_W*t+:DENT_W] == lk_hit_dent_s7)) begin
        hit_trk_c     = 1'b1;
        hit_trk_idx_c = hit_trk_idx_c | t[4:0];
        hit_trk_gen_c = hit_trk_gen_c | trk_gen[2*t+:2];
      end
    end
  end

  // S8 REGISTERS
  reg        dlock_hit_q;
  reg [ 2:0] dlock_kind_q;
  reg [10:0] dlock_idx_q;
  reg [ 1:0] dlock_gen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dlock_hit_q  <= 1'b0;
      dlock_kind_q <= SCTL_HOLD_NONE;
      dlock_idx_q  <= 11'd0;
      dlock_gen_q  <= 2'd0;
    end else begin
      dlock_hit_q <= lk_hit_valid_s7 && (hit_mshr_c || hit_trk_c);
      if (hit_mshr_c) begin
        dlock_kind_q <= SCTL_HOLD_MSHR;
        dlock_idx_q  <= {5'd0, hit_mshr_idx_c};
        dlock_gen_q  <= hit_mshr_gen_c;
      end else begin
        dlock_kind_q <= SCTL_HOLD_TRK_FREE;
        dlock_idx_q  <= {6'd0, hit_trk_idx_c};
        dlock_gen_q  <= hit_trk_gen_c;
      end
    end
  end

  assign dlock_hit_s8  = dlock_hit_q;
  assign dlock_kind_s8 = dlock_kind_q;
  assign dlock_idx_s8  = dlock_idx_q;
  assign dlock_gen_s8  = dlock_gen_q;

endmodule
