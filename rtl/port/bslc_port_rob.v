// Port reorder buffer: line writes, slot ring, beat reads and R output queue.
module bslc_port_rob (
    input clk,
    input rst_n,

    // slice responses through the crossbar
    input          xbar_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  [ 10:0] xbar_rsp_meta,   // the port field was used for steering
    /* verilator lint_on UNUSEDSIGNAL */
    input  [511:0] xbar_rsp_data,
    output         port_rsp_busy,

    // slot reservation
    input        split_rob_rsv,
    input  [7:0] split_rsv_lines,
    output [7:0] rob_free_lines,
    output [6:0] rob_alloc_slot,

    // fill state
    output         rob_lfill_valid,
    output [  6:0] rob_lfill_slot,
    output [127:0] rob_filled,

    // beat issue
    output        rob_iss_credit,
    input         rdc_iss_valid,
    input         rdc_iss_pass,
    input  [ 6:0] rdc_iss_slot,
    input         rdc_iss_col,
    input  [ 7:0] rdc_iss_id,
    input         rdc_iss_last,
    input  [31:0] rdc_iss_lanes,
    input         rdc_iss_drain,

    // pass-through beats read from their own buffer
    input [257:0] ptb_rdata,

    // upstream R
    output [  7:0] s_axi_rid,
    output [255:0] s_axi_rdata,
    output [  1:0] s_axi_rresp,
    output         s_axi_rlast,
    output         s_axi_rvalid,
    input          s_axi_rready
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_axi.vh"
  `include "bslc_req.vh"
  `include "bslc_port_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROUT_W = 8 + 2 + 1 + BSLC_BEAT_W;
  localparam ROUT_CNT_W = $clog2(PORT_ROUT_DEPTH + 1);
  localparam [ROUT_CNT_W:0] ROUT_LIMIT = PORT_ROUT_DEPTH;

  integer i;

  // SLOT RING
  // Slots are handed out in acceptance order and come back in the same
  // order, so a transaction always owns a contiguous run of slots.
  reg [PORT_SLOT_CNT_W-1:0] rob_alloc_q;
  reg [PORT_SLOT_CNT_W-1:0] rob_free_q;
  reg [BSLC_ROB_LINES-1:0] rob_drained_q;
  reg [BSLC_ROB_LINES-1:0] rob_filled_q;

  wire [PORT_SLOT_CNT_W-1:0] rob_used = rob_alloc_q - rob_free_q;
  wire [PORT_SLOT_CNT_W-1:0] rob_free_count = 8'd128 - rob_used;
  wire [6:0] rob_free_slot = rob_free_q[6:0];
  wire rob_reclaim = (rob_used != 8'd0) && rob_drained_q[rob_free_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_alloc_q <= {PORT_SLOT_CNT_W{1'b0}};
      rob_free_q  <= {PORT_SLOT_CNT_W{1'b0}};
    end else begin
      if (split_rob_rsv) begin
        rob_alloc_q <= rob_alloc_q + split_rsv_lines;
      end
      if (rob_reclaim) begin
        rob_free_q <= rob_free_q + 8'd1;
      end
    end
  end

  // RESPONSE REGISTER
  // A slice response is registered at the port boundary before it writes the
  // ROB and wakes the read control. This keeps the slice response FIFO and
  // the crossbar arbiter out of the read-control paths, for one cycle of hit
  // latency.
  reg         rsp_valid_q;
  reg [  1:0] rsp_resp_q;
  reg [  6:0] rsp_slot_q;
  reg [511:0] rsp_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else rsp_valid_q <= xbar_rsp_valid;
  end

  always @(posedge clk) begin
    if (xbar_rsp_valid) begin
      rsp_resp_q <= xbar_rsp_meta[BSLC_RSP_RESP_LSB+:BSLC_AXI_RESP_W];
      rsp_slot_q <= xbar_rsp_meta[BSLC_RSP_TOKEN_LSB+:BSLC_TOKEN_W];
      rsp_data_q <= xbar_rsp_data;
    end
  end

  // WRITE PORT
  // Slice responses own the write port, so the crossbar is never held off.
  // An EXOKAY never reaches the master, because exclusives are served as
  // normal accesses.
  wire [1:0] xbar_resp = (rsp_resp_q == BSLC_RESP_EXOKAY) ? BSLC_RESP_OKAY : rsp_resp_q;
  wire [6:0] xbar_slot = rsp_slot_q;

  wire rob_we = rsp_valid_q;
  wire [6:0] rob_waddr = xbar_slot;
  wire [PORT_ROB_COL_W-1:0] rob_wdata0 = {xbar_resp, rsp_data_q[255:0]};
  wire [PORT_ROB_COL_W-1:0] rob_wdata1 = {xbar_resp, rsp_data_q[511:256]};

  // READ PORT
  wire rob_re0 = rdc_iss_valid && !rdc_iss_pass && !rdc_iss_col;
  wire rob_re1 = rdc_iss_valid && !rdc_iss_pass && rdc_iss_col;
  wire [PORT_ROB_COL_W-1:0] rob_rdata0;
  wire [PORT_ROB_COL_W-1:0] rob_rdata1;

  bslc_ram_1r1w #(
      .WIDTH(PORT_ROB_COL_W),
      .DEPTH(BSLC_ROB_LINES)
  ) u_rob_col0 (
      .clk  (clk),
      .we   (rob_we),
      .waddr(rob_waddr),
      .wdata(rob_wdata0),
      .re   (rob_re0),
      .raddr(rdc_iss_slot),
      .rdata(rob_rdata0)
  );

  bslc_ram_1r1w #(
      .WIDTH(PORT_ROB_COL_W),
      .DEPTH(BSLC_ROB_LINES)
  ) u_rob_col1 (
      .clk  (clk),
      .we   (rob_we),
      .waddr(rob_waddr),
      .wdata(rob_wdata1),
      .re   (rob_re1),
      .raddr(rdc_iss_slot),
      .rdata(rob_rdata1)
  );

  // FILL AND DRAIN STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_filled_q  <= {BSLC_ROB_LINES{1'b0}};
      rob_drained_q <= {BSLC_ROB_LINES{1'b0}};
    end else begin
      for (i = 0; i < BSLC_ROB_LINES; i = i + 1) begin
        if (rob_reclaim && (rob_free_slot == i[6:0])) begin
          rob_filled_q[i]  <= 1'b0;
          rob_drained_q[i] <= 1'b0;
        end else begin
          if (rob_we && (rob_waddr == i[6:0])) begin
            rob_filled_q[i] <= 1'b1;
          end
          if (rdc_iss_valid && !rdc_iss_pass && rdc_iss_drain && (rdc_iss_slot == i[6:0])) begin
            rob_drained_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // BEAT PIPELINE
  reg        rd_s1_valid_q;
  reg        rd_s1_pass_q;
  reg        rd_s1_col_q;
  reg [ 7:0] rd_s1_id_q;
  reg        rd_s1_last_q;
  reg [31:0] rd_s1_lanes_q;
  reg        rd_s2_valid_q;
  reg        rd_s2_pass_q;
  reg        rd_s2_col_q;
  reg [ 7:0] rd_s2_id_q;
  reg        rd_s2_last_q;
  reg [31:0] rd_s2_lanes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1_valid_q <= 1'b0;
      rd_s2_valid_q <= 1'b0;
    end else begin
      rd_s1_valid_q <= rdc_iss_valid;
      rd_s2_valid_q <= rd_s1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (rdc_iss_valid) begin
      rd_s1_pass_q  <= rdc_iss_pass;
      rd_s1_col_q   <= rdc_iss_col;
      rd_s1_id_q    <= rdc_iss_id;
      rd_s1_last_q  <= rdc_iss_last;
      rd_s1_lanes_q <= rdc_iss_lanes;
    end
    if (rd_s1_valid_q) begin
      rd_s2_pass_q  <= rd_s1_pass_q;
      rd_s2_col_q   <= rd_s1_col_q;
      rd_s2_id_q    <= rd_s1_id_q;
      rd_s2_last_q  <= rd_s1_last_q;
      rd_s2_lanes_q <= rd_s1_lanes_q;
    end
  end

  // lanes outside the beat are driven to zero
  reg  [PORT_ROB_COL_W-1:0] rd_s2_word;
  reg  [   BSLC_BEAT_W-1:0] rd_s2_data;

  always @(*) begin
    if (rd_s2_pass_q) begin
      rd_s2_word = ptb_rdata;
    end else begin
      rd_s2_word = rd_s2_col_q ? rob_rdata1 : rob_rdata0;
    end
    for (i = 0; i < BSLC_BEAT_BYTES; i = i + 1) begin
      rd_s2_data[8*i+:8] = rd_s2_lanes_q[i] ? rd_s2_word[8*i+:8] : 8'd0;
    end
  end

  // R OUTPUT QUEUE
  wire [    ROUT_W-1:0] rout_in = {rd_s2_id_q, rd_s2_word[257:256], rd_s2_last_q, rd_s2_data};
  wire [    ROUT_W-1:0] rout_out;
  wire                  rout_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  rout_full;  // credited
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROUT_CNT_W-1:0] rout_count;
  wire                  rout_pop = s_axi_rready && !rout_empty;

  bslc_fifo #(
      .WIDTH(ROUT_W),
      .DEPTH(PORT_ROUT_DEPTH)
  ) u_rout (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rd_s2_valid_q),
      .push_data(rout_in),
      .pop      (rout_pop),
      .pop_data (rout_out),
      .empty    (rout_empty),
      .full     (rout_full),
      .count    (rout_count)
  );

  wire [ROUT_CNT_W:0] rout_committed = {1'b0, rout_count} + {{ROUT_CNT_W{1'b0}}, rd_s1_valid_q} +
      {{ROUT_CNT_W{1'b0}}, rd_s2_valid_q};

  // OUTPUTS
  assign port_rsp_busy   = 1'b0;
  assign rob_free_lines  = rob_free_count;
  assign rob_alloc_slot  = rob_alloc_q[6:0];
  assign rob_lfill_valid = rob_we;
  assign rob_lfill_slot  = xbar_slot;
  assign rob_filled      = rob_filled_q;
  assign rob_iss_credit  = rout_committed < ROUT_LIMIT;
  assign s_axi_rid       = rout_out[ROUT_W-1-:8];
  assign s_axi_rresp     = rout_out[BSLC_BEAT_W+1+:2];
  assign s_axi_rlast     = rout_out[BSLC_BEAT_W];
  assign s_axi_rdata     = rout_out[BSLC_BEAT_W-1:0];
  assign s_axi_rvalid    = !rout_empty;

endmodule
