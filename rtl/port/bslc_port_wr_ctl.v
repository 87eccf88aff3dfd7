// Write transaction table, line acknowledgements and B ordering.
module bslc_port_wr_ctl (
    input clk,
    input rst_n,
    input blk_init_done,

    // upstream AW
    input  [7:0] s_axi_awid,
    input  [3:0] s_axi_awcache,
    input        s_axi_awvalid,
    output       s_axi_awready,

    // accepted AW toward the write buffer
    output       wrc_aw_push,
    output [3:0] wrc_aw_txn,
    output       wrc_aw_pass,
    input        wbuf_aw_full,

    // write-buffer progress
    input       wbuf_line_valid,
    input [3:0] wbuf_line_txn,
    input [6:0] wbuf_line_idx,
    input       wbuf_done_valid,
    input [3:0] wbuf_done_txn,
    input       wbuf_ptaw_sent,
    input [3:0] wbuf_ptaw_txn,

    // line acknowledgements, one per slice
    input  [ 3:0] xbar_ack_valid,
    input  [43:0] xbar_ack_meta,
    output [ 3:0] wrc_free_valid,
    output [27:0] wrc_free_line,

    // pass-through B
    input       pt_bvalid,
    input [1:0] pt_bresp,

    // upstream B
    output [7:0] s_axi_bid,
    output [1:0] s_axi_bresp,
    output       s_axi_bvalid,
    input        s_axi_bready
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_axi.vh"
  `include "bslc_req.vh"
  `include "bslc_port_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam N = PORT_WR_TXNS;
  localparam [PORT_WR_CNT_W-1:0] WR_LIMIT = BSLC_MAX_WR_OUT;

  integer i;
  integer k;

  // OUTSTANDING COUNT
  reg wrc_open_q;
  reg [PORT_WR_CNT_W-1:0] wrc_count_q;
  reg b_valid_q;

  wire wrc_aw_ready = wrc_open_q && (wrc_count_q < WR_LIMIT) && !wbuf_aw_full;
  wire wrc_accept = s_axi_awvalid && wrc_aw_ready;
  wire wrc_b_done = b_valid_q && s_axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrc_open_q  <= 1'b0;
      wrc_count_q <= {PORT_WR_CNT_W{1'b0}};
    end else begin
      wrc_open_q <= blk_init_done;
      case ({
        wrc_accept, wrc_b_done
      })
        2'b10:   wrc_count_q <= wrc_count_q + 1'b1;
        2'b01:   wrc_count_q <= wrc_count_q - 1'b1;
        default: wrc_count_q <= wrc_count_q;
      endcase
    end
  end

  // TRANSACTION TABLE
  reg [           N-1:0] tbl_valid_q;
  reg [           N-1:0] tbl_pass_q;
  reg [           N-1:0] tbl_has_prev_q;
  reg [           N-1:0] tbl_tail_q;
  reg [           N-1:0] tbl_wdone_q;
  reg [           N-1:0] tbl_ptb_q;
  reg [             7:0] tbl_id_q       [0:N-1];
  reg [             3:0] tbl_prev_q     [0:N-1];
  reg [PORT_LINES_W-1:0] tbl_lines_q    [0:N-1];
  reg [PORT_LINES_W-1:0] tbl_acked_q    [0:N-1];
  reg [             1:0] tbl_resp_q     [0:N-1];

  reg [             3:0] tbl_free_idx;

  always @(*) begin
    tbl_free_idx = 4'd0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (!tbl_valid_q[i]) begin
        tbl_free_idx = i[3:0];
      end
    end
  end

  reg [N-1:0] tbl_id_match;
  reg [  3:0] tbl_id_match_idx;

  always @(*) begin
    tbl_id_match_idx = 4'd0;
    for (i = 0; i < N; i = i + 1) begin
      tbl_id_match[i] = tbl_valid_q[i] && tbl_tail_q[i] && (tbl_id_q[i] == s_axi_awid);
      if (tbl_id_match[i]) begin
        tbl_id_match_idx = i[3:0];
      end
    end
  end

  wire aw_pass = !s_axi_awcache[BSLC_CACHE_MODIFIABLE] ||
      (s_axi_awcache[BSLC_CACHE_WALLOC:BSLC_CACHE_RALLOC] == 2'b00);

  // ACK STAGE 1
  reg [3:0] ack1_valid_q;
  reg [6:0] ack1_line_q[0:3];
  reg [1:0] ack1_resp_q[0:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack1_valid_q <= 4'd0;
    end else begin
      ack1_valid_q <= xbar_ack_valid;
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < 4; k = k + 1) begin
      ack1_line_q[k] <= xbar_ack_meta[k*BSLC_ACK_W+BSLC_ACK_TOKEN_LSB+:BSLC_TOKEN_W];
      ack1_resp_q[k] <= xbar_ack_meta[k*BSLC_ACK_W+BSLC_ACK_RESP_LSB+:BSLC_AXI_RESP_W];
    end
  end

  // ACK STAGE 2, owner of each line
  reg [3:0] wline_owner_q[0:BSLC_WBUF_LINES-1];
  reg [3:0] ack2_valid_q;
  reg [3:0] ack2_txn_q   [0:3];
  reg [1:0] ack2_resp_q  [0:3];

  always @(posedge clk) begin
    if (wbuf_line_valid) begin
      wline_owner_q[wbuf_line_idx] <= wbuf_line_txn;
    end
    for (k = 0; k < 4; k = k + 1) begin
      ack2_txn_q[k]  <= wline_owner_q[ack1_line_q[k]];
      ack2_resp_q[k] <= (ack1_resp_q[k] == BSLC_RESP_EXOKAY) ? BSLC_RESP_OKAY : ack1_resp_q[k];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack2_valid_q <= 4'd0;
    end else begin
      ack2_valid_q <= ack1_valid_q;
    end
  end

  // ACK STAGE 3, per-transaction counts and worst response
  reg [2:0] ack_hits [0:N-1];
  reg [1:0] ack_worst[0:N-1];

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      ack_hits[i]  = 3'd0;
      ack_worst[i] = tbl_resp_q[i];
      for (k = 0; k < 4; k = k + 1) begin
        if (ack2_valid_q[k] && (ack2_txn_q[k] == i[3:0])) begin
          ack_hits[i] = ack_hits[i] + 3'd1;
          if (ack2_resp_q[k] > ack_worst[i]) begin
            ack_worst[i] = ack2_resp_q[k];
          end
        end
      end
    end
  end

  // PASS-THROUGH B ORDER
  wire [3:0] ptb_txn;
  /* verilator lint_off UNUSEDSIGNAL */
  wire       ptb_empty;  // a B never arrives without its AW
  wire       ptb_full;  // one entry per outstanding write
  wire [4:0] ptb_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] ptb_resp = (pt_bresp == BSLC_RESP_EXOKAY) ? BSLC_RESP_OKAY : pt_bresp;

  bslc_fifo #(
      .WIDTH(PORT_WR_TXN_W),
      .DEPTH(PORT_WR_TXNS)
  ) u_ptb_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wbuf_ptaw_sent),
      .push_data(wbuf_ptaw_txn),
      .pop      (pt_bvalid),
      .pop_data (ptb_txn),
      .empty    (ptb_empty),
      .full     (ptb_full),
      .count    (ptb_count)
  );

  // B SELECTION
  reg [N-1:0] b_cand;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      b_cand[i] = tbl_valid_q[i] && !tbl_has_prev_q[i] &&
          (tbl_pass_q[i] ? tbl_ptb_q[i] :
           (tbl_wdone_q[i] && (tbl_acked_q[i] == tbl_lines_q[i])));
    end
  end

  wire         b_load = (!b_valid_q || s_axi_bready) && (|b_cand);
  wire [N-1:0] b_grant;

  bslc_rr_arb #(
      .N(N)
  ) u_b_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (b_cand),
      .advance(b_load),
      .grant  (b_grant)
  );

  reg [3:0] b_idx;

  always @(*) begin
    b_idx = 4'd0;
    for (i = 0; i < N; i = i + 1) begin
      if (b_grant[i]) begin
        b_idx = i[3:0];
      end
    end
  end

  reg [7:0] b_id_q;
  reg [1:0] b_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
    end else if (s_axi_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      b_id_q   <= tbl_id_q[b_idx];
      b_resp_q <= tbl_resp_q[b_idx];
    end
  end

  // TABLE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_q    <= {N{1'b0}};
      tbl_has_prev_q <= {N{1'b0}};
      tbl_tail_q     <= {N{1'b0}};
      tbl_wdone_q    <= {N{1'b0}};
      tbl_ptb_q      <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if (b_load && (tbl_prev_q[i] == b_idx)) begin
          tbl_has_prev_q[i] <= 1'b0;
        end
        if (wrc_accept && tbl_id_match[i]) begin
          tbl_tail_q[i] <= 1'b0;
        end
      end
      if (wbuf_done_valid) begin
        tbl_wdone_q[wbuf_done_txn] <= 1'b1;
      end
      if (pt_bvalid) begin
        tbl_ptb_q[ptb_txn] <= 1'b1;
      end
      if (b_load) begin
        tbl_valid_q[b_idx] <= 1'b0;
        tbl_tail_q[b_idx]  <= 1'b0;
      end
      if (wrc_accept) begin
        tbl_valid_q[tbl_free_idx] <= 1'b1;
        tbl_tail_q[tbl_free_idx] <= 1'b1;
        tbl_wdone_q[tbl_free_idx] <= 1'b0;
        tbl_ptb_q[tbl_free_idx] <= 1'b0;
        tbl_has_prev_q[tbl_free_idx] <= (|tbl_id_match) && !(b_load && (tbl_id_match_idx == b_idx));
      end
    end
  end

  // Line and ack counts of a free entry are cleared when it is taken, and a
  // line of the new transaction can complete no earlier than the next cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < N; i = i + 1) begin
        tbl_lines_q[i] <= {PORT_LINES_W{1'b0}};
        tbl_acked_q[i] <= {PORT_LINES_W{1'b0}};
        tbl_resp_q[i]  <= BSLC_RESP_OKAY;
      end
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        if (wrc_accept && (tbl_free_idx == i[3:0])) begin
          tbl_lines_q[i] <= {PORT_LINES_W{1'b0}};
          tbl_acked_q[i] <= {PORT_LINES_W{1'b0}};
          tbl_resp_q[i]  <= BSLC_RESP_OKAY;
        end else begin
          if (wbuf_line_valid && (wbuf_line_txn == i[3:0])) begin
            tbl_lines_q[i] <= tbl_lines_q[i] + 1'b1;
          end
          tbl_acked_q[i] <= tbl_acked_q[i] + {{(PORT_LINES_W - 3) {1'b0}}, ack_hits[i]};
          if (pt_bvalid && (ptb_txn == i[3:0])) begin
            tbl_resp_q[i] <= ptb_resp;
          end else begin
            tbl_resp_q[i] <= ack_worst[i];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (wrc_accept) begin
      tbl_id_q[tbl_free_idx]   <= s_axi_awid;
      tbl_prev_q[tbl_free_idx] <= tbl_id_match_idx;
      tbl_pass_q[tbl_free_idx] <= aw_pass;
    end
  end

  // OUTPUTS
  assign s_axi_awready = wrc_aw_ready;
  assign wrc_aw_push   = wrc_accept;
  assign wrc_aw_txn    = tbl_free_idx;
  assign wrc_aw_pass   = aw_pass;
  assign s_axi_bid     = b_id_q;
  assign s_axi_bresp   = b_resp_q;
  assign s_axi_bvalid  = b_valid_q;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_free
      assign wrc_free_valid[g] = ack1_valid_q[g];
      assign wrc_free_line[7*g+:7] = ack1_line_q[g];
    end
  endgenerate

endmodule
