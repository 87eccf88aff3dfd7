// Decoupled relocation engine: access debt, row pointer, dropped captures and 24 trackers.
module bslc_sctl_dec_reloc #(
    parameter ROWS   = 1024,
    parameter ROW_W  = 10,
    parameter MSHRS  = 64,
    parameter DENT_W = 14
) (
    input clk,
    input rst_n,

    input        kc_trans_active,   // the slice's view, one cycle late
    input        kc_trans_now,      // the flag as key control drives it
    input [15:0] cfg_reloc_period,
    input        take_demand,

    // maintenance pause
    input  mnt_reloc_pause,
    output reloc_paused,

    // op request to S0
    output              reloc_req,
    output              reloc_overdue,
    output              reloc_capture,
    output [       4:0] reloc_trk,
    output [      31:0] reloc_tag,
    output [       3:0] reloc_part,
    output [ ROW_W-1:0] reloc_row,
    output [DENT_W-1:0] reloc_dent,
    output [      14:0] reloc_aux,
    input               reloc_take,

    // MSHR locations in the stopped row
    output [ROW_W-1:0] reloc_probe_row,
    input              mshr_row_busy,

    // owed evict passes, for the wait after a dropped capture
    input [MSHRS-1:0] mshr_evict_pending,

    // S8 commits
    input             cap_commit_s8,
    input             cap_abandon_s8,   // a captured entry is owed an evict pass
    input             cap_retry_s8,     // the capture saw a tag error and goes again
    input [     23:0] cap_vec_s8,
    input [24*53-1:0] cap_entry_s8,
    input             move_commit_s8,
    input             move_fail_s8,
    input [      4:0] move_trk_s8,
    input             motion_wr_s8,     // a write executed in place on a line in motion
    input [      4:0] motion_wr_trk_s8,

    // lock compare at S6, registered for S7
    input  [       31:0] cmp_tag_s6,
    input  [2*ROW_W-1:0] cmp_rows_s6,
    output [       23:0] trk_line_match_s7,
    output [       23:0] trk_loc_match_s7,
    output [       23:0] trk_loc_lock_s7,
    output [       23:0] stop_vec_s7,
    output [       10:0] stop_row_s7,
    output [       23:0] trk_dirty,
    output [  ROW_W-1:0] cap_row,

    // holder state for retry readiness, lock compares and the draw
    output [         23:0] trk_busy,
    output [         23:0] trk_line_lock,
    output [         47:0] trk_gen,
    output [         23:0] trk_dent_lock,
    output [24*DENT_W-1:0] trk_dent,
    output [         10:0] reloc_ptr,
    output [         10:0] reloc_ptr_next,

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

  localparam TRACKERS = BSLC_RELOC_TRK_DEC;
  localparam TRK_W = 5;
  localparam WAYS = BSLC_DEC_WAYS;
  localparam TE_W = BSLC_TE_W_DEC;
  localparam [SCTL_PTR_W-1:0] LAST_PTR = ROWS;
  localparam WAIT_W = 5;
  localparam [WAIT_W-1:0] WAIT_DONE = SCTL_RELOC_WAIT;

  integer t;

  // ACCESS DEBT
  // Each run of RELOC_PERIOD demand accesses owes one row. A period of zero
  // counts as one. The debt never needs to exceed the rows left.
  reg [15:0] reloc_access_q;
  reg [SCTL_PTR_W-1:0] reloc_debt_q;
  reg [SCTL_PTR_W-1:0] reloc_ptr_q;
  reg reloc_capture_busy_q;  // capture between S0 and S8

  wire [15:0] reloc_period = (cfg_reloc_period == 16'd0) ? 16'd1 : cfg_reloc_period;
  wire reloc_count = kc_trans_active && take_demand;
  wire reloc_period_end = reloc_count && ((reloc_access_q + 16'd1) >= reloc_period);

  // A capture whose entries include one still owed an evict pass is dropped
  // at S8 (LE-4). It takes no tracker and leaves the pointer where it is. A
  // tag error goes ahead of the drop, since the capture then reads again.
  wire reloc_step = cap_commit_s8 && !cap_abandon_s8 && !cap_retry_s8;
  wire reloc_drop = cap_commit_s8 && cap_abandon_s8 && !cap_retry_s8;

  // The debt keeps counting while maintenance holds relocation, so the rate
  // in accesses holds and the rows owed are caught up after the walk.
  reg reloc_pause_q;
  wire reloc_debt_full = (reloc_debt_q == LAST_PTR);

  wire [SCTL_PTR_W-1:0] reloc_debt_next = !kc_trans_active ? {SCTL_PTR_W{1'b0}} :
      reloc_debt_q + {{(SCTL_PTR_W - 1) {1'b0}}, reloc_period_end && !reloc_debt_full} -
      {{(SCTL_PTR_W - 1) {1'b0}}, reloc_step};
  assign reloc_ptr_next = !kc_trans_active ? {SCTL_PTR_W{1'b0}} :
      reloc_ptr_q + {{(SCTL_PTR_W - 1) {1'b0}}, reloc_step};

  // PAUSE
  // The pause takes effect at a row boundary. A capture already past S0 runs
  // to its commit and its trackers finish their moves, and no new capture
  // starts. Once nothing is in flight the stop is dropped as well, so demand
  // fills are not held off the row for the length of the pause.
  reg reloc_paused_q;
  wire reloc_hold = reloc_pause_q && !reloc_capture_busy_q;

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
      reloc_pause_q        <= 1'b0;
    end else begin
      if (!kc_trans_active || reloc_period_end) begin
        reloc_access_q <= 16'd0;
      end else if (reloc_count) begin
        reloc_access_q <= reloc_access_q + 16'd1;
      end
      reloc_debt_q  <= reloc_debt_next;
      reloc_ptr_q   <= reloc_ptr_next;
      reloc_stop_q  <= reloc_owe_next && !reloc_hold;
      reloc_pause_q <= mnt_reloc_pause;
      if (reloc_take && reloc_capture) begin
        reloc_capture_busy_q <= 1'b1;
      end else if (cap_commit_s8 || cap_retry_s8) begin
        reloc_capture_busy_q <= 1'b0;
      end
    end
  end

  // WAIT
  // A capture starts a fixed time after the stop rose, the pointer last
  // stepped or a capture was dropped. That covers ops that chose a location
  // before they saw the stop, lets the MSHR probe see the new row, and keeps
  // pointer steps far enough apart that an op sees at most one step between
  // I3 and S4.
  reg [WAIT_W-1:0] reloc_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_wait_q <= {WAIT_W{1'b0}};
    end else if (!reloc_stop_q || reloc_step || reloc_drop) begin
      reloc_wait_q <= {WAIT_W{1'b0}};
    end else if (reloc_wait_q != WAIT_DONE) begin
      reloc_wait_q <= reloc_wait_q + 1'b1;
    end
  end

  assign reloc_probe_row = reloc_ptr_q[ROW_W-1:0];

  // DROPPED CAPTURE
  // A dropped capture is issued again once every evict pass owed at the drop
  // has committed. That covers the passes that blocked it without keeping
  // their MSHR numbers.
  reg [MSHRS-1:0] reloc_evict_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_evict_wait_q <= {MSHRS{1'b0}};
    end else if (reloc_drop) begin
      reloc_evict_wait_q <= mshr_evict_pending;
    end else begin
      reloc_evict_wait_q <= reloc_evict_wait_q & mshr_evict_pending;
    end
  end

  // TRACKERS
  // Tracker t moves the line captured from bank t. It holds the line, its
  // source location and its data entry from the capture to the move commit,
  // which also releases it, because only the tag moves.
  reg [TRACKERS-1:0] trk_busy_q;
  reg [TRACKERS-1:0] trk_pend_q;  // a destination pass is owed
  reg [TRACKERS-1:0] trk_dirty_q;
  reg [2*TRACKERS-1:0] trk_gen_q;
  reg [31:0] trk_tag_q[0:TRACKERS-1];
  reg [3:0] trk_part_q[0:TRACKERS-1];
  reg [DENT_W-1:0] trk_dent_q[0:TRACKERS-1];
  reg [ROW_W-1:0] reloc_cap_row_q;

  // Skew and way of each tracker's bank
  wire [TRACKERS-1:0] trk_skew_tab;
  wire [4*TRACKERS-1:0] trk_way_tab;

  genvar b;
  generate
    for (b = 0; b < TRACKERS; b = b + 1) begin : g_bank
      localparam integer BANK_WAY = b % WAYS;
      assign trk_skew_tab[b]     = (b >= WAYS);
      assign trk_way_tab[4*b+:4] = BANK_WAY[3:0];
    end
  endgenerate

  // Lowest tracker that owes a pass, one-hot, then its fields by AND-OR
  reg [TRACKERS-1:0] reloc_next_vec;
  reg [TRK_W-1:0] reloc_next_trk;
  reg reloc_next_skew;
  reg [3:0] reloc_next_way;
  reg [31:0] reloc_next_tag;
  reg [3:0] reloc_next_part;
  reg [DENT_W-1:0] reloc_next_dent;
  always @* begin
    reloc_next_vec = {TRACKERS{1'b0}};
    for (t = TRACKERS - 1; t >= 0; t = t - 1) begin
      if (trk_pend_q[t]) begin
        reloc_next_vec    = {TRACKERS{1'b0}};
        reloc_next_vec[t] = 1'b1;
      end
    end
    reloc_next_trk  = {TRK_W{1'b0}};
    reloc_next_skew = 1'b0;
    reloc_next_way  = 4'd0;
    reloc_next_tag  = 32'd0;
    reloc_next_part = 4'd0;
    reloc_next_dent = {DENT_W{1'b0}};
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (reloc_next_vec[t]) begin
        reloc_next_trk  = reloc_next_trk | t[TRK_W-1:0];
        reloc_next_skew = reloc_next_skew | trk_skew_tab[t];
        reloc_next_way  = reloc_next_way | trk_way_tab[4*t+:4];
        reloc_next_tag  = reloc_next_tag | trk_tag_q[t];
        reloc_next_part = reloc_next_part | trk_part_q[t];
        reloc_next_dent = reloc_next_dent | trk_dent_q[t];
      end
    end
  end

  wire reloc_capture_ready = reloc_stop_q && (reloc_wait_q == WAIT_DONE) &&
      !reloc_capture_busy_q && (trk_busy_q == {TRACKERS{1'b0}}) && !mshr_row_busy &&
      (reloc_evict_wait_q == {MSHRS{1'b0}}) && !reloc_pause_q;
  wire reloc_move_ready = |trk_pend_q;

  assign reloc_req = reloc_capture_ready || reloc_move_ready;
  assign reloc_capture = !reloc_move_ready;
  assign reloc_trk = reloc_next_trk;
  assign reloc_tag = reloc_next_tag;
  assign reloc_part = reloc_next_part;
  assign reloc_row = reloc_move_ready ? reloc_cap_row_q : reloc_ptr_q[ROW_W-1:0];
  assign reloc_dent = reloc_next_dent;
  assign reloc_aux = reloc_move_ready ?
      {reloc_next_skew, reloc_next_way, {(BSLC_ROW_FIELD_W - ROW_W) {1'b0}}, reloc_cap_row_q} :
      15'd0;
  assign reloc_overdue = (reloc_debt_q > {{(SCTL_PTR_W - 2) {1'b0}}, 2'd1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_busy_q      <= {TRACKERS{1'b0}};
      trk_pend_q      <= {TRACKERS{1'b0}};
      trk_dirty_q     <= {TRACKERS{1'b0}};
      trk_gen_q       <= {2 * TRACKERS{1'b0}};
      reloc_cap_row_q <= {ROW_W{1'b0}};
    end else begin
      if (reloc_step) begin
        reloc_cap_row_q <= reloc_ptr_q[ROW_W-1:0];
      end
      for (t = 0; t < TRACKERS; t = t + 1) begin
        if (reloc_step && cap_vec_s8[t]) begin
          trk_busy_q[t]     <= 1'b1;
          trk_pend_q[t]     <= 1'b1;
          trk_dirty_q[t]    <= cap_entry_s8[TE_W*t+BSLC_TE_DIRTY_BIT];
          trk_gen_q[2*t+:2] <= trk_gen_q[2*t+:2] + 2'd1;
        end
        if (reloc_take && !reloc_capture && reloc_next_vec[t]) begin
          trk_pend_q[t] <= 1'b0;
        end
        if (move_fail_s8 && (move_trk_s8 == t[TRK_W-1:0])) begin
          trk_pend_q[t] <= 1'b1;
        end
        if (motion_wr_s8 && (motion_wr_trk_s8 == t[TRK_W-1:0])) begin
          trk_dirty_q[t] <= 1'b1;
        end
        if (move_commit_s8 && (move_trk_s8 == t[TRK_W-1:0])) begin
          trk_busy_q[t]  <= 1'b0;
          trk_dirty_q[t] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < TRACKERS; t = t + 1) begin
      if (reloc_step && cap_vec_s8[t]) begin
        trk_tag_q[t]  <= cap_entry_s8[TE_W*t+BSLC_TE_TAG_LSB+:BSLC_TAG_W];
        trk_part_q[t] <= cap_entry_s8[TE_W*t+BSLC_TE_PART_LSB+:BSLC_PART_W];
        trk_dent_q[t] <= cap_entry_s8[TE_W*t+BSLC_TE_FPTR_LSB+:DENT_W];
      end
    end
  end

  // LOCK COMPARE
  // Every busy tracker came from the one capture, so the source row is shared
  // and each skew needs one row compare. The stop needs one compare per skew
  // as well, so the pointer drives two comparators here.
  reg [TRACKERS-1:0] reloc_line_match_c;
  reg [TRACKERS-1:0] reloc_loc_match_c;
  reg [TRACKERS-1:0] reloc_stop_c;
  reg [TRACKERS-1:0] reloc_line_match_q;
  reg [TRACKERS-1:0] reloc_loc_match_q;
  reg [TRACKERS-1:0] reloc_stop_vec_q;
  reg [SCTL_PTR_W-1:0] reloc_stop_row_q;

  wire [1:0] reloc_src_row_hit;
  wire [1:0] reloc_stop_row_hit;

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_skew
      assign reloc_src_row_hit[s]  = (cmp_rows_s6[ROW_W*s+:ROW_W] == reloc_cap_row_q);
      assign reloc_stop_row_hit[s] = (cmp_rows_s6[ROW_W*s+:ROW_W] == reloc_ptr_q[ROW_W-1:0]);
    end
  endgenerate

  always @* begin
    for (t = 0; t < TRACKERS; t = t + 1) begin
      reloc_line_match_c[t] = trk_busy_q[t] && (trk_tag_q[t] == cmp_tag_s6);
      reloc_loc_match_c[t]  = trk_busy_q[t] && reloc_src_row_hit[t/WAYS];
      reloc_stop_c[t]       = reloc_stop_q && reloc_stop_row_hit[t/WAYS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_line_match_q <= {TRACKERS{1'b0}};
      reloc_loc_match_q  <= {TRACKERS{1'b0}};
      reloc_stop_vec_q   <= {TRACKERS{1'b0}};
      reloc_stop_row_q   <= {SCTL_PTR_W{1'b0}};
    end else begin
      reloc_line_match_q <= reloc_line_match_c;
      reloc_loc_match_q  <= reloc_loc_match_c;
      reloc_stop_vec_q   <= reloc_stop_c;
      reloc_stop_row_q   <= reloc_ptr_q;
    end
  end

  // Without a destination lock the source lock is the only location lock.
  assign trk_line_match_s7 = reloc_line_match_q;
  assign trk_loc_match_s7  = reloc_loc_match_q;
  assign trk_loc_lock_s7   = reloc_loc_match_q;
  assign stop_vec_s7       = reloc_stop_vec_q;
  assign stop_row_s7       = reloc_stop_row_q;
  assign trk_dirty         = trk_dirty_q;
  assign cap_row           = reloc_cap_row_q;
  assign trk_busy          = trk_busy_q;
  assign trk_line_lock     = trk_busy_q;
  assign trk_dent_lock     = trk_busy_q;
  assign trk_gen           = trk_gen_q;
  assign reloc_ptr         = reloc_ptr_q;

  genvar d;
  generate
    for (d = 0; d < TRACKERS; d = d + 1) begin : g_dent
      assign trk_dent[DENT_W*d+:DENT_W] = trk_dent_q[d];
    end
  endgenerate

  // STATUS
  // Done is also gated by the flag as key control drives it. The slice sees
  // the end of a transition a cycle late, and without the gate a stale done
  // could end a transition that starts right after the flip.
  reg reloc_done_q;
  reg reloc_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reloc_done_q   <= 1'b0;
      reloc_busy_q   <= 1'b0;
      reloc_paused_q <= 1'b0;
    end else begin
      reloc_done_q <= kc_trans_now && kc_trans_active && (reloc_ptr_q == LAST_PTR) &&
          (trk_busy_q == {TRACKERS{1'b0}}) && !reloc_capture_busy_q;
      reloc_busy_q <= reloc_stop_q || reloc_capture_busy_q || (trk_busy_q != {TRACKERS{1'b0}});
      reloc_paused_q <= reloc_pause_q && !reloc_capture_busy_q && (trk_busy_q == {TRACKERS{1'b0}});
    end
  end

  assign reloc_paused  = reloc_paused_q;
  assign sl_reloc_done = reloc_done_q;
  assign sl_reloc_busy = reloc_busy_q;

endmodule
