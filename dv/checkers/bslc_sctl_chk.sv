module bslc_sctl_chk #(
    parameter int ROW_W       = 10,
    parameter int MSHRS       = 64,
    parameter int WBTS        = 64,
    parameter int RETRY_DEPTH = 32,
    parameter int DOP_DEPTH   = 32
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
    input logic                sctl_dop_valid,
    input logic                sdat_dop_credit,
    input logic                sdat_mshr_done,
    input logic [         5:0] sdat_mshr_done_idx
);

  localparam logic [1:0] SRC_DEMAND = 2'd0;
  localparam logic [1:0] SRC_PASS = 2'd2;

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
      {take_pass, take_replay, take_demand}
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
      int'(v_i1) + int'(v_i2) + int'(v_i3) + int'(s4_count) <= 4)
  else $error("%m: more ops between S0 and S4 than the S4 buffer holds");

  // RAW RULE
  // Written apart from the design: an op leaves S4 only when no op at S5-S7
  // shares a row with it in any bank, and it never waits more than three cycles.
  logic raw_conflict;
  always_comb begin
    raw_conflict = 1'b0;
    for (int b = 0; b < 16; b++) begin
      if (v_s5 && rows_s5[ROW_W*b+:ROW_W] == rows_s4[ROW_W*b+:ROW_W]) raw_conflict = 1'b1;
      if (v_s6 && rows_s6[ROW_W*b+:ROW_W] == rows_s4[ROW_W*b+:ROW_W]) raw_conflict = 1'b1;
      if (v_s7 && rows_s7[ROW_W*b+:ROW_W] == rows_s4[ROW_W*b+:ROW_W]) raw_conflict = 1'b1;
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
  assert property (@(posedge clk) disable iff (!rst_n) s4_wait <= 3)
  else $error("%m: op waited at S4 for more than three cycles");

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
  assert property (@(posedge clk) disable iff (!rst_n) v_s7 |-> $onehot0(hit_vec_s7))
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
  int unsigned       demand_inflight;
  int                dop_outstanding;
  logic        [1:0] src_s8;

  assign inflight = int'(v_i1) + int'(v_i2) + int'(v_i3) + int'(s4_count) + int'(v_s5) +
      int'(v_s6) + int'(v_s7) + int'(v_s8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_inflight   <= 0;
      demand_inflight <= 0;
      dop_outstanding <= 0;
      src_s8          <= SRC_DEMAND;
    end else begin
      src_s8 <= src_s7;
      pass_inflight <= pass_inflight + int'(take_pass) - int'(v_s8 && src_s8 == SRC_PASS);
      demand_inflight <= demand_inflight + int'(take_demand) - int'(v_s8 && src_s8 == SRC_DEMAND);
      dop_outstanding <= dop_outstanding + int'(sctl_dop_valid) - int'(sdat_dop_credit);
    end
  end

  a_pass_release_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_s8 |-> (pass_release_s8 == (src_s8 == SRC_PASS)))
  else $error("%m: S8 pass and MSHR release disagree");

  a_mshr_conservation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(mshr_avail) + $countones(
      mshr_valid
  ) + (inflight - pass_inflight) == MSHRS)
  else
    $error(
        "%m: MSHR credits %0d + held %0d + reserved %0d differ from %0d",
        mshr_avail,
        $countones(
            mshr_valid
        ),
        inflight - pass_inflight,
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

  // The data side's queue is never found full at commit.
  a_dop_queue_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) dop_outstanding <= DOP_DEPTH)
  else $error("%m: %0d data ops outstanding against a queue of %0d", dop_outstanding, DOP_DEPTH);

  a_dop_credit_known :
  assert property (@(posedge clk) disable iff (!rst_n) dop_outstanding >= 0)
  else $error("%m: data-op credit returned that was never used");

  // MSHR COMPLETION
  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      sdat_mshr_done |-> mshr_valid[sdat_mshr_done_idx])
  else $error("%m: completion for free MSHR %0d", sdat_mshr_done_idx);

endmodule

bind bslc_sctl bslc_sctl_chk #(
    .ROW_W      (ROW_W),
    .MSHRS      (MSHRS),
    .WBTS       (WBTS),
    .RETRY_DEPTH(RETRY_DEPTH),
    .DOP_DEPTH  (BSLC_DOP_DEPTH)
) u_sctl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .xsl_req_valid     (xsl_req_valid),
    .blk_init_done     (blk_init_done),
    .init_done         (sctl_init_done_q),
    .in_full           (sctl_in_full),
    .take_pass         (sctl_take_pass),
    .take_replay       (sctl_take_replay),
    .take_demand       (sctl_take_demand),
    .v_i1              (sctl_v_i1_q),
    .v_i2              (sctl_v_i2_q),
    .v_i3              (sctl_v_i3_q),
    .idf_a_valid       (sctl_idf_a_valid),
    .idf_b_valid       (sctl_idf_b_valid),
    .s4_valid          (sctl_v_s4),
    .s4_go             (sctl_s4_go),
    .s4_full           (sctl_s4_full),
    .s4_count          (sctl_s4_count),
    .rows_s4           (sctl_rows_s4),
    .v_s5              (sctl_v_s5_q),
    .v_s6              (sctl_v_s6_q),
    .v_s7              (sctl_v_s7_q),
    .v_s8              (sctl_v_s8),
    .rows_s5           (sctl_rows_s5_q),
    .rows_s6           (sctl_rows_s6_q),
    .rows_s7           (sctl_rows_s7_q),
    .rows_s8           (sctl_rows_s8_q),
    .hit_vec_s7        (u_lookup.lk_hit_vec),
    .src_s7            (sctl_op_s7_q[SCTL_OP_SRC_LSB+:2]),
    .pass_release_s8   (sctl_pass_release_s8),
    .mshr_avail        (sctl_mshr_avail_q),
    .wbt_avail         (sctl_wbt_avail_q),
    .dop_avail         (sctl_dop_avail_q),
    .retry_avail       (sctl_retry_avail_q),
    .mshr_valid        (mshr_valid),
    .retry_count       (retry_count),
    .sctl_dop_valid    (sctl_dop_valid),
    .sdat_dop_credit   (sdat_dop_credit),
    .sdat_mshr_done    (sdat_mshr_done),
    .sdat_mshr_done_idx(sdat_mshr_done_idx)
);
