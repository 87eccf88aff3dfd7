// Relocation engine: access debt, row pointer, row stop and capture, and the move trackers.
module bslc_sctl_reloc #(
    parameter ROWS  = 1024,
    parameter ROW_W = 10
) (
    input clk,
    input rst_n,

    input        kc_trans_active,  // the slice's view, one cycle late
    input        kc_trans_now,     // the flag as key control drives it
    input [15:0] cfg_reloc_period,
    input        take_demand,

    // maintenance holds relocation at a row boundary
    input        mnt_reloc_pause,
    output       reloc_paused,

    // op request to S0
    output             reloc_req,
    output             reloc_overdue,
    output             reloc_capture,
    output [      3:0] reloc_trk,
    output [     31:0] reloc_tag,
    output [      3:0] reloc_part,
    output [ROW_W-1:0] reloc_row,
    input              reloc_take,

    // MSHR locations in the stopped row
    output [ROW_W-1:0] reloc_probe_row,
    input              mshr_row_busy,

    // S8 commits
    input             cap_commit_s8,
    input             cap_retry_s8,  // the capture saw a tag error and goes again
    input [     15:0] cap_vec_s8,
    input [16*39-1:0] cap_entry_s8,
    input             move_commit_s8,
    input             move_fail_s8,
    input [      3:0] move_trk_s8,
    input [      3:0] move_bank_s8,
    input [ROW_W-1:0] move_row_s8,
    input             swap_wr_s8,
    input [      3:0] swap_wr_trk_s8,

    // destination write landed
    input       sdat_reloc_done,
    input [3:0] sdat_reloc_done_idx,

    // lock compare at S6, registered for S7
    input  [        31:0] cmp_tag_s6,
    input  [16*ROW_W-1:0] cmp_rows_s6,
    output [        15:0] trk_line_match_s7,
    output [        15:0] trk_loc_match_s7,
    output [        15:0] trk_loc_lock_s7,
    output [        15:0] stop_vec_s7,
    output [        10:0] stop_row_s7,
    output [        15:0] trk_dirty,
    output [ROW_W-1:0]    cap_row,

    // holder state for retry readiness
    output [15:0] trk_busy,
    output [15:0] trk_line_lock,
    output [31:0] trk_gen,
    output [10:0] reloc_ptr,
    output [10:0] reloc_ptr_next,

    // slice status
    output sl_reloc_done,
    output sl_reloc_busy
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [SCTL_PTR_W-1:0] LAST_PTR = ROWS;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] WAIT_DONE = SCTL_RELOC_WAIT;

  integer t;

  // ACCESS DEBT
  // Each run of RELOC_PERIOD demand accesses owes one row. A period of zero
  // counts as one. The debt never needs to exceed the rows left.
  reg  [          15:0] reloc_access_q;
  reg  [SCTL_PTR_W-1:0] reloc_debt_q;
  reg  [SCTL_PTR_W-1:0] reloc_ptr_q;
  reg                   reloc_capture_busy_q;  // capture between S0 and S8

  wire [          15:0] reloc_period = (cfg_reloc_period == 16'd0) ? 16'd1 : cfg_reloc_period;
  wire                  reloc_count = kc_trans_active && take_demand;
  wire reloc_period_end = reloc_count && ((reloc_access_q + 16'd1) >= reloc_period);
  wire                  reloc_step = cap_commit_s8;

  wire [SCTL_PTR_W-1:0] reloc_debt_next = !kc_trans_active ? {SCTL_PTR_W{1'b0}} :
      reloc_debt_q + {{(SCTL_PTR_W - 1) {1'b0}}, reloc_period_end && (reloc_debt_q != LAST_PTR)} -
      {{(SCTL_PTR_W - 1) {1'b0}}, reloc_step};
  assign reloc_ptr_next = !kc_trans_active ? {SCTL_PTR_W{1'b0}} :
      reloc_ptr_q + {{(SCTL_PTR_W - 1) {1'b0}}, reloc_step};

  // The stop is worked out from next-cycle values, so it names exactly the
  // row the pointer will hold and is never left on a row already passed.
  wire reloc_owe_next = kc_trans_active && (reloc_ptr_next != LAST_PTR) &&
      (reloc_debt_next != {SCTL_PTR_W{1'b0}});

  reg reloc_stop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_access_q       <= 16'd0;
      reloc_debt_q         <= {SCTL_PTR_W{1'b0}};
      reloc_ptr_q          <= {SCTL_PTR_W{1'b0}};
      reloc_stop_q         <= 1'b0;
      reloc_capture_busy_q <= 1'b0;
    end else begin
      if (!kc_trans_active || reloc_period_end) begin
        reloc_access_q <= 16'd0;
      end else if (reloc_count) begin
        reloc_access_q <= reloc_access_q + 16'd1;
      end
      reloc_debt_q <= reloc_debt_next;
      reloc_ptr_q  <= reloc_ptr_next;
      reloc_stop_q <= reloc_owe_next;
      if (reloc_take && reloc_capture) begin
        reloc_capture_busy_q <= 1'b1;
      end else if (cap_commit_s8 || cap_retry_s8) begin
        reloc_capture_busy_q <= 1'b0;
      end
    end
  end

  // WAIT
  // A capture starts a fixed time after the stop rose or the pointer last
  // stepped. That covers ops that chose a location before they saw the stop,
  // lets the MSHR probe see the new row, and keeps pointer steps far enough
  // apart that an op sees at most one step between I3 and S4.
  reg [WAIT_W-1:0] reloc_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_wait_q <= {WAIT_W{1'b0}};
    end else if (!reloc_stop_q || reloc_step) begin
      reloc_wait_q <= {WAIT_W{1'b0}};
    end else if (reloc_wait_q != WAIT_DONE) begin
      reloc_wait_q <= reloc_wait_q + 1'b1;
    end
  end

  assign reloc_probe_row = reloc_ptr_q[ROW_W-1:0];

  // TRACKERS
  // Tracker t moves the line captured from bank t. Its line lock lasts from
  // capture to the destination-pass commit, its destination lock from then
  // until the data side reports the destination write.
  reg [15:0] trk_busy_q;
  reg [15:0] trk_line_q;  // line and source location locked
  reg [15:0] trk_pend_q;  // a destination pass is owed
  reg [15:0] trk_moved_q;  // destination location locked
  reg [15:0] trk_dirty_q;
  reg [15:0] trk_merged_q;
  reg [31:0] trk_gen_q;
  reg [31:0] trk_tag_q[0:15];
  reg [3:0] trk_part_q[0:15];
  reg [3:0] trk_dst_bank_q[0:15];
  reg [ROW_W-1:0] trk_dst_row_q[0:15];
  reg [ROW_W-1:0] reloc_cap_row_q;

  // Lowest tracker that owes a pass.
  reg [3:0] reloc_next_trk;
  always @* begin
    reloc_next_trk = 4'd0;
    for (t = 15; t >= 0; t = t - 1) begin
      if (trk_pend_q[t]) begin
        reloc_next_trk = t[3:0];
      end
    end
  end

  wire reloc_capture_ready = reloc_stop_q && (reloc_wait_q == WAIT_DONE) &&
      !reloc_capture_busy_q && (trk_busy_q == 16'd0) && !mshr_row_busy && !mnt_reloc_pause;

  // No capture starts under the pause, so once the last one has committed
  // and its moves are done no line is in motion.
  assign reloc_paused = mnt_reloc_pause && !reloc_capture_busy_q && (trk_busy_q == 16'd0);
  wire reloc_move_ready = |trk_pend_q;

  assign reloc_req     = reloc_capture_ready || reloc_move_ready;
  assign reloc_capture = !reloc_move_ready;
  assign reloc_trk     = reloc_next_trk;
  assign reloc_tag     = reloc_move_ready ? trk_tag_q[reloc_next_trk] : 32'd0;
  assign reloc_part    = reloc_move_ready ? trk_part_q[reloc_next_trk] : 4'd0;
  assign reloc_row     = reloc_move_ready ? reloc_cap_row_q : reloc_ptr_q[ROW_W-1:0];
  assign reloc_overdue = (reloc_debt_q > {{(SCTL_PTR_W - 2) {1'b0}}, 2'd1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_busy_q      <= 16'd0;
      trk_line_q      <= 16'd0;
      trk_pend_q      <= 16'd0;
      trk_moved_q     <= 16'd0;
      trk_dirty_q     <= 16'd0;
      trk_merged_q    <= 16'd0;
      trk_gen_q       <= 32'd0;
      reloc_cap_row_q <= {ROW_W{1'b0}};
    end else begin
      if (cap_commit_s8) begin
        reloc_cap_row_q <= reloc_ptr_q[ROW_W-1:0];
      end
      for (t = 0; t < 16; t = t + 1) begin
        if (cap_commit_s8 && cap_vec_s8[t]) begin
          trk_busy_q[t]      <= 1'b1;
          trk_line_q[t]      <= 1'b1;
          trk_pend_q[t]      <= 1'b1;
          trk_moved_q[t]     <= 1'b0;
          trk_merged_q[t]    <= 1'b0;
          trk_dirty_q[t]     <= cap_entry_s8[39*t+BSLC_TE_DIRTY_BIT];
          trk_gen_q[2*t+:2]  <= trk_gen_q[2*t+:2] + 2'd1;
        end
        if (reloc_take && !reloc_capture && (reloc_next_trk == t[3:0])) begin
          trk_pend_q[t] <= 1'b0;
        end
        if (move_fail_s8 && (move_trk_s8 == t[3:0])) begin
          trk_pend_q[t] <= 1'b1;
        end
        if (move_commit_s8 && (move_trk_s8 == t[3:0])) begin
          trk_line_q[t]  <= 1'b0;
          trk_moved_q[t] <= 1'b1;
        end
        if (swap_wr_s8 && (swap_wr_trk_s8 == t[3:0])) begin
          trk_merged_q[t] <= 1'b1;
        end
        if (sdat_reloc_done && (sdat_reloc_done_idx == t[3:0])) begin
          trk_busy_q[t]  <= 1'b0;
          trk_moved_q[t] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < 16; t = t + 1) begin
      if (cap_commit_s8 && cap_vec_s8[t]) begin
        trk_tag_q[t]  <= cap_entry_s8[39*t+BSLC_TE_TAG_LSB+:BSLC_TAG_W];
        trk_part_q[t] <= cap_entry_s8[39*t+BSLC_TE_PART_LSB+:BSLC_PART_W];
      end
      if (move_commit_s8 && (move_trk_s8 == t[3:0])) begin
        trk_dst_bank_q[t] <= move_bank_s8;
        trk_dst_row_q[t]  <= move_row_s8;
      end
    end
  end

  // LOCK COMPARE
  // Every busy tracker came from the one capture, so the source row is
  // shared. Source and destination locations only keep other ops from
  // choosing them.
  reg [15:0] reloc_line_match_c;
  reg [15:0] reloc_loc_match_c;
  reg [15:0] reloc_loc_lock_c;
  reg [15:0] reloc_stop_c;
  reg [15:0] reloc_line_match_q;
  reg [15:0] reloc_loc_match_q;
  reg [15:0] reloc_loc_lock_q;
  reg [15:0] reloc_stop_vec_q;
  reg [SCTL_PTR_W-1:0] reloc_stop_row_q;

  always @* begin
    reloc_loc_lock_c = 16'd0;
    for (t = 0; t < 16; t = t + 1) begin
      reloc_line_match_c[t] = trk_line_q[t] && (trk_tag_q[t] == cmp_tag_s6);
      reloc_loc_match_c[t] = (trk_line_q[t] &&
                              (cmp_rows_s6[ROW_W*t+:ROW_W] == reloc_cap_row_q)) ||
          (trk_moved_q[t] &&
           (cmp_rows_s6[ROW_W*trk_dst_bank_q[t]+:ROW_W] == trk_dst_row_q[t]));
      if (trk_line_q[t] && (cmp_rows_s6[ROW_W*t+:ROW_W] == reloc_cap_row_q)) begin
        reloc_loc_lock_c[t] = 1'b1;
      end
      if (trk_moved_q[t] && (cmp_rows_s6[ROW_W*trk_dst_bank_q[t]+:ROW_W] == trk_dst_row_q[t])) begin
        reloc_loc_lock_c[trk_dst_bank_q[t]] = 1'b1;
      end
      reloc_stop_c[t] = reloc_stop_q && (cmp_rows_s6[ROW_W*t+:ROW_W] == reloc_ptr_q[ROW_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_line_match_q <= 16'd0;
      reloc_loc_match_q  <= 16'd0;
      reloc_loc_lock_q   <= 16'd0;
      reloc_stop_vec_q   <= 16'd0;
      reloc_stop_row_q   <= {SCTL_PTR_W{1'b0}};
    end else begin
      reloc_line_match_q <= reloc_line_match_c;
      reloc_loc_match_q  <= reloc_loc_match_c;
      reloc_loc_lock_q   <= reloc_loc_lock_c;
      reloc_stop_vec_q   <= reloc_stop_c;
      reloc_stop_row_q   <= reloc_ptr_q;
    end
  end

  assign trk_line_match_s7 = reloc_line_match_q;
  assign trk_loc_match_s7  = reloc_loc_match_q;
  assign trk_loc_lock_s7   = reloc_loc_lock_q;
  assign stop_vec_s7       = reloc_stop_vec_q;
  assign stop_row_s7       = reloc_stop_row_q;
  assign trk_dirty         = trk_dirty_q | trk_merged_q;
  assign cap_row           = reloc_cap_row_q;
  assign trk_busy          = trk_busy_q;
  assign trk_line_lock     = trk_line_q;
  assign trk_gen           = trk_gen_q;
  assign reloc_ptr         = reloc_ptr_q;

  // STATUS
  // Done is also gated by the flag as key control drives it. The slice sees
  // the end of a transition a cycle late, and without the gate a stale done
  // could end a transition that starts right after the flip.
  reg reloc_done_q;
  reg reloc_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_done_q <= 1'b0;
      reloc_busy_q <= 1'b0;
    end else begin
      reloc_done_q <= kc_trans_now && kc_trans_active && (reloc_ptr_q == LAST_PTR) &&
          (trk_busy_q == 16'd0) && !reloc_capture_busy_q;
      reloc_busy_q <= reloc_stop_q || reloc_capture_busy_q || (trk_busy_q != 16'd0);
    end
  end

  assign sl_reloc_done = reloc_done_q;
  assign sl_reloc_busy = reloc_busy_q;

endmodule
