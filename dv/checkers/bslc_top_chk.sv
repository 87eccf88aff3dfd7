module bslc_top_chk (
    input logic           clk,
    input logic           rst_n,
    input logic [4*8-1:0] s_axi_awid,
    input logic [4*40-1:0] s_axi_awaddr,
    input logic [4*8-1:0] s_axi_awlen,
    input logic [4*3-1:0] s_axi_awsize,
    input logic [4*2-1:0] s_axi_awburst,
    input logic [4*4-1:0] s_axi_awcache,
    input logic [4*4-1:0] s_axi_awuser,
    input logic [3:0]     s_axi_awvalid,
    input logic [3:0]     s_axi_awready,
    input logic [4*256-1:0] s_axi_wdata,
    input logic [4*32-1:0] s_axi_wstrb,
    input logic [3:0]     s_axi_wlast,
    input logic [3:0]     s_axi_wvalid,
    input logic [3:0]     s_axi_wready,
    input logic [4*8-1:0] s_axi_bid,
    input logic [4*2-1:0] s_axi_bresp,
    input logic [3:0]     s_axi_bvalid,
    input logic [3:0]     s_axi_bready,
    input logic [4*8-1:0] s_axi_arid,
    input logic [4*40-1:0] s_axi_araddr,
    input logic [4*8-1:0] s_axi_arlen,
    input logic [4*3-1:0] s_axi_arsize,
    input logic [4*2-1:0] s_axi_arburst,
    input logic [4*4-1:0] s_axi_arcache,
    input logic [4*4-1:0] s_axi_aruser,
    input logic [3:0]     s_axi_arvalid,
    input logic [3:0]     s_axi_arready,
    input logic [4*8-1:0] s_axi_rid,
    input logic [4*256-1:0] s_axi_rdata,
    input logic [4*2-1:0] s_axi_rresp,
    input logic [3:0]     s_axi_rlast,
    input logic [3:0]     s_axi_rvalid,
    input logic [3:0]     s_axi_rready,
    input logic [4*8-1:0] m_axi_awid,
    input logic [4*40-1:0] m_axi_awaddr,
    input logic [4*8-1:0] m_axi_awlen,
    input logic [4*3-1:0] m_axi_awsize,
    input logic [4*2-1:0] m_axi_awburst,
    input logic [4*4-1:0] m_axi_awcache,
    input logic [3:0]     m_axi_awvalid,
    input logic [3:0]     m_axi_awready,
    input logic [4*256-1:0] m_axi_wdata,
    input logic [4*32-1:0] m_axi_wstrb,
    input logic [3:0]     m_axi_wlast,
    input logic [3:0]     m_axi_wvalid,
    input logic [3:0]     m_axi_wready,
    input logic [4*8-1:0] m_axi_bid,
    input logic [3:0]     m_axi_bvalid,
    input logic [3:0]     m_axi_bready,
    input logic [4*8-1:0] m_axi_arid,
    input logic [4*40-1:0] m_axi_araddr,
    input logic [4*8-1:0] m_axi_arlen,
    input logic [4*3-1:0] m_axi_arsize,
    input logic [4*2-1:0] m_axi_arburst,
    input logic [4*4-1:0] m_axi_arcache,
    input logic [3:0]     m_axi_arvalid,
    input logic [3:0]     m_axi_arready,
    input logic [4*8-1:0] m_axi_rid,
    input logic [3:0]     m_axi_rlast,
    input logic [3:0]     m_axi_rvalid,
    input logic [3:0]     m_axi_rready,
    input logic           apb_psel,
    input logic           apb_penable,
    input logic           apb_pwrite,
    input logic [11:0]    apb_paddr,
    input logic [31:0]    apb_pwdata,
    input logic [31:0]    apb_prdata,
    input logic           apb_pready,
    input logic           apb_pslverr,
    input logic           key_valid,
    input logic [127:0]   key_data,
    input logic           key_ready,
    input logic           irq
);

  int fails;

  // FIRST KEY SEEN SINCE RESET
  logic key_taken_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) key_taken_q <= 1'b0;
    else if (key_valid && key_ready) key_taken_q <= 1'b1;
  end

  // TWO SYNCHRONIZER CYCLES AFTER RESET RELEASE
  logic [1:0] since_reset_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset_q <= 2'd0;
    else if (since_reset_q != 2'd3) since_reset_q <= since_reset_q + 2'd1;
  end

  // RESET AND INITIALIZATION
  a_ready_after_release :
  assert property (@(posedge clk) rst_n && since_reset_q < 2'd2 |->
                   (s_axi_arready == 0 && s_axi_awready == 0 && s_axi_wready == 0 &&
                    m_axi_rready == 0 && m_axi_bready == 0 && !key_ready && !apb_pready))
  else begin
    fails++;
    $error("a_ready_after_release");
  end
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> (s_axi_arready == 0 && s_axi_awready == 0 &&
                                              s_axi_wready == 0 && m_axi_rready == 0 &&
                                              m_axi_bready == 0 && !key_ready))
  else begin
    fails++;
    $error("a_ready_in_reset");
  end
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> (s_axi_rvalid == 0 && s_axi_bvalid == 0 &&
                                              m_axi_arvalid == 0 && m_axi_awvalid == 0 &&
                                              m_axi_wvalid == 0))
  else begin
    fails++;
    $error("a_valid_in_reset");
  end
  a_ready_before_key :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !key_taken_q |-> (s_axi_arready == 0 && s_axi_awready == 0 &&
                                     s_axi_wready == 0))
  else begin
    fails++;
    $error("a_ready_before_key");
  end
  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({s_axi_arready, s_axi_awready, s_axi_wready, s_axi_rvalid,
                                s_axi_bvalid, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid,
                                m_axi_rready, m_axi_bready, key_ready, irq}))
  else begin
    fails++;
    $error("a_known_outputs");
  end

  // KEY PORT
  a_key_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   key_valid && !key_ready |=> key_valid && $stable(key_data))
  else begin
    fails++;
    $error("a_key_hold");
  end

  // APB
  a_apb_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_penable)
  else begin
    fails++;
    $error("a_apb_access");
  end
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_psel && apb_penable && !apb_pready |=>
                   apb_psel && apb_penable && $stable({apb_paddr, apb_pwrite, apb_pwdata}))
  else begin
    fails++;
    $error("a_apb_hold");
  end
  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_psel && apb_penable |-> !$isunknown(apb_pready))
  else begin
    fails++;
    $error("a_apb_known");
  end
  a_apb_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_psel && apb_penable && apb_pready && !apb_pwrite |->
                   !$isunknown({apb_prdata, apb_pslverr}))
  else begin
    fails++;
    $error("a_apb_rdata");
  end

  genvar p;
  for (p = 0; p < 4; p = p + 1) begin : g_port
    // UPSTREAM, DRIVEN BY THE BFMS
    a_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_arvalid[p] && !s_axi_arready[p] |=> s_axi_arvalid[p] &&
                     $stable({s_axi_arid[8*p+:8], s_axi_araddr[40*p+:40], s_axi_arlen[8*p+:8],
                              s_axi_arsize[3*p+:3], s_axi_arburst[2*p+:2], s_axi_arcache[4*p+:4],
                              s_axi_aruser[4*p+:4]}))
    else begin
      fails++;
      $error("a_ar_hold");
    end
    a_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_awvalid[p] && !s_axi_awready[p] |=> s_axi_awvalid[p] &&
                     $stable({s_axi_awid[8*p+:8], s_axi_awaddr[40*p+:40], s_axi_awlen[8*p+:8],
                              s_axi_awsize[3*p+:3], s_axi_awburst[2*p+:2], s_axi_awcache[4*p+:4],
                              s_axi_awuser[4*p+:4]}))
    else begin
      fails++;
      $error("a_aw_hold");
    end
    a_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_wvalid[p] && !s_axi_wready[p] |=> s_axi_wvalid[p] &&
                     $stable({s_axi_wdata[256*p+:256], s_axi_wstrb[32*p+:32], s_axi_wlast[p]}))
    else begin
      fails++;
      $error("a_w_hold");
    end

    a_ar_4k :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_arvalid[p] && s_axi_arburst[2*p+:2] == 2'd1 |->
                     ((s_axi_araddr[40*p+:40] & ~((40'd1 << s_axi_arsize[3*p+:3]) - 1)) >> 12) ==
                     (((s_axi_araddr[40*p+:40] & ~((40'd1 << s_axi_arsize[3*p+:3]) - 1)) +
                       ((40'(s_axi_arlen[8*p+:8]) + 1) << s_axi_arsize[3*p+:3]) - 1) >> 12))
    else begin
      fails++;
      $error("a_ar_4k");
    end
    a_aw_4k :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_awvalid[p] && s_axi_awburst[2*p+:2] == 2'd1 |->
                     ((s_axi_awaddr[40*p+:40] & ~((40'd1 << s_axi_awsize[3*p+:3]) - 1)) >> 12) ==
                     (((s_axi_awaddr[40*p+:40] & ~((40'd1 << s_axi_awsize[3*p+:3]) - 1)) +
                       ((40'(s_axi_awlen[8*p+:8]) + 1) << s_axi_awsize[3*p+:3]) - 1) >> 12))
    else begin
      fails++;
      $error("a_aw_4k");
    end

    // UPSTREAM, DRIVEN BY THE BLOCK
    a_r_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_rvalid[p] && !s_axi_rready[p] |=> s_axi_rvalid[p] &&
                     $stable({s_axi_rid[8*p+:8], s_axi_rdata[256*p+:256], s_axi_rresp[2*p+:2],
                              s_axi_rlast[p]}))
    else begin
      fails++;
      $error("a_r_hold");
    end
    a_b_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_bvalid[p] && !s_axi_bready[p] |=> s_axi_bvalid[p] &&
                     $stable({s_axi_bid[8*p+:8], s_axi_bresp[2*p+:2]}))
    else begin
      fails++;
      $error("a_b_hold");
    end
    a_r_known :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_rvalid[p] |-> !$isunknown({s_axi_rid[8*p+:8], s_axi_rresp[2*p+:2],
                                                     s_axi_rlast[p]}) &&
                     (s_axi_rresp[2*p+:2] != 2'b00 || !$isunknown(s_axi_rdata[256*p+:256])))
    else begin
      fails++;
      $error("a_r_known");
    end
    a_b_known :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_bvalid[p] |-> !$isunknown({s_axi_bid[8*p+:8], s_axi_bresp[2*p+:2]}))
    else begin
      fails++;
      $error("a_b_known");
    end
    a_no_exokay_r :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_rvalid[p] |-> s_axi_rresp[2*p+:2] != 2'b01)
    else begin
      fails++;
      $error("a_no_exokay_r");
    end
    a_no_exokay_b :
    assert property (@(posedge clk) disable iff (!rst_n)
                     s_axi_bvalid[p] |-> s_axi_bresp[2*p+:2] != 2'b01)
    else begin
      fails++;
      $error("a_no_exokay_b");
    end

    // DOWNSTREAM, DRIVEN BY THE BLOCK
    a_m_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axi_arvalid[p] && !m_axi_arready[p] |=> m_axi_arvalid[p] &&
                     $stable({m_axi_arid[8*p+:8], m_axi_araddr[40*p+:40], m_axi_arlen[8*p+:8],
                              m_axi_arsize[3*p+:3], m_axi_arburst[2*p+:2],
                              m_axi_arcache[4*p+:4]}))
    else begin
      fails++;
      $error("a_m_ar_hold");
    end
    a_m_aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axi_awvalid[p] && !m_axi_awready[p] |=> m_axi_awvalid[p] &&
                     $stable({m_axi_awid[8*p+:8], m_axi_awaddr[40*p+:40], m_axi_awlen[8*p+:8],
                              m_axi_awsize[3*p+:3], m_axi_awburst[2*p+:2],
                              m_axi_awcache[4*p+:4]}))
    else begin
      fails++;
      $error("a_m_aw_hold");
    end
    a_m_w_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axi_wvalid[p] && !m_axi_wready[p] |=> m_axi_wvalid[p] &&
                     $stable({m_axi_wdata[256*p+:256], m_axi_wstrb[32*p+:32], m_axi_wlast[p]}))
    else begin
      fails++;
      $error("a_m_w_hold");
    end
    a_m_payload_known :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (m_axi_arvalid[p] |-> !$isunknown({m_axi_arid[8*p+:8], m_axi_araddr[40*p+:40],
                                                       m_axi_arlen[8*p+:8]})) and
                     (m_axi_awvalid[p] |-> !$isunknown({m_axi_awid[8*p+:8], m_axi_awaddr[40*p+:40],
                                                       m_axi_awlen[8*p+:8]})) and
                     (m_axi_wvalid[p] |-> !$isunknown({m_axi_wstrb[32*p+:32], m_axi_wlast[p]})))
    else begin
      fails++;
      $error("a_m_payload_known");
    end
    a_m_ar_4k :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axi_arvalid[p] && m_axi_arburst[2*p+:2] == 2'd1 |->
                     ((m_axi_araddr[40*p+:40] & ~((40'd1 << m_axi_arsize[3*p+:3]) - 1)) >> 12) ==
                     (((m_axi_araddr[40*p+:40] & ~((40'd1 << m_axi_arsize[3*p+:3]) - 1)) +
                       ((40'(m_axi_arlen[8*p+:8]) + 1) << m_axi_arsize[3*p+:3]) - 1) >> 12))
    else begin
      fails++;
      $error("a_m_ar_4k");
    end
    a_m_aw_4k :
    assert property (@(posedge clk) disable iff (!rst_n)
                     m_axi_awvalid[p] && m_axi_awburst[2*p+:2] == 2'd1 |->
                     ((m_axi_awaddr[40*p+:40] & ~((40'd1 << m_axi_awsize[3*p+:3]) - 1)) >> 12) ==
                     (((m_axi_awaddr[40*p+:40] & ~((40'd1 << m_axi_awsize[3*p+:3]) - 1)) +
                       ((40'(m_axi_awlen[8*p+:8]) + 1) << m_axi_awsize[3*p+:3]) - 1) >> 12))
    else begin
      fails++;
      $error("a_m_aw_4k");
    end

    // BEAT COUNTS
    int up_len [bit [7:0]][$];
    int up_beat [bit [7:0]];
    int dn_aw_len [$];
    int dn_w_beats;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        up_len.delete();
        up_beat.delete();
        dn_aw_len.delete();
        dn_w_beats = 0;
      end else begin
        if (s_axi_arvalid[p] && s_axi_arready[p])
          up_len[s_axi_arid[8*p+:8]].push_back(int'(s_axi_arlen[8*p+:8]));
        if (s_axi_rvalid[p] && s_axi_rready[p]) begin : r_beat
          bit [7:0] id;
          id = s_axi_rid[8*p+:8];
          a_r_id_open :
          assert (up_len.exists(id) && up_len[id].size() > 0)
          else begin
            fails++;
            $error("port %0d: R beat of id %02x with no open read", p, id);
          end
          if (up_len.exists(id) && up_len[id].size() > 0) begin
            if (!up_beat.exists(id)) up_beat[id] = 0;
            a_rlast :
            assert (s_axi_rlast[p] == (up_beat[id] == up_len[id][0]))
            else begin
              fails++;
              $error("port %0d id %02x: RLAST %0d on beat %0d of %0d", p, id, s_axi_rlast[p],
                     up_beat[id], up_len[id][0] + 1);
            end
            if (s_axi_rlast[p] || up_beat[id] == up_len[id][0]) begin
              void'(up_len[id].pop_front());
              up_beat[id] = 0;
            end else begin
              up_beat[id] = up_beat[id] + 1;
            end
          end
        end
        if (m_axi_awvalid[p] && m_axi_awready[p])
          dn_aw_len.push_back(int'(m_axi_awlen[8*p+:8]));
        if (m_axi_wvalid[p] && m_axi_wready[p]) begin
          dn_w_beats = dn_w_beats + 1;
          if (m_axi_wlast[p]) begin
            a_m_wlast :
            assert (dn_aw_len.size() > 0 && dn_w_beats == dn_aw_len[0] + 1)
            else begin
              fails++;
              $error("master %0d: WLAST after %0d beats, AW length %0d", p, dn_w_beats,
                     dn_aw_len.size() ? dn_aw_len[0] + 1 : -1);
            end
            if (dn_aw_len.size() > 0) void'(dn_aw_len.pop_front());
            dn_w_beats = 0;
          end
        end
      end
    end
  end

endmodule

`default_nettype none

bind bslc_top bslc_top_chk u_top_chk (.*);

`default_nettype wire
