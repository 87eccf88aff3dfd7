// Miss status holding registers with their line and location locks.
module bslc_sctl_mshr #(
    parameter MSHRS = 64,
    parameter ROW_W = 10
) (
    input clk,
    input rst_n,

    // allocation and release at S8
    input             mshr_alloc_valid,
    input [      5:0] mshr_alloc_idx,
    input [     31:0] mshr_alloc_line,
    input [      3:0] mshr_alloc_way,
    input [ROW_W-1:0] mshr_alloc_row,
    input             mshr_alloc_install,
    input             mshr_pass_release,
    input [      5:0] mshr_pass_idx_s8,
    input             mshr_pass_again,   // the pass saw a tag error and goes again

    // fill completion
    input       sdat_mshr_done,
    input [5:0] sdat_mshr_done_idx,
    input [1:0] sdat_mshr_done_resp,

    // invalidating pass request to S0
    output        mshr_pass_req,
    output [ 5:0] mshr_pass_idx,
    output [31:0] mshr_pass_line,
    input         mshr_pass_take,

    // lock comparison at S6, registered for S7
    input  [        31:0] mshr_cmp_tag_s6,
    input  [16*ROW_W-1:0] mshr_cmp_rows_s6,
    output [   MSHRS-1:0] mshr_line_match_s7,
    output [   MSHRS-1:0] mshr_loc_match_s7,
    output [        15:0] mshr_loc_lock_s7,

    // free entry for the S7 op, never the one the S8 op took
    input        mshr_pick_excl_valid,
    input  [5:0] mshr_pick_excl_idx,
    output       mshr_free_any,
    output [5:0] mshr_free_idx,

    // installing MSHRs in the row that relocation waits on, two cycles late
    input  [ROW_W-1:0] mshr_probe_row,
    output             mshr_row_busy,

    // holder state for retry readiness
    output [  MSHRS-1:0] mshr_valid,
    output [MSHRS*2-1:0] mshr_gen,
    output [        1:0] mshr_release_count
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_axi.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ENTRY STATE
  reg [MSHRS-1:0] mshr_valid_q;
  reg [MSHRS-1:0] mshr_install_q;
  reg [MSHRS-1:0] mshr_pending_q;  // failed fill waits for its pass
  reg [MSHRS*2-1:0] mshr_gen_q;
  reg [31:0] mshr_line_q[0:MSHRS-1];
  reg [3:0] mshr_way_q[0:MSHRS-1];
  reg [ROW_W-1:0] mshr_row_q[0:MSHRS-1];

  wire mshr_done_fail = sdat_mshr_done && (sdat_mshr_done_resp != BSLC_RESP_OKAY) &&
      mshr_install_q[sdat_mshr_done_idx];
  wire mshr_done_release = sdat_mshr_done && !mshr_done_fail;

  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_valid_q   <= {MSHRS{1'b0}};
      mshr_install_q <= {MSHRS{1'b0}};
      mshr_pending_q <= {MSHRS{1'b0}};
      mshr_gen_q     <= {(MSHRS * 2) {1'b0}};
    end else begin
      if (mshr_alloc_valid) begin
        mshr_valid_q[mshr_alloc_idx]    <= 1'b1;
        mshr_install_q[mshr_alloc_idx]  <= mshr_alloc_install;
        mshr_gen_q[2*mshr_alloc_idx+:2] <= mshr_gen_q[2*mshr_alloc_idx+:2] + 2'd1;
      end
      if (mshr_done_release) begin
        mshr_valid_q[sdat_mshr_done_idx] <= 1'b0;
      end
      if (mshr_done_fail) begin
        mshr_pending_q[sdat_mshr_done_idx] <= 1'b1;
      end
      if (mshr_pass_take) begin
        mshr_pending_q[mshr_pass_idx] <= 1'b0;
      end
      if (mshr_pass_again) begin
        mshr_pending_q[mshr_pass_idx_s8] <= 1'b1;
      end
      if (mshr_pass_release) begin
        mshr_valid_q[mshr_pass_idx_s8] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mshr_alloc_valid) begin
      mshr_line_q[mshr_alloc_idx] <= mshr_alloc_line;
      mshr_way_q[mshr_alloc_idx]  <= mshr_alloc_way;
      mshr_row_q[mshr_alloc_idx]  <= mshr_alloc_row;
    end
  end

  // PASS SELECT
  reg [5:0] mshr_pass_idx_c;
  always @* begin
    mshr_pass_idx_c = 6'd0;
    for (m = MSHRS - 1; m >= 0; m = m - 1) begin
      if (mshr_pending_q[m]) begin
        mshr_pass_idx_c = m[5:0];
      end
    end
  end

  assign mshr_pass_req  = |mshr_pending_q;
  assign mshr_pass_idx  = mshr_pass_idx_c;
  assign mshr_pass_line = mshr_line_q[mshr_pass_idx_c];

  // LOCK COMPARE
  reg [MSHRS-1:0] mshr_line_match_c;
  reg [MSHRS-1:0] mshr_loc_match_c;
  reg [     15:0] mshr_loc_lock_c;
  reg [MSHRS-1:0] mshr_line_match_q;
  reg [MSHRS-1:0] mshr_loc_match_q;
  reg [     15:0] mshr_loc_lock_q;

  always @* begin
    mshr_loc_lock_c = 16'd0;
    for (m = 0; m < MSHRS; m = m + 1) begin
      mshr_line_match_c[m] = mshr_valid_q[m] && (mshr_line_q[m] == mshr_cmp_tag_s6);
      mshr_loc_match_c[m] = mshr_valid_q[m] && mshr_install_q[m] &&
          (mshr_cmp_rows_s6[ROW_W*mshr_way_q[m]+:ROW_W] == mshr_row_q[m]);
      if (mshr_loc_match_c[m]) begin
        mshr_loc_lock_c[mshr_way_q[m]] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_line_match_q <= {MSHRS{1'b0}};
      mshr_loc_match_q  <= {MSHRS{1'b0}};
      mshr_loc_lock_q   <= 16'd0;
    end else begin
      mshr_line_match_q <= mshr_line_match_c;
      mshr_loc_match_q  <= mshr_loc_match_c;
      mshr_loc_lock_q   <= mshr_loc_lock_c;
    end
  end

  assign mshr_line_match_s7 = mshr_line_match_q;
  assign mshr_loc_match_s7  = mshr_loc_match_q;
  assign mshr_loc_lock_s7   = mshr_loc_lock_q;

  // ROW PROBE
  reg [MSHRS-1:0] mshr_in_row_q;
  reg             mshr_row_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_in_row_q   <= {MSHRS{1'b0}};
      mshr_row_busy_q <= 1'b0;
    end else begin
      for (m = 0; m < MSHRS; m = m + 1) begin
        mshr_in_row_q[m] <= mshr_valid_q[m] && mshr_install_q[m] && (mshr_row_q[m] == mshr_probe_row);
      end
      mshr_row_busy_q <= |mshr_in_row_q;
    end
  end

  assign mshr_row_busy = mshr_row_busy_q;

  // FREE PICK
  reg [MSHRS-1:0] mshr_free_vec;
  reg [      5:0] mshr_free_idx_c;
  always @* begin
    mshr_free_vec = ~mshr_valid_q;
    if (mshr_pick_excl_valid) begin
      mshr_free_vec[mshr_pick_excl_idx] = 1'b0;
    end
    mshr_free_idx_c = 6'd0;
    for (m = MSHRS - 1; m >= 0; m = m - 1) begin
      if (mshr_free_vec[m]) begin
        mshr_free_idx_c = m[5:0];
      end
    end
  end

  assign mshr_free_any      = |mshr_free_vec;
  assign mshr_free_idx      = mshr_free_idx_c;
  assign mshr_valid         = mshr_valid_q;
  assign mshr_gen           = mshr_gen_q;
  assign mshr_release_count = {1'b0, mshr_done_release} + {1'b0, mshr_pass_release};

endmodule
