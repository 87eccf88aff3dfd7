module bslc_sdat_chk #(
    parameter int WBTS      = 64,
    parameter int MSHRS     = 64,
    parameter int LOC_W     = 14,
    parameter int DQ_DEPTH  = 32,
    parameter int RSP_DEPTH = 4,
    parameter int SWAPS     = 16,
    parameter bit SWAP_BUILT = 1
) (
    input logic               clk,
    input logic               rst_n,
    // downstream master
    input logic               sl_m_awvalid,
    input logic               sl_m_awready,
    input logic [        7:0] sl_m_awid,
    input logic [       39:0] sl_m_awaddr,
    input logic [        7:0] sl_m_awlen,
    input logic               sl_m_wvalid,
    input logic               sl_m_wready,
    input logic [      255:0] sl_m_wdata,
    input logic [       31:0] sl_m_wstrb,
    input logic               sl_m_wlast,
    input logic               sl_m_arvalid,
    input logic               sl_m_arready,
    input logic [        7:0] sl_m_arid,
    input logic [       39:0] sl_m_araddr,
    input logic [        7:0] sl_m_arlen,
    input logic               sl_m_rvalid,
    input logic               sl_m_rready,
    input logic [        7:0] sl_m_rid,
    input logic [        1:0] sl_m_rresp,
    input logic               sl_m_rlast,
    input logic               sl_m_bready,
    // fill and refetch codes
    input logic [        1:0] fill_codes  [MSHRS],
    input logic [        1:0] refetch_code,
    // responses
    input logic               sl_rsp_valid,
    input logic               sl_rsp_ready,
    input logic [       10:0] sl_rsp_meta,
    input logic [      511:0] sl_rsp_data,
    // trackers
    input logic [   WBTS-1:0] sdat_wbt_valid,
    input logic [WBTS*32-1:0] sdat_wbt_tag,
    input logic               trk_alloc,
    // queues and buffers
    input logic               dq_push,
    input logic [        5:0] dq_used,
    input logic               wdb_push,
    input logic               wdb_slot_busy,
    input logic               fetch_valid,
    input logic               fetch_mshr_busy,
    input logic               ent_valid,
    input logic [        4:0] ent_free_count,
    input logic               rsp_push,
    input logic [        2:0] rsp_count,
    input logic               rsp_pop,
    // data array port
    input logic               ram_en,
    input logic               ram_we,
    input logic               ram_rd_issue,
    input logic [  LOC_W-1:0] ram_addr,
    input logic               ram_corr_next,
    input logic               wq_push,
    input logic               wq_pop,
    // writers in the data pipeline
    input logic               issue_writer,
    input logic [       13:0] issue_loc,
    input logic               squash,
    input logic [        2:0] stage_writer,
    input logic [   3*14-1:0] stage_loc,
    input logic               retire_no_write,
    // swap buffer
    input logic               dest_land,
    input logic               reloc_done,
    input logic [        3:0] reloc_done_idx,
    input logic               swap_wr_issue,
    input logic [        3:0] swap_wr_idx
);

  // SWAP BUFFER STATE
  // The buffer exists in the skewed build only, so its state is reached by an
  // upward name inside a build-dependent block. Without it the checks below
  // see an idle buffer and must never see a swap op or a destination write.
  logic               dest_issue;
  logic [        3:0] dest_idx;
  logic [        3:0] dest_land_idx;
  logic [  SWAPS-1:0] swap_armed;
  logic [SWAPS*14-1:0] swap_loc2;

  if (SWAP_BUILT) begin : g_swap_view
    assign dest_issue    = g_swap.u_swap.load;
    assign dest_idx      = g_swap.u_swap.cand_idx_q;
    assign dest_land_idx = g_swap.u_swap.coded_idx_q;
    assign swap_armed    = g_swap.u_swap.armed_q;
    assign swap_loc2     = g_swap.u_swap.loc2_q;
  end else begin : g_no_swap_view
    assign dest_issue    = 1'b0;
    assign dest_idx      = 4'd0;
    assign dest_land_idx = 4'd0;
    assign swap_armed    = '0;
    assign swap_loc2     = '0;

    a_no_swap_op :
    assert property (@(posedge clk) disable iff (!rst_n)
        !swap_wr_issue && !dest_land && !reloc_done)
    else $error("%m: swap op or destination write in a build without a swap buffer");
  end

  // Checks start two clocks after reset, because disable iff reads the
  // current value while the properties read sampled ones.
  logic chk_armed;
  logic chk_active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed  <= 1'b0;
      chk_active <= 1'b0;
    end else begin
      chk_armed  <= 1'b1;
      chk_active <= chk_armed;
    end
  end

  // Failures are counted so that the testbench can refuse to pass.
  int failures = 0;

  // AXI MASTER STABILITY
  a_aw_stable :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      sl_m_awvalid && !sl_m_awready |=> sl_m_awvalid && $stable(
      {sl_m_awid, sl_m_awaddr, sl_m_awlen}
  ))
  else begin
    failures++;
    $error("%m: AW changed or dropped before its handshake");
  end

  a_w_stable :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      sl_m_wvalid && !sl_m_wready |=> sl_m_wvalid && $stable(
      {sl_m_wdata, sl_m_wstrb, sl_m_wlast}
  ))
  else begin
    failures++;
    $error("%m: W changed or dropped before its handshake");
  end

  a_ar_stable :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      sl_m_arvalid && !sl_m_arready |=> sl_m_arvalid && $stable(
      {sl_m_arid, sl_m_araddr, sl_m_arlen}
  ))
  else begin
    failures++;
    $error("%m: AR changed or dropped before its handshake");
  end

  a_ready_high :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1) sl_m_rready && sl_m_bready)
  else begin
    failures++;
    $error("%m: RREADY or BREADY low outside reset");
  end

  a_line_aligned :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      (sl_m_awvalid |-> sl_m_awaddr[5:0] == 6'd0) and (sl_m_arvalid |-> sl_m_araddr[5:0] == 6'd0))
  else begin
    failures++;
    $error("%m: downstream address not line aligned");
  end

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      sl_rsp_valid && !sl_rsp_ready |=> sl_rsp_valid && $stable(
      {sl_rsp_meta, sl_rsp_data}
  ))
  else begin
    failures++;
    $error("%m: read response changed under backpressure");
  end

  // FILL CODES
  // The code held for a fill or a refetch after its last beat must be at
  // least as bad as the one held before that beat and as the beat's own
  // code. EXOKAY ranks with OKAY.
  function automatic logic [1:0] code_rank(logic [1:0] code);
    return code[1] ? (code[0] ? 2'd2 : 2'd1) : 2'd0;
  endfunction

  function automatic logic [1:0] worse_rank(logic [1:0] held, logic [1:0] beat);
    return code_rank(held) > code_rank(beat) ? code_rank(held) : code_rank(beat);
  endfunction

  logic       fill_last;
  logic       refetch_last;
  logic       fill_last_q;
  logic       refetch_last_q;
  logic [5:0] fill_mshr_q;
  logic [1:0] fill_floor_q;
  logic [1:0] refetch_floor_q;

  assign fill_last    = sl_m_rvalid && sl_m_rready && sl_m_rlast && int'(sl_m_rid) < MSHRS;
  assign refetch_last = sl_m_rvalid && sl_m_rready && sl_m_rlast && sl_m_rid == 8'h40;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_last_q     <= 1'b0;
      refetch_last_q  <= 1'b0;
      fill_mshr_q     <= 6'd0;
      fill_floor_q    <= 2'd0;
      refetch_floor_q <= 2'd0;
    end else begin
      fill_last_q     <= fill_last;
      refetch_last_q  <= refetch_last;
      fill_mshr_q     <= sl_m_rid[5:0];
      fill_floor_q    <= worse_rank(fill_codes[sl_m_rid[5:0]], sl_m_rresp);
      refetch_floor_q <= worse_rank(refetch_code, sl_m_rresp);
    end
  end

  a_fill_code_kept :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      fill_last_q |-> code_rank(fill_codes[fill_mshr_q]) >= fill_floor_q)
  else begin
    failures++;
    $error("%m: fill of MSHR %0d holds code %0d, better than one of its beats",
           $sampled(fill_mshr_q), $sampled(fill_codes[fill_mshr_q]));
  end

  a_refetch_code_kept :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      refetch_last_q |-> code_rank(refetch_code) >= refetch_floor_q)
  else begin
    failures++;
    $error("%m: refetch holds code %0d, better than one of its beats", $sampled(refetch_code));
  end

  // ONE TRACKER PER LINE
  logic trk_dup;
  always_comb begin
    trk_dup = 1'b0;
    for (int i = 0; i < WBTS; i++)
    if (sdat_wbt_valid[i])
      for (int j = i + 1; j < WBTS; j++)
      if (sdat_wbt_valid[j] && sdat_wbt_tag[32*i+:32] == sdat_wbt_tag[32*j+:32]) trk_dup = 1'b1;
  end

  a_trk_unique :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1) !trk_dup)
  else begin
    failures++;
    $error("%m: two valid trackers hold one line");
  end

  a_trk_free :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1) trk_alloc |-> !(&sdat_wbt_valid))
  else begin
    failures++;
    $error("%m: tracker allocated with none free");
  end

  // QUEUE AND CREDIT BOUNDS
  a_dq_bound :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      int'(dq_used) <= DQ_DEPTH && !(dq_push && int'(dq_used) == DQ_DEPTH))
  else begin
    failures++;
    $error("%m: data-op queue pushed past its depth");
  end

  a_wdb_free :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1) wdb_push |-> !wdb_slot_busy)
  else begin
    failures++;
    $error("%m: write data into a busy slot");
  end

  a_fetch_free :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1) fetch_valid |-> !fetch_mshr_busy)
  else begin
    failures++;
    $error("%m: fetch for an MSHR that still has one");
  end

  a_ent_free :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1) ent_valid |-> ent_free_count != 0)
  else begin
    failures++;
    $error("%m: writeback entry written with none free");
  end

  a_rsp_bound :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      rsp_push |-> (int'(rsp_count) < RSP_DEPTH) || rsp_pop)
  else begin
    failures++;
    $error("%m: response FIFO pushed when full");
  end

  // SAME-LOCATION INTERLOCK
  // A write that lands one to three cycles after a read of its location comes
  // from an older op, so the read saw stale data. A correction write-back
  // carries the data that the younger read corrects on its own, so it is
  // exempt.
  // Every op that writes its location counts as pending there from its issue
  // until its write lands, it is squashed, or it retires without a write. A
  // correction write-back is known only at stage 3 and is not counted,
  // because a younger read corrects the same line by itself.
  logic corr_s4;
  logic [1:0] corr_wq;
  logic [1:0] wq_held;
  logic landing_corr;
  int pending[int];
  logic stale_read;

  assign landing_corr = wq_pop ? corr_wq[0] : corr_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_s4    <= 1'b0;
      corr_wq    <= 2'b00;
      wq_held    <= 2'b00;
      stale_read <= 1'b0;
      pending.delete();
    end else begin
      int read_loc;
      read_loc = int'(ram_addr);
      stale_read <= ram_rd_issue && pending.exists(read_loc) && pending[read_loc] > 0;
      begin
        logic [1:0] held;
        logic [1:0] corr;
        held = wq_held;
        corr = corr_wq;
        if (wq_pop) begin
          held = {1'b0, held[1]};
          corr = {1'b0, corr[1]};
        end
        if (wq_push) begin
          if (!held[0]) begin
            held[0] = 1'b1;
            corr[0] = corr_s4;
          end else begin
            held[1] = 1'b1;
            corr[1] = corr_s4;
          end
        end
        wq_held <= held;
        corr_wq <= corr;
      end
      corr_s4 <= ram_corr_next;
      if (issue_writer) pending[int'(issue_loc[LOC_W-1:0])]++;
      if (squash)
        for (int k = 0; k < 3; k++) if (stage_writer[k]) pending[int'(stage_loc[14*k+:LOC_W])]--;
      if (retire_no_write) pending[int'(stage_loc[28+:LOC_W])]--;
      if (ram_we && !landing_corr) pending[int'(ram_addr)]--;
    end
  end

  a_no_stale_read :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1) !stale_read)
  else begin
    failures++;
    $error("%m: location read while an older write to it was in flight");
  end

  c_interlock_hold :
  cover property (@(posedge clk) disable iff (chk_active !== 1'b1) ram_we ##1 ram_en && !ram_we);

  // SWAP ENTRIES
  // Each entry sends one destination write, releases only after that write
  // has landed in the array, and no queue op reads a destination location
  // between the issue of its source read and the landing.
  logic [SWAPS-1:0] dest_sent;
  logic [SWAPS-1:0] dest_landed;
  logic             dest_read;

  always_comb begin
    dest_read = 1'b0;
    for (int k = 0; k < SWAPS; k++)
    if (ram_rd_issue && swap_armed[k] && swap_loc2[14*k+:LOC_W] == ram_addr) dest_read = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dest_sent   <= '0;
      dest_landed <= '0;
    end else begin
      if (dest_issue) dest_sent[dest_idx] <= 1'b1;
      if (dest_land) dest_landed[dest_land_idx] <= 1'b1;
      if (reloc_done) begin
        dest_sent[reloc_done_idx]   <= 1'b0;
        dest_landed[reloc_done_idx] <= 1'b0;
      end
    end
  end

  a_dest_once :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      dest_issue |-> !dest_sent[dest_idx])
  else begin
    failures++;
    $error("%m: second destination write for swap entry %0d", dest_idx);
  end

  a_land_after_issue :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      dest_land |-> dest_sent[dest_land_idx] && !dest_landed[dest_land_idx])
  else begin
    failures++;
    $error("%m: destination write of swap entry %0d landed without its issue", dest_land_idx);
  end

  a_release_after_land :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      reloc_done |-> dest_landed[reloc_done_idx])
  else begin
    failures++;
    $error("%m: swap entry %0d released before its destination write landed", reloc_done_idx);
  end

  a_no_dest_read :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1) !dest_read)
  else begin
    failures++;
    $error("%m: queue op read a location with a pending destination write");
  end

  // Control sends the writes merged into an entry ahead of its source read.
  a_swap_wr_first :
  assert property (@(posedge clk) disable iff (chk_active !== 1'b1)
      swap_wr_issue |-> !swap_armed[swap_wr_idx])
  else begin
    failures++;
    $error("%m: swap write for entry %0d after its source read", swap_wr_idx);
  end

  c_dest_write :
  cover property (@(posedge clk) disable iff (chk_active !== 1'b1) dest_issue);

  c_release :
  cover property (@(posedge clk) disable iff (chk_active !== 1'b1) reloc_done);

endmodule

`default_nettype none

bind bslc_sdat bslc_sdat_chk #(
    .WBTS     (WBTS),
    .MSHRS    (MSHRS),
    .LOC_W    (LOC_W),
    .DQ_DEPTH (BSLC_DOP_DEPTH),
    .RSP_DEPTH(BSLC_RSP_DEPTH),
    .SWAPS    (SWAPS),
    .SWAP_BUILT(BUILD == 0)
) u_sdat_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sl_m_awvalid(sl_m_awvalid),
    .sl_m_awready(sl_m_awready),
    .sl_m_awid(sl_m_awid),
    .sl_m_awaddr(sl_m_awaddr),
    .sl_m_awlen(sl_m_awlen),
    .sl_m_wvalid(sl_m_wvalid),
    .sl_m_wready(sl_m_wready),
    .sl_m_wdata(sl_m_wdata),
    .sl_m_wstrb(sl_m_wstrb),
    .sl_m_wlast(sl_m_wlast),
    .sl_m_arvalid(sl_m_arvalid),
    .sl_m_arready(sl_m_arready),
    .sl_m_arid(sl_m_arid),
    .sl_m_araddr(sl_m_araddr),
    .sl_m_arlen(sl_m_arlen),
    .sl_m_rvalid(sl_m_rvalid),
    .sl_m_rready(sl_m_rready),
    .sl_m_rid(sl_m_rid),
    .sl_m_rresp(sl_m_rresp),
    .sl_m_rlast(sl_m_rlast),
    .sl_m_bready(sl_m_bready),
    .fill_codes(u_fill.resp_q),
    .refetch_code(u_fill.rf_resp_q),
    .sl_rsp_valid(sl_rsp_valid),
    .sl_rsp_ready(sl_rsp_ready),
    .sl_rsp_meta(sl_rsp_meta),
    .sl_rsp_data(sl_rsp_data),
    .sdat_wbt_valid(sdat_wbt_valid),
    .sdat_wbt_tag(sdat_wbt_tag),
    .trk_alloc(trk_alloc),
    .dq_push(sctl_dop_valid),
    .dq_used(u_dopq.wr_ptr_q - u_dopq.ret_ptr_q),
    .wdb_push(xsl_write),
    .wdb_slot_busy(u_wdb.busy_q[sdat_in_wslot]),
    .fetch_valid(sctl_fetch_valid),
    .fetch_mshr_busy(u_fill.pend_q[sctl_fetch_mshr] &&
                     !(fill_retire && fill_retire_mshr == sctl_fetch_mshr)),
    .ent_valid(ent_valid),
    .ent_free_count(ent_free_count),
    .rsp_push(rsp3),
    .rsp_count(rsp_count),
    .rsp_pop(rsp_pop),
    .ram_en(ram_write || ram_read),
    .ram_we(ram_write),
    .ram_rd_issue(ram_read && dq_issue && u_issue.hd_ramrd),
    .ram_addr(ram_addr),
    .ram_corr_next(we3 && (u_retire.s3_rd || u_retire.s3_victim)),
    .wq_push(u_wq.wq_push),
    .wq_pop(u_wq.wq_pop),
    .issue_writer(s0_valid && s0_op[BSLC_PW_WLOC]),
    .issue_loc(s0_op[BSLC_DQ_LOC_LSB+:14]),
    .squash(squash),
    .stage_writer({
      s3_valid_q && s3_op_q[BSLC_PW_WLOC], s2_valid_q && s2_op_q[BSLC_PW_WLOC], s1_valid_q && s1_op_q[BSLC_PW_WLOC]
    }),
    .stage_loc({s3_loc, s2_op_q[BSLC_DQ_LOC_LSB+:14], s1_op_q[BSLC_DQ_LOC_LSB+:14]}),
    .retire_no_write(u_retire.live3 && s3_op_q[BSLC_PW_WLOC] && !we3),
    .dest_land(dest_write),
    .reloc_done(sdat_reloc_done),
    .reloc_done_idx(sdat_reloc_done_idx),
    .swap_wr_issue(dq_issue && u_issue.hd_swap_wr),
    .swap_wr_idx(dq_head[BSLC_DQ_TRK_LSB+:SWAP_W])
);

`default_nettype wire
