// Miss status holding registers with their line and location locks.
module bslc_sctl_mshr #(
    parameter BUILD  = 0,
    parameter MSHRS  = 64,
    parameter ROW_W  = 10,
    parameter DENT_W = 14,
    parameter RSETS  = (BUILD == 1) ? 2 : 16,  // independent rows of an op
    parameter LBANKS = (BUILD == 1) ? 24 : 16  // banks of the location lock vector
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
    input             mshr_pass_again,     // the pass saw a tag error and goes again

    // decoupled build: data entry, own location and evict pass
    input [       4:0] mshr_alloc_bank,
    input [DENT_W-1:0] mshr_alloc_dent,
    input              mshr_alloc_evict,   // random draw, an evict pass must commit first
    input [      53:0] mshr_alloc_op,      // {wfull, wslot, req} for the released fill or write
    input              mshr_evict_done,
    input              mshr_evict_redraw,  // uncorrectable reverse pointer, new entry below
    input [DENT_W-1:0] mshr_redraw_dent,

    // fill completion
    input       sdat_mshr_done,
    input [5:0] sdat_mshr_done_idx,
    input [1:0] sdat_mshr_done_resp,

    // invalidating pass request to S0
    output              mshr_pass_req,
    output [       5:0] mshr_pass_idx,
    output [      31:0] mshr_pass_line,
    output [       2:0] mshr_pass_sub,
    output [DENT_W-1:0] mshr_pass_dent,
    output [      14:0] mshr_pass_aux,
    output [      47:0] mshr_pass_reqw,
    output [       4:0] mshr_pass_wslot,
    output              mshr_pass_wfull,
    input               mshr_pass_take,

    // lock comparison at S6, registered for S7
    input  [           31:0] mshr_cmp_tag_s6,
    input  [RSETS*ROW_W-1:0] mshr_cmp_rows_s6,
    output [      MSHRS-1:0] mshr_line_match_s7,
    output [      MSHRS-1:0] mshr_loc_match_s7,
    output [     LBANKS-1:0] mshr_loc_lock_s7,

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
    output [        1:0] mshr_release_count,

    // data-entry holders, decoupled build
    output [       MSHRS-1:0] mshr_dent_lock,
    output [       MSHRS-1:0] mshr_evict_pending,
    output [MSHRS*DENT_W-1:0] mshr_dent
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_axi.vh"
  `include "bslc_cfg.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ENTRY STATE
  reg [MSHRS-1:0] mshr_valid_q;
  reg [MSHRS-1:0] mshr_install_q;
  reg [MSHRS-1:0] mshr_pending_q;  // failed fill waits for its pass
  reg [MSHRS*2-1:0] mshr_gen_q;
  reg [31:0] mshr_line_q[0:MSHRS-1];
  reg [3:0] mshr_way_q[0:MSHRS-1];
  reg [ROW_W-1:0] mshr_row_q[0:MSHRS-1];

  // Evict pass state, decoupled build only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MSHRS-1:0] mshr_skew;  // way and row as above, for the decoupled compare
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MSHRS-1:0] mshr_evict_req;  // an evict pass is to be issued
  wire [MSHRS-1:0] mshr_evict_pend;  // the evict pass has not committed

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
      if (mshr_pass_again && !mshr_evict_pend[mshr_pass_idx_s8]) begin
        mshr_pending_q[mshr_pass_idx_s8] <= 1'b1;
      end
      if (mshr_pass_release) begin
        mshr_valid_q[mshr_pass_idx_s8] <= 1'b0;
      end
    end
  end

  // The decoupled build keeps the bank as skew and way. Bank minus 12 has
  // the low bits of bank plus 4.
  wire mshr_alloc_skew = (BUILD == BSLC_BUILD_DECOUPLED) && (mshr_alloc_bank >= 5'd12);
  wire [3:0] mshr_alloc_way_c = (BUILD != BSLC_BUILD_DECOUPLED) ? mshr_alloc_way :
      mshr_alloc_skew ? (mshr_alloc_bank[3:0] + 4'd4) : mshr_alloc_bank[3:0];

  always @(posedge clk) begin
    if (mshr_alloc_valid) begin
      mshr_line_q[mshr_alloc_idx] <= mshr_alloc_line;
      mshr_way_q[mshr_alloc_idx]  <= mshr_alloc_way_c;
      mshr_row_q[mshr_alloc_idx]  <= mshr_alloc_row;
    end
  end

  // PASS SELECT
  // The pass offered to S0 is picked a cycle ahead from the registered
  // requests and registered with its line. Only a take clears a request, so
  // a registered pick that was not taken is still requested. The next pick
  // leaves out the current one, and the late take only chooses between the
  // two.
  wire [MSHRS-1:0] mshr_pass_vec = mshr_pending_q | mshr_evict_req;
  reg              mshr_pick_valid_q;
  reg  [      5:0] mshr_pick_idx_q;
  reg  [     31:0] mshr_pick_line_q;
  reg  [MSHRS-1:0] mshr_next_vec;
  reg  [      5:0] mshr_next_idx_c;
  always @* begin
    mshr_next_vec = mshr_pass_vec;
    if (mshr_pick_valid_q) begin
      mshr_next_vec[mshr_pick_idx_q] = 1'b0;
    end
    mshr_next_idx_c = 6'd0;
    for (m = MSHRS - 1; m >= 0; m = m - 1) begin
      if (mshr_next_vec[m]) begin
        mshr_next_idx_c = m[5:0];
      end
    end
  end

  wire mshr_pick_move = mshr_pass_take || !mshr_pick_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_pick_valid_q <= 1'b0;
      mshr_pick_idx_q   <= 6'd0;
    end else if (mshr_pick_move) begin
      mshr_pick_valid_q <= |mshr_next_vec;
      mshr_pick_idx_q   <= mshr_next_idx_c;
    end
  end

  always @(posedge clk) begin
    if (mshr_pick_move) begin
      mshr_pick_line_q <= mshr_line_q[mshr_next_idx_c];
    end
  end

  assign mshr_pass_req  = mshr_pick_valid_q;
  assign mshr_pass_idx  = mshr_pick_idx_q;
  assign mshr_pass_line = mshr_pick_line_q;

  // DECOUPLED HOLDER STATE AND PASS FIELDS
  generate
    if (BUILD == BSLC_BUILD_DECOUPLED) begin : g_dent
      reg [MSHRS-1:0] mshr_skew_q;
      reg [MSHRS-1:0] mshr_evict_req_q;
      reg [MSHRS-1:0] mshr_evict_pend_q;
      reg [DENT_W-1:0] mshr_dent_q[0:MSHRS-1];
      reg [      53:0] mshr_op_q  [0:MSHRS-1];

      // EVICT PASS STATE
      // A pass that replays goes again as the kind it was, and a redraw after
      // an uncorrectable reverse pointer issues a new evict pass for the new
      // entry.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mshr_skew_q       <= {MSHRS{1'b0}};
          mshr_evict_req_q  <= {MSHRS{1'b0}};
          mshr_evict_pend_q <= {MSHRS{1'b0}};
        end else begin
          if (mshr_alloc_valid) begin
            mshr_skew_q[mshr_alloc_idx]       <= mshr_alloc_skew;
            mshr_evict_req_q[mshr_alloc_idx]  <= mshr_alloc_evict;
            mshr_evict_pend_q[mshr_alloc_idx] <= mshr_alloc_evict;
          end
          if (mshr_pass_take) begin
            mshr_evict_req_q[mshr_pass_idx] <= 1'b0;
          end
          if ((mshr_pass_again || mshr_evict_redraw) && mshr_evict_pend_q[mshr_pass_idx_s8] &&
              !mshr_evict_done) begin
            mshr_evict_req_q[mshr_pass_idx_s8] <= 1'b1;
          end
          if (mshr_evict_done) begin
            mshr_evict_pend_q[mshr_pass_idx_s8] <= 1'b0;
          end
        end
      end

      assign mshr_skew       = mshr_skew_q;
      assign mshr_evict_req  = mshr_evict_req_q;
      assign mshr_evict_pend = mshr_evict_pend_q;

      always @(posedge clk) begin
        if (mshr_alloc_valid) begin
          mshr_dent_q[mshr_alloc_idx] <= mshr_alloc_dent;
          mshr_op_q[mshr_alloc_idx]   <= mshr_alloc_op;
        end
        if (mshr_evict_redraw) begin
          mshr_dent_q[mshr_pass_idx_s8] <= mshr_redraw_dent;
        end
      end

      genvar h;
      for (h = 0; h < MSHRS; h = h + 1) begin : g_holder
        assign mshr_dent[DENT_W*h+:DENT_W] = mshr_dent_q[h];
      end

      assign mshr_dent_lock = mshr_valid_q & mshr_install_q;
      assign mshr_evict_pending = mshr_valid_q & mshr_evict_pend_q;
      assign mshr_pass_sub = mshr_pending_q[mshr_pick_idx_q] ? SCTL_PASS_INVAL : SCTL_PASS_EVICT;
      assign mshr_pass_dent = mshr_dent_q[mshr_pick_idx_q];
      // The AUX row field is 10 bits wide at every size.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROW_W+9:0] mshr_pass_row_ext = {10'd0, mshr_row_q[mshr_pick_idx_q]};
      /* verilator lint_on UNUSEDSIGNAL */
      assign mshr_pass_aux = {
        mshr_skew_q[mshr_pick_idx_q], mshr_way_q[mshr_pick_idx_q], mshr_pass_row_ext[9:0]
      };
      assign mshr_pass_reqw = mshr_op_q[mshr_pick_idx_q][47:0];
      assign mshr_pass_wslot = mshr_op_q[mshr_pick_idx_q][52:48];
      assign mshr_pass_wfull = mshr_op_q[mshr_pick_idx_q][53];
      // The skewed way input is not used in this build.
      /* verilator lint_off UNUSEDSIGNAL */
      wire mshr_unused = ^mshr_alloc_way;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_no_dent
      /* verilator lint_off UNUSEDSIGNAL */
      wire mshr_unused = ^{mshr_alloc_bank, mshr_alloc_dent, mshr_alloc_op, mshr_alloc_evict,
                           mshr_evict_done, mshr_evict_redraw, mshr_redraw_dent, mshr_alloc_skew};
      /* verilator lint_on UNUSEDSIGNAL */
      assign mshr_skew          = {MSHRS{1'b0}};
      assign mshr_evict_req     = {MSHRS{1'b0}};
      assign mshr_evict_pend    = {MSHRS{1'b0}};
      assign mshr_dent          = {(MSHRS * DENT_W) {1'b0}};
      assign mshr_dent_lock     = {MSHRS{1'b0}};
      assign mshr_evict_pending = {MSHRS{1'b0}};
      assign mshr_pass_sub      = SCTL_PASS_INVAL;
      assign mshr_pass_dent     = {DENT_W{1'b0}};
      assign mshr_pass_aux      = 15'd0;
      assign mshr_pass_reqw     = 48'd0;
      assign mshr_pass_wslot    = 5'd0;
      assign mshr_pass_wfull    = 1'b0;
    end
  endgenerate

  // LOCK COMPARE
  reg [ MSHRS-1:0] mshr_line_match_c;
  reg [ MSHRS-1:0] mshr_loc_match_c;
  reg [LBANKS-1:0] mshr_loc_lock_c;
  reg [ MSHRS-1:0] mshr_line_match_q;
  reg [ MSHRS-1:0] mshr_loc_match_q;
  reg [LBANKS-1:0] mshr_loc_lock_q;

  always @* begin
    for (m = 0; m < MSHRS; m = m + 1) begin
      mshr_line_match_c[m] = mshr_valid_q[m] && (mshr_line_q[m] == mshr_cmp_tag_s6);
    end
  end

  // A decoupled location is a skew, a way and a row, in bank 12 * skew + way.
  generate
    if (BUILD == BSLC_BUILD_DECOUPLED) begin : g_loc_dec
      reg [4:0] mshr_bank_c;
      always @* begin
        mshr_loc_lock_c = {LBANKS{1'b0}};
        for (m = 0; m < MSHRS; m = m + 1) begin
          mshr_loc_match_c[m] = mshr_valid_q[m] && mshr_install_q[m] &&
              (mshr_cmp_rows_s6[ROW_W*mshr_skew[m]+:ROW_W] == mshr_row_q[m]);
          mshr_bank_c = {1'b0, mshr_way_q[m]} + (mshr_skew[m] ? 5'd12 : 5'd0);
          if (mshr_loc_match_c[m]) begin
            mshr_loc_lock_c[mshr_bank_c] = 1'b1;
          end
        end
      end
    end else begin : g_loc_skew
      always @* begin
        mshr_loc_lock_c = {LBANKS{1'b0}};
        for (m = 0; m < MSHRS; m = m + 1) begin
          mshr_loc_match_c[m] = mshr_valid_q[m] && mshr_install_q[m] &&
              (mshr_cmp_rows_s6[ROW_W*mshr_way_q[m]+:ROW_W] == mshr_row_q[m]);
          if (mshr_loc_match_c[m]) begin
            mshr_loc_lock_c[mshr_way_q[m]] = 1'b1;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mshr_line_match_q <= {MSHRS{1'b0}};
      mshr_loc_match_q  <= {MSHRS{1'b0}};
      mshr_loc_lock_q   <= {LBANKS{1'b0}};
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
