// Writeback trackers and line-data entries, with the downstream write channels.
module bslc_sdat_wbuf #(
    parameter SLICE   = 0,
    parameter WBTS    = 64,
    parameter ENTRIES = 16
) (
    input clk,
    input rst_n,

    // TRACKER ALLOCATION AT COMMIT
    input         alloc_valid,
    input  [31:0] alloc_tag,
    input         alloc_around,
    input  [ 1:0] alloc_port,
    input  [ 6:0] alloc_token,
    input         alloc_mnt,    // a writeback of maintenance
    input         alloc_keep,   // a clean, whose line stays resident
    output [ 5:0] alloc_trk,

    // LOCK VIEW AND CREDIT
    output [     WBTS-1:0] wbt_valid,
    output [WBTS*32-1 : 0] wbt_tag,
    output                 credit,

    // FAILED CLEANS AND MAINTENANCE WRITEBACKS
    output [WBTS-1:0] wbt_redirty,
    input             release_valid,
    input  [     5:0] release_trk,
    output            mnt_done,
    output            mnt_keep,
    output [    31:0] mnt_tag,
    output            mnt_drop,
    output            mnt_err,

    // LINE-DATA ENTRIES
    output [  4:0] ent_free_count,
    input          ent_valid,
    input          ent_errout,
    input  [  5:0] ent_trk,
    input  [ 31:0] ent_tag,
    input  [511:0] ent_data,
    input  [ 63:0] ent_mask,
    output         eo_busy,
    input          drop_valid,
    input  [  5:0] drop_trk,

    // COMPLETION
    input         ack_busy,
    output        ack_valid,
    output [ 1:0] ack_port,
    output [ 6:0] ack_token,
    output [ 1:0] ack_resp,
    output        b_wait,
    output        poison_valid,
    output [31:0] poison_tag,
    output        ev_wb_err,
    output        ev_fill_loss,

    // DOWNSTREAM WRITE
    output         m_awvalid,
    input          m_awready,
    output [  7:0] m_awid,
    output [ 39:0] m_awaddr,
    output         m_wvalid,
    input          m_wready,
    output [255:0] m_wdata,
    output [ 31:0] m_wstrb,
    output         m_wlast,
    input          m_bvalid,
    input  [  7:0] m_bid,
    input  [  1:0] m_bresp
);

  // verilator lint_off UNUSEDPARAM
  `include "bslc_axi.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ENT_IDX_W = $clog2(ENTRIES);

  integer            i;

  // TRACKERS
  // Commits take the lowest free tracker and a failed-fill write-out the
  // highest, so the two never pick the same one in one clock. The control
  // side holds one tracker back by credit for the write-out.
  reg     [WBTS-1:0] trk_valid_q;
  reg     [WBTS-1:0] trk_around_q;
  reg     [WBTS-1:0] trk_errout_q;
  reg     [WBTS-1:0] trk_mnt_q;
  reg     [WBTS-1:0] trk_keep_q;
  reg     [WBTS-1:0] trk_hold_q;  // a failed clean waits for its redirty pass
  reg     [WBTS-1:0] trk_rel_q;  // its pass has committed
  reg     [    31:0] trk_tag_q    [0:WBTS-1];
  reg     [     1:0] trk_port_q   [0:WBTS-1];
  reg     [     6:0] trk_token_q  [0:WBTS-1];
  reg                eo_busy_q;
  reg     [     5:0] eo_trk_q;
  reg     [     5:0] low_free;
  reg     [     5:0] high_free;

  always @(*) begin
    low_free  = 6'd0;
    high_free = 6'd0;
    for (i = WBTS - 1; i >= 0; i = i - 1) begin
      if (!trk_valid_q[i]) low_free = i[5:0];
    end
    for (i = 0; i < WBTS; i = i + 1) begin
      if (!trk_valid_q[i]) high_free = i[5:0];
    end
  end

  assign alloc_trk = low_free;

  wire                      eo_alloc = ent_valid && ent_errout;
  wire [               5:0] ent_trk_eff = ent_errout ? high_free : ent_trk;

  // B QUEUE
  wire                      bq_empty;
  wire                      bq_full;
  wire [               7:0] bq_head;
  wire [$clog2(WBTS+1)-1:0] bq_count;
  wire [               5:0] b_trk = (m_bid == BSLC_MID_ERROUT) ? eo_trk_q : m_bid[5:0];
  wire [               5:0] bh_trk = bq_head[7:2];
  wire [               1:0] bh_resp = bq_head[1:0];
  wire                      bh_ack = trk_around_q[bh_trk];
  wire                      bh_err = bh_resp[1];
  wire                      bh_eo = trk_errout_q[bh_trk];
  wire                      bh_keep = trk_keep_q[bh_trk];

  // RELEASE OF A FAILED CLEAN
  // A release waits for a cycle without a drop and holds the B queue in its
  // own cycle, so at most one tracker is freed per cycle and the credit pulse
  // counts every one.
  reg     [           5:0] rel_trk;
  always @(*) begin
    rel_trk = 6'd0;
    for (i = WBTS - 1; i >= 0; i = i - 1) begin
      if (trk_rel_q[i]) rel_trk = i[5:0];
    end
  end
  wire                      rel_go = |trk_rel_q && !drop_valid;
  wire                      drop_keep = drop_valid && trk_keep_q[drop_trk];

  wire                      bh_block = drop_valid || rel_go || (bh_ack && ack_busy);
  wire                      b_pop = !bq_empty && !bh_block;
  wire                      b_hold = b_pop && bh_err && bh_keep;

  bslc_fifo #(
      .WIDTH(8),
      .DEPTH(WBTS)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (m_bvalid),
      .push_data({b_trk, m_bresp}),
      .pop      (b_pop),
      .pop_data (bq_head),
      .empty    (bq_empty),
      .full     (bq_full),
      .count    (bq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_q  <= {WBTS{1'b0}};
      trk_around_q <= {WBTS{1'b0}};
      trk_errout_q <= {WBTS{1'b0}};
      trk_mnt_q    <= {WBTS{1'b0}};
      trk_keep_q   <= {WBTS{1'b0}};
      trk_hold_q   <= {WBTS{1'b0}};
      trk_rel_q    <= {WBTS{1'b0}};
      eo_busy_q    <= 1'b0;
      eo_trk_q     <= 6'd0;
      for (i = 0; i < WBTS; i = i + 1) begin
        trk_tag_q[i]   <= 32'd0;
        trk_port_q[i]  <= 2'd0;
        trk_token_q[i] <= 7'd0;
      end
    end else begin
      for (i = 0; i < WBTS; i = i + 1) begin
        if (alloc_valid && low_free == i[5:0]) begin
          trk_valid_q[i]  <= 1'b1;
          trk_around_q[i] <= alloc_around;
          trk_errout_q[i] <= 1'b0;
          trk_mnt_q[i]    <= alloc_mnt;
          trk_keep_q[i]   <= alloc_keep;
          trk_tag_q[i]    <= alloc_tag;
          trk_port_q[i]   <= alloc_port;
          trk_token_q[i]  <= alloc_token;
        end else if (eo_alloc && high_free == i[5:0]) begin
          trk_valid_q[i]  <= 1'b1;
          trk_around_q[i] <= 1'b0;
          trk_errout_q[i] <= 1'b1;
          trk_mnt_q[i]    <= 1'b0;
          trk_keep_q[i]   <= 1'b0;
          trk_tag_q[i]    <= ent_tag;
        end else if ((b_hold && bh_trk == i[5:0]) || (drop_keep && drop_trk == i[5:0])) begin
          trk_hold_q[i] <= 1'b1;
        end else if ((b_pop && bh_trk == i[5:0]) || (drop_valid && drop_trk == i[5:0]) ||
                     (rel_go && rel_trk == i[5:0])) begin
          trk_valid_q[i] <= 1'b0;
          trk_hold_q[i]  <= 1'b0;
          trk_rel_q[i]   <= 1'b0;
        end
        if (release_valid && release_trk == i[5:0]) begin
          trk_rel_q[i] <= 1'b1;
        end
      end
      if (eo_alloc) begin
        eo_busy_q <= 1'b1;
        eo_trk_q  <= high_free;
      end else if (b_pop && bh_eo) begin
        eo_busy_q <= 1'b0;
      end
    end
  end

  assign wbt_valid = trk_valid_q;
  genvar g;
  generate
    for (g = 0; g < WBTS; g = g + 1) begin : g_tag
      assign wbt_tag[32*g+:32] = trk_tag_q[g];
    end
  endgenerate
  assign eo_busy = eo_busy_q;

  // COMPLETION OUTPUTS
  reg credit_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_q <= 1'b0;
    else credit_q <= (b_pop && !bh_eo && !b_hold) || (drop_valid && !drop_keep) || rel_go;
  end

  assign credit       = credit_q;
  assign ack_valid    = b_pop && bh_ack;
  assign ack_port     = trk_port_q[bh_trk];
  assign ack_token    = trk_token_q[bh_trk];
  assign ack_resp     = bh_resp;
  assign b_wait       = !bq_empty && bh_block;
  // A failed write-around answers its requester on B and lost no cached data,
  // so its line is not poisoned.
  assign poison_valid = (drop_valid && !drop_keep) || (b_pop && bh_err && !bh_ack && !bh_keep);
  assign poison_tag   = drop_valid ? trk_tag_q[drop_trk] : trk_tag_q[bh_trk];
  assign ev_wb_err    = b_pop && bh_err && !bh_eo && !bh_ack;
  assign ev_fill_loss = b_pop && bh_err && bh_eo;

  // A failed clean is reported when it fails and counted as done when its
  // tracker is released.
  assign wbt_redirty = trk_hold_q & ~trk_rel_q;
  assign mnt_done    = (b_pop && trk_mnt_q[bh_trk] && !b_hold) || (rel_go && trk_mnt_q[rel_trk]);
  assign mnt_keep    = rel_go ? trk_keep_q[rel_trk] : bh_keep;
  assign mnt_tag     = rel_go ? trk_tag_q[rel_trk] : trk_tag_q[bh_trk];
  assign mnt_drop    = drop_valid && trk_mnt_q[drop_trk] && !drop_keep;

  // The error report crosses the block to the register file, so it leaves
  // from a flop.
  reg mnt_err_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mnt_err_q <= 1'b0;
    else mnt_err_q <= (b_pop && bh_err && trk_mnt_q[bh_trk]) || (drop_valid && trk_mnt_q[drop_trk]);
  end
  assign mnt_err = mnt_err_q;

  // LINE-DATA ENTRY STATE
  reg  [  ENTRIES-1:0] ent_busy_q;
  reg  [          4:0] ent_free_q;
  reg  [ENT_IDX_W-1:0] ent_pick;
  wire                 w_done;
  wire [ENT_IDX_W-1:0] w_done_ent;

  always @(*) begin
    ent_pick = {ENT_IDX_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!ent_busy_q[i]) ent_pick = i[ENT_IDX_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_busy_q <= {ENTRIES{1'b0}};
      ent_free_q <= ENTRIES[4:0];
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (ent_valid && ent_pick == i[ENT_IDX_W-1:0]) ent_busy_q[i] <= 1'b1;
        else if (w_done && w_done_ent == i[ENT_IDX_W-1:0]) ent_busy_q[i] <= 1'b0;
      end
      ent_free_q <= ent_free_q - {4'd0, ent_valid} + {4'd0, w_done};
    end
  end

  assign ent_free_count = ent_free_q;

  // LINE-DATA STORAGE
  reg w_rd_q1;
  reg w_rd_q2;
  reg [ENT_IDX_W-1:0] w_ent_q1;
  reg [ENT_IDX_W-1:0] w_ent_q2;
  wire wq_empty;
  wire wq_full;
  wire [ENT_IDX_W-1:0] wq_head;
  wire [$clog2(ENTRIES+1)-1:0] wq_count;
  wire [287:0] wb_beat0;
  wire [287:0] wb_beat1;
  wire wo_empty;
  wire wo_full;
  wire [576+ENT_IDX_W-1:0] wo_head;
  wire [1:0] wo_count;
  reg w_beat_q;
  wire w_fire = m_wvalid && m_wready;
  wire wo_pop = w_fire && w_beat_q;
  wire [2:0] wo_room = {1'b0, wo_count} - {2'b00, wo_pop} + {2'b00, w_rd_q1} + {2'b00, w_rd_q2};
  wire w_rd = !wq_empty && wo_room < 3'd2;

  bslc_ram_1r1w #(
      .WIDTH(288),
      .DEPTH(ENTRIES)
  ) u_wb_ram0 (
      .clk  (clk),
      .we   (ent_valid),
      .waddr(ent_pick),
      .wdata({ent_mask[31:0], ent_data[255:0]}),
      .re   (w_rd),
      .raddr(wq_head),
      .rdata(wb_beat0)
  );

  bslc_ram_1r1w #(
      .WIDTH(288),
      .DEPTH(ENTRIES)
  ) u_wb_ram1 (
      .clk  (clk),
      .we   (ent_valid),
      .waddr(ent_pick),
      .wdata({ent_mask[63:32], ent_data[511:256]}),
      .re   (w_rd),
      .raddr(wq_head),
      .rdata(wb_beat1)
  );

  // SEND QUEUES
  wire                      awq_empty;
  wire                      awq_full;
  wire [               6:0] awq_head;
  wire [$clog2(WBTS+1)-1:0] awq_count;
  reg                       aw_valid_q;
  reg  [               7:0] aw_id_q;
  reg  [              31:0] aw_tag_q;
  wire                      aw_load = (!aw_valid_q || m_awready) && !awq_empty;

  bslc_fifo #(
      .WIDTH(7),
      .DEPTH(WBTS)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ent_valid),
      .push_data({ent_errout, ent_trk_eff}),
      .pop      (aw_load),
      .pop_data (awq_head),
      .empty    (awq_empty),
      .full     (awq_full),
      .count    (awq_count)
  );

  bslc_fifo #(
      .WIDTH(ENT_IDX_W),
      .DEPTH(ENTRIES)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ent_valid),
      .push_data(ent_pick),
      .pop      (w_rd),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .full     (wq_full),
      .count    (wq_count)
  );

  // WRITE ADDRESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_id_q    <= 8'd0;
      aw_tag_q   <= 32'd0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_id_q    <= awq_head[6] ? BSLC_MID_ERROUT : {2'b00, awq_head[5:0]};
      aw_tag_q   <= trk_tag_q[awq_head[5:0]];
    end else if (m_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  wire [33:0] aw_line;

  bslc_sdat_pa #(
      .SLICE(SLICE)
  ) u_aw_pa (
      .tag (aw_tag_q),
      .addr(m_awaddr),
      .line(aw_line)
  );

  assign m_awvalid = aw_valid_q;
  assign m_awid    = aw_id_q;

  // WRITE DATA
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_rd_q1  <= 1'b0;
      w_rd_q2  <= 1'b0;
      w_ent_q1 <= {ENT_IDX_W{1'b0}};
      w_ent_q2 <= {ENT_IDX_W{1'b0}};
      w_beat_q <= 1'b0;
    end else begin
      w_rd_q1  <= w_rd;
      w_rd_q2  <= w_rd_q1;
      w_ent_q1 <= wq_head;
      w_ent_q2 <= w_ent_q1;
      if (w_fire) w_beat_q <= !w_beat_q;
    end
  end

  bslc_fifo #(
      .WIDTH(576 + ENT_IDX_W),
      .DEPTH(2)
  ) u_wout_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (w_rd_q2),
      .push_data({w_ent_q2, wb_beat1, wb_beat0}),
      .pop      (wo_pop),
      .pop_data (wo_head),
      .empty    (wo_empty),
      .full     (wo_full),
      .count    (wo_count)
  );

  assign m_wvalid   = !wo_empty;
  assign m_wdata    = w_beat_q ? wo_head[543:288] : wo_head[255:0];
  assign m_wstrb    = w_beat_q ? wo_head[575:544] : wo_head[287:256];
  assign m_wlast    = w_beat_q;
  assign w_done     = wo_pop;
  assign w_done_ent = wo_head[576+:ENT_IDX_W];

  // verilator lint_off UNUSEDSIGNAL
  wire unused_ok = &{1'b0, bq_full, bq_count, wq_full, wq_count, wo_full, awq_full, awq_count,
                     aw_line};
  // verilator lint_on UNUSEDSIGNAL

endmodule
