module bslc_sctl_chk #(
    parameter int ROW_W       = 10,
    parameter int MSHRS       = 64,
    parameter int WBTS        = 64,
    parameter int RETRY_DEPTH = 32,
    parameter int DOP_DEPTH   = 32,
    parameter int S4_DEPTH    = 5,
    parameter int Q_DEPTH     = 16,
    parameter int ROWS        = 1024
) (
    input logic                clk,
    input logic                rst_n,
    input logic                xsl_req_valid,
    input logic                blk_init_done,
    input logic                init_done,
    input logic                in_full,
    input logic                take_pass,
    input logic                take_replay,
    input logic                take_demand,
    input logic                take_reloc,
    input logic                reloc_capture,
    input logic                v_i1,
    input logic                v_i2,
    input logic                v_i3,
    input logic                idf_a_valid,
    input logic                idf_b_valid,
    input logic                s4_valid,
    input logic                s4_go,
    input logic                s4_full,
    input logic [         2:0] s4_count,
    input logic [16*ROW_W-1:0] rows_s4,
    input logic                v_s5,
    input logic                v_s6,
    input logic                v_s7,
    input logic                v_s8,
    input logic [16*ROW_W-1:0] rows_s5,
    input logic [16*ROW_W-1:0] rows_s6,
    input logic [16*ROW_W-1:0] rows_s7,
    input logic [16*ROW_W-1:0] rows_s8,
    input logic [        15:0] hit_vec_s7,
    input logic [         1:0] src_s7,
    input logic                pass_release_s8,
    input logic [         6:0] mshr_avail,
    input logic [         6:0] wbt_avail,
    input logic [         6:0] dop_avail,
    input logic [         5:0] retry_avail,
    input logic [   MSHRS-1:0] mshr_valid,
    input logic [         5:0] retry_count,
    input logic                retry_push_new,
    input logic [         4:0] retry_push_slot,
    input logic [RETRY_DEPTH-1:0] retry_valid,
    input logic                sctl_dop_valid,
    input logic                sdat_dop_credit,
    input logic                sdat_mshr_done,
    input logic [         5:0] sdat_mshr_done_idx,
    input logic                op_s7_capture,
    input logic [         4:0] dopq_count,
    input logic                q1_valid_s8,
    input logic                q2_valid_s8,
    input logic                trans_active,
    input logic [        10:0] reloc_ptr,
    input logic                reloc_stop,
    input logic                cap_commit_s8,
    input logic                move_commit_s8,
    input logic                move_fail_s8,
    input logic [         3:0] move_trk_s8,
    input logic                swap_wr_s8,
    input logic [         3:0] swap_wr_trk_s8,
    input logic                sdat_reloc_done,
    input logic [         3:0] sdat_reloc_done_idx,
    input logic [        15:0] trk_busy,
    input logic [        15:0] trk_line,
    input logic [        15:0] trk_pend,
    input logic [        15:0] trk_moved,
    input logic                ev_miss_s8,
    input logic [        47:0] req_s8,
    input logic [        15:0] tag_we_s8,
    input logic [     16*39-1:0] tag_entry_s8,
    input logic [   MSHRS-1:0] mshr_install,
    input logic [   ROW_W-1:0] mshr_rows         [MSHRS],
    input logic                sl_reloc_done,
    input logic                kc_epoch,
    input logic [16*ROW_W-1:0] rows_a_s4,
    input logic [16*ROW_W-1:0] rows_b_s4,
    input logic [        15:0] fixed_s4,
    input logic [        15:0] ecc_err_s7,
    input logic                pass_again_s8,
    input logic                cap_retry_s8,
    input logic [        15:0] op_we_s8
);

  localparam logic [1:0] SRC_DEMAND = 2'd0;
  localparam int S4_STAY_MAX = 1 + 5 * S4_DEPTH;
  localparam logic [1:0] SRC_REPLAY = 2'd1;
  localparam logic [1:0] SRC_PASS = 2'd2;
  localparam logic [1:0] SRC_RELOC = 2'd3;

  // INITIALIZATION
  a_no_request_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) xsl_req_valid |-> blk_init_done)
  else $error("%m: request before block initialization");

  a_no_issue_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_pass || take_replay || take_demand) |-> (init_done && blk_init_done))
  else $error("%m: S0 issued before initialization ended");

  a_input_credit :
  assert property (@(posedge clk) disable iff (!rst_n) xsl_req_valid |-> !in_full)
  else $error("%m: request arrived without an input FIFO credit");

  // ONE OP PER STAGE
  a_s0_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_pass, take_replay, take_demand, take_reloc}
  ))
  else $error("%m: S0 issued two ops");

  a_idf_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (idf_a_valid == v_i3) && (idf_b_valid == v_i3))
  else $error("%m: IDF output out of step with I3");

  a_s4_room :
  assert property (@(posedge clk) disable iff (!rst_n) v_i3 && s4_full |-> s4_go)
  else $error("%m: I3 op arrived at a full S4 buffer");

  a_s4_pipe_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(v_i1) + int'(v_i2) + int'(v_i3) + int'(s4_count) <= S4_DEPTH)
  else $error("%m: more ops between S0 and S4 than the S4 buffer holds");

  // RAW RULE
  // Written apart from the design: an op leaves S4 only when no op at S5-S7,
  // and no row capture at S8, shares a row with it in any bank, and it never
  // waits more than four cycles.
  logic capture_s8;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) capture_s8 <= 1'b0;
    else capture_s8 <= v_s7 && src_s7 == SRC_RELOC && op_s7_capture;
  end

  logic raw_conflict;
  always_comb begin
    raw_conflict = 1'b0;
    for (int b = 0; b < 16; b++) begin
      if (v_s5 && rows_s5[ROW_W*b+:ROW_W] == rows_s4[ROW_W*b+:ROW_W]) raw_conflict = 1'b1;
      if (v_s6 && rows_s6[ROW_W*b+:ROW_W] == rows_s4[ROW_W*b+:ROW_W]) raw_conflict = 1'b1;
      if (v_s7 && rows_s7[ROW_W*b+:ROW_W] == rows_s4[ROW_W*b+:ROW_W]) raw_conflict = 1'b1;
      if (capture_s8 && rows_s8[ROW_W*b+:ROW_W] == rows_s4[ROW_W*b+:ROW_W]) raw_conflict = 1'b1;
    end
  end

  a_raw_go :
  assert property (@(posedge clk) disable iff (!rst_n) s4_go |-> !raw_conflict)
  else $error("%m: op left S4 over a row an older op may write");

  a_raw_only_when_needed :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid && !raw_conflict |-> s4_go)
  else $error("%m: op held at S4 without a RAW conflict");

  int unsigned s4_wait;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_wait <= 0;
    else if (s4_valid && !s4_go) s4_wait <= s4_wait + 1;
    else s4_wait <= 0;
  end

  a_raw_bound :
  assert property (@(posedge clk) disable iff (!rst_n) s4_wait <= 4)
  else $error("%m: op waited at S4 for more than four cycles");

  // Time from the I3 pointer compare to the S4 pop, in FIFO order.
  longint cycle_count;
  longint i3_times[$];
  int unsigned s4_stay;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      i3_times.delete();
      s4_stay <= 0;
    end else begin
      cycle_count <= cycle_count + 1;
      if (s4_go && i3_times.size() > 0) begin
        s4_stay <= int'(cycle_count - i3_times[0]);
        i3_times.pop_front();
      end
      if (v_i3) i3_times.push_back(cycle_count);
    end
  end

  a_s4_stay_bound :
  assert property (@(posedge clk) disable iff (!rst_n) s4_stay <= S4_STAY_MAX)
  else $error("%m: op spent %0d cycles from its I3 compare to S4", s4_stay);

  // EXACT LOCK VIEW
  // The S6 compare reads lock state that the ops at S7 and S8 have not yet
  // changed. It stays exact because such ops never share a row with it.
  function automatic logic rows_meet(logic [16*ROW_W-1:0] a, logic [16*ROW_W-1:0] b);
    for (int k = 0; k < 16; k++) if (a[ROW_W*k+:ROW_W] == b[ROW_W*k+:ROW_W]) return 1'b1;
    return 1'b0;
  endfunction

  a_s6_apart_from_s7 :
  assert property (@(posedge clk) disable iff (!rst_n) v_s6 && v_s7 |-> !rows_meet(
      rows_s6, rows_s7
  ))
  else $error("%m: ops at S6 and S7 share a row");

  a_s6_apart_from_s8 :
  assert property (@(posedge clk) disable iff (!rst_n) v_s6 && v_s8 |-> !rows_meet(
      rows_s6, rows_s8
  ))
  else $error("%m: ops at S6 and S8 share a row");

  a_s7_apart_from_s8 :
  assert property (@(posedge clk) disable iff (!rst_n) v_s7 && v_s8 |-> !rows_meet(
      rows_s7, rows_s8
  ))
  else $error("%m: ops at S7 and S8 share a row");

  // A line is resident at most once.
  a_hit_once :
  assert property (@(posedge clk) disable iff (!rst_n) v_s7 && ecc_err_s7 == 0 |-> $onehot0(
      hit_vec_s7
  ))
  else $error("%m: line found in two banks");

  // CREDIT COUNTERS
  a_mshr_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(mshr_avail) <= MSHRS)
  else $error("%m: MSHR credits %0d", mshr_avail);

  a_wbt_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wbt_avail) <= WBTS - 1)
  else $error("%m: tracker credits %0d", wbt_avail);

  a_dop_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(dop_avail) <= DOP_DEPTH)
  else $error("%m: data-op credits %0d", dop_avail);

  a_retry_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(retry_avail) <= RETRY_DEPTH)
  else $error("%m: retry credits %0d", retry_avail);

  a_reserve_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take_replay || take_demand) |-> (mshr_avail != 0) && (wbt_avail != 0) && (dop_avail >= 2))
  else $error("%m: admission without credits");

  a_demand_has_retry_slot :
  assert property (@(posedge clk) disable iff (!rst_n) take_demand |-> retry_avail != 0)
  else $error("%m: demand admitted without a retry slot");

  // Ops in flight, counted by source from the checker's own view.
  int unsigned       inflight;
  int unsigned       pass_inflight;
  int unsigned       reloc_inflight;
  int unsigned       capture_inflight;
  int unsigned       demand_inflight;
  int                dop_outstanding;
  logic        [1:0] src_s8;

  assign inflight = int'(v_i1) + int'(v_i2) + int'(v_i3) + int'(s4_count) + int'(v_s5) +
      int'(v_s6) + int'(v_s7) + int'(v_s8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_inflight   <= 0;
      reloc_inflight  <= 0;
      capture_inflight <= 0;
      demand_inflight <= 0;
      dop_outstanding <= 0;
      src_s8          <= SRC_DEMAND;
    end else begin
      src_s8 <= src_s7;
      pass_inflight <= pass_inflight + int'(take_pass) - int'(v_s8 && src_s8 == SRC_PASS);
      reloc_inflight <= reloc_inflight + int'(take_reloc) - int'(v_s8 && src_s8 == SRC_RELOC);
      capture_inflight <= capture_inflight + int'(take_reloc && reloc_capture) -
          int'(cap_commit_s8 || cap_retry_s8);
      demand_inflight <= demand_inflight + int'(take_demand) - int'(v_s8 && src_s8 == SRC_DEMAND);
      dop_outstanding <= dop_outstanding + int'(sctl_dop_valid) - int'(sdat_dop_credit);
    end
  end

  a_pass_release_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_s8 |-> ((pass_release_s8 || pass_again_s8) == (src_s8 == SRC_PASS)))
  else $error("%m: S8 pass and MSHR release disagree");

  a_mshr_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(mshr_avail) + $countones(
      mshr_valid
  ) + (inflight - pass_inflight - reloc_inflight) == MSHRS)
  else
    $error(
        "%m: MSHR credits %0d + held %0d + reserved %0d differ from %0d",
        mshr_avail,
        $countones(
            mshr_valid
        ),
        inflight - pass_inflight - reloc_inflight,
        MSHRS
    );

  a_retry_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(retry_avail) + int'(retry_count) + demand_inflight == RETRY_DEPTH)
  else
    $error(
        "%m: retry credits %0d + entries %0d + reserved %0d differ from %0d",
        retry_avail,
        retry_count,
        demand_inflight,
        RETRY_DEPTH
    );

  a_retry_new_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_push_new |-> !retry_valid[retry_push_slot])
  else $error("%m: new retry entry written over valid slot %0d", $sampled(retry_push_slot));

  // The data side's queue is never found full at commit.
  a_dop_queue_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) dop_outstanding <= DOP_DEPTH)
  else $error("%m: %0d data ops outstanding against a queue of %0d", dop_outstanding, DOP_DEPTH);

  a_dop_credit_known :
  assert property (@(posedge clk) disable iff (!rst_n) dop_outstanding >= 0)
  else $error("%m: data-op credit returned that was never used");

  a_dopq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(dopq_count) + int'(q1_valid_s8) + int'(q2_valid_s8) <= Q_DEPTH)
  else $error("%m: S8 found the commit-order queue full");

  // MSHR COMPLETION
  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      sdat_mshr_done |-> mshr_valid[sdat_mshr_done_idx])
  else $error("%m: completion for free MSHR %0d", sdat_mshr_done_idx);

  // RELOCATION POINTER
  // The pointer stays at zero outside a transition and steps by one, only
  // at a capture commit, while one runs.
  a_ptr_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !trans_active |=> (reloc_ptr == 0) ||
                                                                         trans_active)
  else $error("%m: pointer %0d outside a transition", reloc_ptr);

  a_ptr_step :
  assert property (@(posedge clk) disable iff (!rst_n) trans_active ##1 trans_active |->
      (reloc_ptr == $past(reloc_ptr)) || ((reloc_ptr == $past(reloc_ptr) + 1) && $past(cap_commit_s8)))
  else $error("%m: pointer moved from %0d to %0d without a capture", $past(reloc_ptr), reloc_ptr);

  a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reloc_ptr) <= ROWS)
  else $error("%m: pointer %0d past the last row", reloc_ptr);

  a_capture_only_in_transition :
  assert property (@(posedge clk) disable iff (!rst_n) cap_commit_s8 |-> trans_active &&
                                                          int'(reloc_ptr) < ROWS)
  else $error("%m: row capture outside a transition");

  // Steps must be further apart than an op can stay between I3 and S4.
  int unsigned since_step;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_step <= 1000;
    else if (cap_commit_s8) since_step <= 0;
    else if (since_step < 1000) since_step <= since_step + 1;
  end

  a_ptr_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cap_commit_s8 |-> since_step > S4_STAY_MAX)
  else $error("%m: pointer stepped %0d cycles after the last step", since_step);

  // The row each bank takes at S4 is the one the pointer in force gives.
  logic [15:0] row_select_bad;
  always_comb begin
    for (int b = 0; b < 16; b++) begin
      logic [ROW_W-1:0] cur_row;
      logic [ROW_W-1:0] next_row;
      logic [ROW_W-1:0] want;
      cur_row  = kc_epoch ? rows_b_s4[ROW_W*b+:ROW_W] : rows_a_s4[ROW_W*b+:ROW_W];
      next_row = kc_epoch ? rows_a_s4[ROW_W*b+:ROW_W] : rows_b_s4[ROW_W*b+:ROW_W];
      want = (trans_active && int'(cur_row) < int'(reloc_ptr)) ? next_row : cur_row;
      row_select_bad[b] = !fixed_s4[b] && (rows_s4[ROW_W*b+:ROW_W] != want);
    end
  end

  a_row_select_exact :
  assert property (@(posedge clk) disable iff (!rst_n) s4_go |-> row_select_bad == 0)
  else $error("%m: S4 row select disagrees with pointer %0d in banks %04x", $sampled(reloc_ptr),
              $sampled(row_select_bad));

  // No op writes a line of the current key into a row the pointer has passed.
  logic old_key_below_ptr;
  always_comb begin
    old_key_below_ptr = 1'b0;
    for (int b = 0; b < 16; b++) begin
      if (v_s8 && trans_active && op_we_s8[b] && tag_entry_s8[39*b+38] &&
          tag_entry_s8[39*b+36] == kc_epoch && int'(rows_s8[ROW_W*b+:ROW_W]) < int'(reloc_ptr))
        old_key_below_ptr = 1'b1;
    end
  end

  a_no_old_key_below_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) !old_key_below_ptr)
  else $error("%m: entry of the current key written below pointer %0d", $sampled(reloc_ptr));

  // STOPPED ROW
  // The decision at S7 used the stop of S6, two cycles before S8.
  // A fill writes its own line, a valid entry that an ECC repair never holds.
  logic [15:0] fill_banks_s8;
  always_comb begin
    for (int b = 0; b < 16; b++) begin
      fill_banks_s8[b] = v_s8 && ev_miss_s8 && (src_s8 == SRC_DEMAND || src_s8 == SRC_REPLAY) &&
          tag_we_s8[b] && tag_entry_s8[39*b+38] && (tag_entry_s8[39*b+:32] == req_s8[47:16]);
    end
  end

  logic [10:0] stop_row_s6_view;
  logic [10:0] stop_row_s7_view;
  logic        stop_s6_view;
  logic        stop_s7_view;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_row_s7_view <= '0;
      stop_row_s6_view <= '0;
      stop_s7_view     <= 1'b0;
      stop_s6_view     <= 1'b0;
    end else begin
      stop_row_s7_view <= reloc_ptr;
      stop_row_s6_view <= stop_row_s7_view;
      stop_s7_view     <= reloc_stop;
      stop_s6_view     <= stop_s7_view;
    end
  end

  logic fill_in_stop;
  always_comb begin
    fill_in_stop = 1'b0;
    for (int b = 0; b < 16; b++) begin
      if (fill_banks_s8[b] && stop_s6_view && int'(rows_s8[ROW_W*b+:ROW_W]) == int'(stop_row_s6_view))
        fill_in_stop = 1'b1;
    end
  end

  a_no_fill_in_stopped_row :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_in_stop)
  else $error("%m: demand fill into stopped row %0d", stop_row_s6_view);

  logic mshr_in_ptr_row;
  always_comb begin
    mshr_in_ptr_row = 1'b0;
    for (int m = 0; m < MSHRS; m++) begin
      if (mshr_valid[m] && mshr_install[m] && int'(mshr_rows[m]) == int'(reloc_ptr))
        mshr_in_ptr_row = 1'b1;
    end
  end

  a_capture_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) take_reloc && reloc_capture |->
      (trk_busy == 0) && !mshr_in_ptr_row && capture_inflight == 0)
  else $error("%m: row capture issued before its row was quiet");

  // TRACKER LOCKS
  a_trk_line_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ((trk_line | trk_moved) & ~trk_busy) == 0)
  else $error("%m: lock held by a free tracker");

  a_trk_states :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_line & trk_moved) == 0 &&
                                                         (trk_busy & ~(trk_line | trk_moved)) == 0)
  else $error("%m: tracker holds both or neither of its line and destination locks");

  a_trk_pend_line :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_pend & ~trk_line) == 0)
  else $error("%m: pass owed by a tracker without its line lock");

  a_trk_move_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (move_commit_s8 || move_fail_s8) |->
      trk_line[move_trk_s8] && !trk_pend[move_trk_s8])
  else $error("%m: destination pass of tracker %0d without its line lock", move_trk_s8);

  a_swap_wr_locked :
  assert property (@(posedge clk) disable iff (!rst_n) swap_wr_s8 |-> trk_line[swap_wr_trk_s8])
  else $error("%m: swap write for tracker %0d after its destination pass", swap_wr_trk_s8);

  a_release_moved :
  assert property (@(posedge clk) disable iff (!rst_n) sdat_reloc_done |->
      trk_moved[sdat_reloc_done_idx])
  else $error("%m: release of tracker %0d before its destination pass", sdat_reloc_done_idx);

  a_trk_only_in_transition :
  assert property (@(posedge clk) disable iff (!rst_n) !trans_active |-> trk_busy == 0)
  else $error("%m: tracker busy outside a transition");

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) sl_reloc_done |->
      trk_busy == 0 && int'(reloc_ptr) == ROWS || !trans_active)
  else $error("%m: relocation reported done with work left");

  a_move_no_other_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_s7 && src_s7 == SRC_RELOC && !op_s7_capture && ecc_err_s7 == 0 |-> hit_vec_s7 == 0)
  else $error("%m: destination pass found its line in another bank");

endmodule

`default_nettype none

bind bslc_sctl bslc_sctl_chk #(
    .ROW_W      (ROW_W),
    .MSHRS      (MSHRS),
    .WBTS       (WBTS),
    .RETRY_DEPTH(RETRY_DEPTH),
    .DOP_DEPTH  (BSLC_DOP_DEPTH),
    .S4_DEPTH   (SCTL_S4_DEPTH),
    .Q_DEPTH    (SCTL_Q_DEPTH),
    .ROWS       (ROWS)
) u_sctl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .xsl_req_valid     (xsl_req_valid),
    .blk_init_done     (blk_init_done),
    .init_done         (u_core.sctl_init_done_q),
    .in_full           (u_core.u_issue.issue_in_full),
    .take_pass         (u_core.sctl_take_pass),
    .take_replay       (u_core.sctl_take_replay),
    .take_demand       (sctl_take_demand),
    .take_reloc        (sctl_take_reloc),
    .reloc_capture     (reloc_capture),
    .v_i1              (sctl_v_i1),
    .v_i2              (u_core.sctl_v_i2),
    .v_i3              (u_core.sctl_v_i3),
    .idf_a_valid       (u_core.u_pipe.pipe_idf_a_valid),
    .idf_b_valid       (u_core.u_pipe.pipe_idf_b_valid),
    .s4_valid          (u_core.sctl_v_s4),
    .s4_go             (u_core.sctl_s4_go),
    .s4_full           (u_core.u_pipe.pipe_s4_full),
    .s4_count          (u_core.sctl_s4_count),
    .rows_s4           (u_core.sctl_rows_s4),
    .v_s5              (sctl_v_s5),
    .v_s6              (sctl_v_s6),
    .v_s7              (sctl_v_s7),
    .v_s8              (sctl_v_s8),
    .rows_s5           (sctl_rows_s5),
    .rows_s6           (sctl_rows_s6),
    .rows_s7           (sctl_rows_s7),
    .rows_s8           (sctl_rows_s8),
    .hit_vec_s7        (u_decide.lk_hit_vec),
    .src_s7            (sctl_op_s7[SCTL_OP_SRC_LSB+:2]),
    .pass_release_s8   (sctl_pass_release_s8),
    .mshr_avail        (u_core.u_issue.issue_mshr_avail_q),
    .wbt_avail         (u_core.u_issue.issue_wbt_avail_q),
    .dop_avail         (u_core.u_issue.issue_dop_avail_q),
    .retry_avail       (u_core.u_issue.issue_retry_avail_q),
    .mshr_valid        (mshr_valid),
    .retry_count       (u_core.retry_count),
    .retry_push_new    (sctl_retry_new_s8),
    .retry_push_slot   (sctl_retry_slot_s8),
    .retry_valid       (u_core.u_retry.retry_valid_q),
    .sctl_dop_valid    (sctl_dop_valid),
    .sdat_dop_credit   (sdat_dop_credit),
    .sdat_mshr_done    (sdat_mshr_done),
    .sdat_mshr_done_idx(sdat_mshr_done_idx),
    .op_s7_capture     (sctl_op_s7[SCTL_OP_CAPTURE_BIT]),
    .dopq_count        (u_core.sctl_dopq_count),
    .q1_valid_s8       (sctl_q1_valid_s8),
    .q2_valid_s8       (sctl_q2_valid_s8),
    .trans_active      (u_core.sctl_trans_q),
    .reloc_ptr         (reloc_ptr),
    .reloc_stop        (u_reloc.reloc_stop_q),
    .cap_commit_s8     (sctl_cap_commit_s8),
    .move_commit_s8    (sctl_move_commit_s8),
    .move_fail_s8      (sctl_move_fail_s8),
    .move_trk_s8       (sctl_ref_s8[3:0]),
    .swap_wr_s8        (sctl_swap_wr_s8),
    .swap_wr_trk_s8    (sctl_swap_wr_trk_s8),
    .sdat_reloc_done   (sdat_reloc_done),
    .sdat_reloc_done_idx(sdat_reloc_done_idx),
    .trk_busy          (u_reloc.trk_busy_q),
    .trk_line          (u_reloc.trk_line_q),
    .trk_pend          (u_reloc.trk_pend_q),
    .trk_moved         (u_reloc.trk_moved_q),
    .ev_miss_s8        (sctl_ev_miss_s8),
    .req_s8            (sctl_req_s8),
    .tag_we_s8         (sctl_tag_we_s8),
    .tag_entry_s8      (sctl_tag_entry_s8),
    .mshr_install      (u_mshr.mshr_install_q),
    .mshr_rows         (u_mshr.mshr_row_q),
    .sl_reloc_done     (sl_reloc_done),
    .kc_epoch          (u_core.sctl_epoch_q),
    .rows_a_s4         (u_core.u_pipe.pipe_rows_a_s4),
    .rows_b_s4         (u_core.u_pipe.pipe_rows_b_s4),
    .fixed_s4          (u_core.u_pipe.pipe_fixed_s4),
    .ecc_err_s7        (u_decide.lk_ecc_err),
    .pass_again_s8     (sctl_pass_again_s8),
    .cap_retry_s8      (sctl_cap_retry_s8),
    .op_we_s8          (u_decide.dc_op_we_q & {16{!u_decide.dc_replay_q}})
);

`default_nettype wire
