// Handshake and invariant checker bound into every port ingress instance.
module bslc_port_chk (
    input logic clk,
    input logic rst_n,
    input logic blk_init_done,

    // upstream AXI4 slave
    input logic [  7:0] s_axi_awid,
    input logic [ 39:0] s_axi_awaddr,
    input logic [  7:0] s_axi_awlen,
    input logic [  2:0] s_axi_awsize,
    input logic [  1:0] s_axi_awburst,
    input logic         s_axi_awvalid,
    input logic         s_axi_awready,
    input logic         s_axi_wlast,
    input logic         s_axi_wvalid,
    input logic         s_axi_wready,
    input logic [  7:0] s_axi_bid,
    input logic [  1:0] s_axi_bresp,
    input logic         s_axi_bvalid,
    input logic         s_axi_bready,
    input logic [  7:0] s_axi_arid,
    input logic [ 39:0] s_axi_araddr,
    input logic [  7:0] s_axi_arlen,
    input logic [  2:0] s_axi_arsize,
    input logic [  1:0] s_axi_arburst,
    input logic         s_axi_arvalid,
    input logic         s_axi_arready,
    input logic [  7:0] s_axi_rid,
    input logic [255:0] s_axi_rdata,
    input logic [  1:0] s_axi_rresp,
    input logic         s_axi_rlast,
    input logic         s_axi_rvalid,
    input logic         s_axi_rready,

    // crossbar side
    input logic [  3:0] port_voq_valid,
    input logic [191:0] port_voq_req,
    input logic [  3:0] xbar_voq_ready,
    input logic         xbar_rsp_valid,
    input logic         port_rsp_busy,

    // pass-through master
    input logic [ 39:0] pt_awaddr,
    input logic [  7:0] pt_awlen,
    input logic         pt_awvalid,
    input logic         pt_awready,
    input logic [255:0] pt_wdata,
    input logic [ 31:0] pt_wstrb,
    input logic         pt_wlast,
    input logic         pt_wvalid,
    input logic         pt_wready,
    input logic [ 39:0] pt_araddr,
    input logic [  7:0] pt_arlen,
    input logic         pt_arvalid,
    input logic         pt_arready,

    // port-local state
    input logic [5:0] rd_count,
    input logic [4:0] wr_count,
    input logic       rsv_valid,
    input logic [7:0] rsv_lines,
    input logic [6:0] rsv_base,
    input logic       rob_reclaim,
    input logic [6:0] rob_reclaim_slot,
    input logic       rd_accept,
    input logic [4:0] rd_accept_idx,
    input logic       rd_issue,
    input logic [4:0] rd_issue_idx,
    input logic [7:0] rd_issue_id,
    input logic       rd_retire,
    input logic       rd_accept_pass,
    input logic       rd_issue_pass,
    input logic       w_take,
    input logic       w_last,
    input logic       pt_beat_valid,
    input logic       pt_order_empty,
    input logic       rob_write,
    input logic       ptb_rsv,
    input logic [7:0] ptb_free_pairs,
    input logic       ptb_reclaim,
    input logic [6:0] ptb_reclaim_slot,
    input logic [7:0] ptb_waddr,
    input logic       ptb_read,
    input logic [7:0] ptb_raddr,
    input logic [3:0] voq_req_full,
    input logic [3:0] voq_push,

    // read control
    input logic         rd_cur_valid,
    input logic         rd_cur_ready,
    input logic         rd_cur_pass,
    input logic [  6:0] rd_cur_slot,
    input logic         rd_cur_half,
    input logic [127:0] rob_filled,
    input logic [255:0] ptb_filled,
    input logic [  4:0] rd_cur_idx,
    input logic         rd_next_valid,
    input logic [  4:0] rd_next_idx,
    input logic [ 31:0] rd_cur_sel,
    input logic [ 31:0] rd_next_sel,
    input logic [ 31:0] rd_pt_prev_current,
    input logic [  4:0] rd_pt_prev          [32],
    input logic [ 31:0] rd_tbl_valid,
    input logic [ 31:0] rd_tbl_reserved,
    input logic [ 31:0] rd_id_match,
    input logic         rd_link_valid,
    input logic [  4:0] rd_link_idx,
    input logic         rd_split_rsv,
    input logic [  4:0] rd_split_rsv_txn
);

  // READ CONTROL
  // The registered readiness of the current line must agree with the fill
  // state of the buffers, or a beat could leave before its data.
  a_cur_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_cur_valid |->
      rd_cur_ready == (rd_cur_pass ? ptb_filled[{rd_cur_slot, rd_cur_half}] : rob_filled[rd_cur_slot]))
  else $error("%m: current read line readiness disagrees with the buffer fill state");

  // The one-hot copies of the current and next entries, and the registered
  // match of each table entry's pass-through predecessor, follow the indices.
  logic [31:0] pt_prev_current_ref;
  always_comb begin
    for (int i = 0; i < 32; i++) begin
      pt_prev_current_ref[i] = rd_cur_valid && rd_cur_pass && (rd_cur_idx == rd_pt_prev[i]);
    end
  end

  a_cur_sel :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cur_sel == (rd_cur_valid ? (32'd1 << rd_cur_idx) : 32'd0) &&
      rd_next_sel == (rd_next_valid ? (32'd1 << rd_next_idx) : 32'd0))
  else $error("%m: one-hot current or next read entry disagrees with its index");

  a_pt_prev_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((rd_pt_prev_current ^ pt_prev_current_ref) & rd_tbl_valid) == 32'd0)
  else $error("%m: registered pass-through predecessor match disagrees with the current entry");

  // UPSTREAM AXI RULES
  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid)
  else $error("%m: RVALID dropped before RREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=> $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("%m: R payload changed before RREADY");

  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid)
  else $error("%m: BVALID dropped before BREADY");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else $error("%m: B payload changed before BREADY");

  a_no_exokay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axi_rvalid |-> s_axi_rresp != 2'b01) and (s_axi_bvalid |-> s_axi_bresp != 2'b01))
  else $error("%m: EXOKAY returned");

  a_ready_before_init :
  assert property (@(posedge clk) !blk_init_done |-> !s_axi_arready && !s_axi_awready && !s_axi_wready)
  else $error("%m: READY before initialization");

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_arready && !s_axi_awready && !s_axi_wready)
  else $error("%m: READY in reset");

  // UPSTREAM ASSUMPTIONS
  // The master keeps its side of the protocol. These are checked, not assumed,
  // so that a testbench fault shows up here rather than as a design fault.
  m_arvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && !s_axi_arready |=>
      s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ))
  else $error("%m: master changed AR before ARREADY");

  m_awvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid && !s_axi_awready |=>
      s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ))
  else $error("%m: master changed AW before AWREADY");

  m_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> s_axi_wlast == w_last)
  else $error("%m: WLAST disagrees with AWLEN");

  function automatic logic crosses_page(input logic [39:0] addr, input logic [7:0] len,
                                        input logic [2:0] size, input logic [1:0] burst);
    logic [13:0] last;
    last = {2'b00, addr[11:0] & ~((12'd1 << size) - 12'd1)} + ({6'd0, len} << size);
    return (burst == 2'b01) && last[12];
  endfunction

  m_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid |-> !crosses_page(
      s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst
  ))
  else $error("%m: AR burst crosses a 4 KB page");

  m_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid |-> !crosses_page(
      s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst
  ))
  else $error("%m: AW burst crosses a 4 KB page");

  function automatic logic bad_shape(input logic [7:0] len, input logic [2:0] size,
                                     input logic [1:0] burst);
    return (size > 3'd5) || (burst == 2'b11) ||
        ((burst == 2'b10) && !(len inside {8'd1, 8'd3, 8'd7, 8'd15}));
  endfunction

  m_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid |-> !bad_shape(
      s_axi_arlen, s_axi_arsize, s_axi_arburst
  ))
  else $error("%m: AR size, burst or WRAP length not allowed");

  m_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid |-> !bad_shape(
      s_axi_awlen, s_axi_awsize, s_axi_awburst
  ))
  else $error("%m: AW size, burst or WRAP length not allowed");

  // PASS-THROUGH MASTER RULES
  a_pt_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pt_arvalid && !pt_arready |=>
      pt_arvalid && $stable(
      {pt_araddr, pt_arlen}
  ))
  else $error("%m: pass-through AR changed before ready");

  a_pt_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pt_awvalid && !pt_awready |=>
      pt_awvalid && $stable(
      {pt_awaddr, pt_awlen}
  ))
  else $error("%m: pass-through AW changed before ready");

  a_pt_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pt_wvalid && !pt_wready |=>
      pt_wvalid && $stable(
      {pt_wdata, pt_wstrb, pt_wlast}
  ))
  else $error("%m: pass-through W changed before ready");

  // Store and forward: once a burst has started, its beats follow back to back.
  logic pt_w_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_w_open <= 1'b0;
    end else if (pt_wvalid && pt_wready) begin
      pt_w_open <= !pt_wlast;
    end
  end

  a_pt_w_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) pt_w_open |-> pt_wvalid)
  else $error("%m: pass-through W burst paused");

  a_pt_order :
  assert property (@(posedge clk) disable iff (!rst_n) pt_beat_valid |-> !pt_order_empty)
  else $error("%m: pass-through beat with no outstanding read");

  // CROSSBAR SIDE
  a_busy_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) port_rsp_busy |-> !xbar_rsp_valid)
  else $error("%m: crossbar response while the ROB write port is busy");

  a_rsp_written :
  assert property (@(posedge clk) disable iff (!rst_n) xbar_rsp_valid |=> rob_write)
  else $error("%m: slice response not written into the ROB in the cycle after it arrived");

  genvar s;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_voq
      a_voq_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_voq_valid[s] && !xbar_voq_ready[s] |=> port_voq_valid[s] &&
          $stable(
          port_voq_req[48*s+:48]
      ))
      else $error("%m: VOQ head changed before ready");

      a_voq_bound :
      assert property (@(posedge clk) disable iff (!rst_n) voq_req_full[s] |-> !voq_push[s])
      else $error("%m: push into a full VOQ");
    end
  endgenerate

  // OUTSTANDING LIMITS
  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_count <= 6'd32)
  else $error("%m: %0d reads outstanding", rd_count);

  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count <= 5'd16)
  else $error("%m: %0d writes outstanding", wr_count);

  a_rd_accept_limit :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && s_axi_arready |-> rd_count < 6'd32)
  else $error("%m: AR accepted with 32 reads outstanding");

  a_wr_accept_limit :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid && s_axi_awready |-> wr_count < 5'd16)
  else $error("%m: AW accepted with 16 writes outstanding");

  // ROB SLOT SHADOW
  logic [127:0] slot_held;
  logic         slot_double;
  logic         slot_free_unheld;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held        <= '0;
      slot_double      <= 1'b0;
      slot_free_unheld <= 1'b0;
    end else begin
      logic [127:0] held;
      logic [  6:0] slot;
      held = slot_held;
      slot_double      <= 1'b0;
      slot_free_unheld <= 1'b0;
      if (rob_reclaim) begin
        if (!held[rob_reclaim_slot]) slot_free_unheld <= 1'b1;
        held[rob_reclaim_slot] = 1'b0;
      end
      if (rsv_valid) begin
        for (int k = 0; k < 128; k++) begin
          if (k < int'(rsv_lines)) begin
            slot = rsv_base + 7'(k);
            if (held[slot]) slot_double <= 1'b1;
            held[slot] = 1'b1;
          end
        end
      end
      slot_held <= held;
    end
  end

  a_slot_single :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_double)
  else $error("%m: ROB slot reserved twice");

  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_free_unheld)
  else $error("%m: ROB slot freed while not reserved");

  // PASS-THROUGH BUFFER SHADOW
  // Pairs are held from reservation to reclaim. Each beat is written once into
  // a held pair and read once, and a pair is reclaimed only when every beat
  // written into it has been read.
  logic [127:0] ptb_held;
  logic [255:0] ptb_written;
  logic [255:0] ptb_sent;
  logic ptb_double, ptb_free_unheld, ptb_write_unheld, ptb_overwrite;
  logic ptb_read_unwritten, ptb_read_twice, ptb_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptb_held           <= '0;
      ptb_written        <= '0;
      ptb_sent           <= '0;
      ptb_double         <= 1'b0;
      ptb_free_unheld    <= 1'b0;
      ptb_write_unheld   <= 1'b0;
      ptb_overwrite      <= 1'b0;
      ptb_read_unwritten <= 1'b0;
      ptb_read_twice     <= 1'b0;
      ptb_lost           <= 1'b0;
    end else begin
      logic [127:0] held;
      logic [255:0] written, sent;
      logic [6:0] slot;
      held               = ptb_held;
      written            = ptb_written;
      sent               = ptb_sent;
      ptb_double         <= 1'b0;
      ptb_free_unheld    <= 1'b0;
      ptb_write_unheld   <= 1'b0;
      ptb_overwrite      <= 1'b0;
      ptb_read_unwritten <= 1'b0;
      ptb_read_twice     <= 1'b0;
      ptb_lost           <= 1'b0;
      if (ptb_read) begin
        if (!written[ptb_raddr]) ptb_read_unwritten <= 1'b1;
        if (sent[ptb_raddr]) ptb_read_twice <= 1'b1;
        sent[ptb_raddr] = 1'b1;
      end
      if (pt_beat_valid) begin
        if (!held[ptb_waddr[7:1]]) ptb_write_unheld <= 1'b1;
        if (written[ptb_waddr]) ptb_overwrite <= 1'b1;
        written[ptb_waddr] = 1'b1;
      end
      if (ptb_reclaim) begin
        if (!held[ptb_reclaim_slot]) ptb_free_unheld <= 1'b1;
        if (written[2*ptb_reclaim_slot+:2] != sent[2*ptb_reclaim_slot+:2]) ptb_lost <= 1'b1;
        held[ptb_reclaim_slot]        = 1'b0;
        written[2*ptb_reclaim_slot+:2] = 2'b00;
        sent[2*ptb_reclaim_slot+:2]    = 2'b00;
      end
      if (ptb_rsv) begin
        for (int k = 0; k < 128; k++) begin
          if (k < int'(rsv_lines)) begin
            slot = rsv_base + 7'(k);
            if (held[slot]) ptb_double <= 1'b1;
            held[slot] = 1'b1;
          end
        end
      end
      ptb_held    <= held;
      ptb_written <= written;
      ptb_sent    <= sent;
    end
  end

  a_ptb_rsv_fits :
  assert property (@(posedge clk) disable iff (!rst_n) ptb_rsv |-> rsv_lines <= ptb_free_pairs)
  else $error("%m: pass-through reservation of %0d pairs with %0d free", rsv_lines, ptb_free_pairs);

  a_ptb_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !ptb_double)
  else $error("%m: pass-through buffer pair reserved twice");

  a_ptb_free :
  assert property (@(posedge clk) disable iff (!rst_n) !ptb_free_unheld)
  else $error("%m: pass-through buffer pair freed while not reserved");

  a_ptb_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) !ptb_write_unheld)
  else $error("%m: pass-through beat written into a pair that is not reserved");

  a_ptb_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) !ptb_overwrite)
  else $error("%m: pass-through beat overwrote a beat not yet sent");

  a_ptb_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) !ptb_read_unwritten)
  else $error("%m: pass-through beat read before it arrived");

  a_ptb_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !ptb_read_twice)
  else $error("%m: pass-through beat read twice");

  a_ptb_no_lost_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !ptb_lost)
  else $error("%m: pass-through pair reclaimed with a beat not sent");

  // SAME-ID R ORDER
  // Transactions of one ID must issue their beats oldest first.
  int   id_queue  [256][$];
  logic order_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_bad <= 1'b0;
      for (int k = 0; k < 256; k++) id_queue[k].delete();
    end else begin
      order_bad <= 1'b0;
      if (rd_issue) begin
        if (id_queue[rd_issue_id].size() == 0 || id_queue[rd_issue_id][0] != int'(rd_issue_idx)) begin
          order_bad <= 1'b1;
        end else if (rd_retire) begin
          void'(id_queue[rd_issue_id].pop_front());
        end
      end
      if (rd_accept) id_queue[s_axi_arid].push_back(int'(rd_accept_idx));
    end
  end

  a_same_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad)
  else $error("%m: R beat issued ahead of an older transaction of its ID");

  // PASS-THROUGH COMPLETION ORDER
  int   pt_queue  [$];
  logic pt_order_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pt_order_bad <= 1'b0;
      pt_queue.delete();
    end else begin
      pt_order_bad <= 1'b0;
      if (rd_issue && rd_issue_pass && rd_retire) begin
        if (pt_queue.size() == 0 || pt_queue[0] != int'(rd_issue_idx)) pt_order_bad <= 1'b1;
        else void'(pt_queue.pop_front());
      end
      if (rd_accept && rd_accept_pass) pt_queue.push_back(int'(rd_accept_idx));
    end
  end

  a_pt_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n) !pt_order_bad)
  else $error("%m: pass-through read finished ahead of an older pass-through read");

  // PREDECESSOR LINK
  // The link of a read is written in the cycle after its acceptance, so the
  // entry must be neither reserved nor being reserved then.
  a_rd_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_id_match))
  else $error("%m: more than one read entry is the tail of an ID");

  a_rd_link_before_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_link_valid |-> !rd_tbl_reserved[rd_link_idx] &&
      !(rd_split_rsv && (rd_split_rsv_txn == rd_link_idx)))
  else $error("%m: read entry reserved before its predecessor link was written");

endmodule

`default_nettype none

bind bslc_port bslc_port_chk u_port_chk (
    .clk(clk),
    .rst_n(rst_n),
    .blk_init_done(blk_init_done),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .port_voq_valid(port_voq_valid),
    .port_voq_req(port_voq_req),
    .xbar_voq_ready(xbar_voq_ready),
    .xbar_rsp_valid(xbar_rsp_valid),
    .port_rsp_busy(port_rsp_busy),
    .pt_awaddr(pt_awaddr),
    .pt_awlen(pt_awlen),
    .pt_awvalid(pt_awvalid),
    .pt_awready(pt_awready),
    .pt_wdata(pt_wdata),
    .pt_wstrb(pt_wstrb),
    .pt_wlast(pt_wlast),
    .pt_wvalid(pt_wvalid),
    .pt_wready(pt_wready),
    .pt_araddr(pt_araddr),
    .pt_arlen(pt_arlen),
    .pt_arvalid(pt_arvalid),
    .pt_arready(pt_arready),
    .rd_count(u_rd_ctl.rdc_count_q),
    .wr_count(u_wr_ctl.wrc_count_q),
    .rsv_valid(u_rd_split.split_rob_rsv),
    .rsv_lines(u_rd_split.split_lines_q),
    .rsv_base(u_rd_split.split_alloc_slot),
    .rob_reclaim(u_rob.rob_reclaim),
    .rob_reclaim_slot(u_rob.rob_free_slot),
    .rd_accept(u_rd_ctl.rdc_accept),
    .rd_accept_idx(u_rd_ctl.tbl_free_idx),
    .rd_issue(u_rd_ctl.cur_issue),
    .rd_issue_idx(u_rd_ctl.cur_idx_q),
    .rd_issue_id(u_rd_ctl.cur_id_q),
    .rd_retire(u_rd_ctl.cur_retire),
    .rd_accept_pass(u_rd_ctl.ar_pass),
    .rd_issue_pass(u_rd_ctl.cur_pass_q),
    .w_take(u_wbuf.w_take),
    .w_last(u_wbuf.w_last),
    .pt_beat_valid(u_ptb.beat_valid_q),
    .pt_order_empty(u_ptb.order_empty),
    .rob_write(u_rob.rob_we),
    .ptb_rsv(u_rd_split.split_ptb_rsv),
    .ptb_free_pairs(u_ptb.ptb_free_pairs),
    .ptb_reclaim(u_ptb.ring_reclaim),
    .ptb_reclaim_slot(u_ptb.ring_free_slot),
    .ptb_waddr(u_ptb.beat_waddr),
    .ptb_read(ptb_re),
    .ptb_raddr(ptb_raddr),
    .voq_req_full({
      u_voq.g_slice[3].u_req.full,
      u_voq.g_slice[2].u_req.full,
      u_voq.g_slice[1].u_req.full,
      u_voq.g_slice[0].u_req.full
    }),
    .voq_push({
      u_voq.g_slice[3].u_req.push,
      u_voq.g_slice[2].u_req.push,
      u_voq.g_slice[1].u_req.push,
      u_voq.g_slice[0].u_req.push
    }),
    .rd_cur_valid(u_rd_ctl.cur_valid_q),
    .rd_cur_ready(u_rd_ctl.cur_ready_q),
    .rd_cur_pass(u_rd_ctl.cur_pass_q),
    .rd_cur_slot(u_rd_ctl.cur_slot_q),
    .rd_cur_half(u_rd_ctl.cur_half_q),
    .rob_filled(rob_filled),
    .ptb_filled(ptb_filled),
    .rd_cur_idx(u_rd_ctl.cur_idx_q),
    .rd_next_valid(u_rd_ctl.next_valid_q),
    .rd_next_idx(u_rd_ctl.next_idx_q),
    .rd_cur_sel(u_rd_ctl.cur_sel_q),
    .rd_next_sel(u_rd_ctl.next_sel_q),
    .rd_pt_prev_current(u_rd_ctl.pt_prev_current_q),
    .rd_pt_prev(u_rd_ctl.tbl_pt_prev_q),
    .rd_tbl_valid(u_rd_ctl.tbl_valid_q),
    .rd_tbl_reserved(u_rd_ctl.tbl_reserved_q),
    .rd_id_match(u_rd_ctl.tbl_id_match),
    .rd_link_valid(u_rd_ctl.link_valid_q),
    .rd_link_idx(u_rd_ctl.link_idx_q),
    .rd_split_rsv(u_rd_ctl.split_rsv_valid),
    .rd_split_rsv_txn(u_rd_ctl.split_rsv_txn)
);

`default_nettype wire
