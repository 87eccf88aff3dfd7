// Per-slice virtual output queues toward the crossbar.
module bslc_port_voq (
    input clk,
    input rst_n,

    // read line requests
    input         split_line_valid,
    input  [ 1:0] split_line_slice,
    input  [47:0] split_line_req,
    output        voq_rd_take,

    // write line requests, data two cycles after the take
    input          wbuf_wl_valid,
    input  [  1:0] wbuf_wl_slice,
    input  [ 47:0] wbuf_wl_req,
    output         voq_wr_take,
    input  [511:0] wbuf_wl_data,
    input  [ 63:0] wbuf_wl_mask,

    // crossbar side
    output [   3:0] port_voq_valid,
    output [ 191:0] port_voq_req,
    output [2047:0] port_voq_wdata,
    output [ 255:0] port_voq_wmask,
    input  [   3:0] xbar_voq_ready
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_port_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DATA_W = BSLC_LINE_W + BSLC_LINE_MASK_W;
  localparam REQ_CNT_W = $clog2(PORT_VOQ_DEPTH + 1);
  localparam DATA_CNT_W = $clog2(PORT_VOQ_DATA_DEP + 1);
  localparam [DATA_CNT_W:0] DATA_LIMIT = PORT_VOQ_DATA_DEP;

  // DATA IN FLIGHT FROM THE WRITE BUFFER
  reg                   wd1_valid_q;
  reg  [           1:0] wd1_slice_q;
  reg                   wd2_valid_q;
  reg  [           1:0] wd2_slice_q;

  wire [           3:0] req_full;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ REQ_CNT_W-1:0] req_count   [0:3];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_CNT_W-1:0] data_count  [0:3];
  wire [           3:0] data_credit;

  genvar s;
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_credit
      wire [DATA_CNT_W:0] data_committed = {1'b0, data_count[s]} +
          {{DATA_CNT_W{1'b0}}, wd1_valid_q && (wd1_slice_q == s)} +
          {{DATA_CNT_W{1'b0}}, wd2_valid_q && (wd2_slice_q == s)};
      assign data_credit[s] = data_committed < DATA_LIMIT;
    end
  endgenerate

  // LAUNCH
  // A read and a write for different slices launch together. For one slice
  // they take turns.
  reg  voq_prio_wr_q;
  wire rd_ok = split_line_valid && !req_full[split_line_slice];
  wire wr_ok = wbuf_wl_valid && !req_full[wbuf_wl_slice] && data_credit[wbuf_wl_slice];
  wire same_slice = rd_ok && wr_ok && (split_line_slice == wbuf_wl_slice);
  wire rd_take = rd_ok && !(same_slice && voq_prio_wr_q);
  wire wr_take = wr_ok && !(same_slice && !voq_prio_wr_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_prio_wr_q <= 1'b0;
      wd1_valid_q   <= 1'b0;
      wd2_valid_q   <= 1'b0;
    end else begin
      if (same_slice) begin
        voq_prio_wr_q <= !voq_prio_wr_q;
      end
      wd1_valid_q <= wr_take;
      wd2_valid_q <= wd1_valid_q;
    end
  end

  always @(posedge clk) begin
    wd1_slice_q <= wbuf_wl_slice;
    wd2_slice_q <= wd1_slice_q;
  end

  // QUEUES
  generate
    for (s = 0; s < 4; s = s + 1) begin : g_slice
      wire                  rd_here = rd_take && (split_line_slice == s);
      wire                  wr_here = wr_take && (wbuf_wl_slice == s);
      wire [BSLC_REQ_W-1:0] req_in = rd_here ? split_line_req : wbuf_wl_req;
      wire [BSLC_REQ_W-1:0] req_head;
      wire                  req_empty;
      wire [    DATA_W-1:0] data_head;
      wire                  data_empty;
      /* verilator lint_off UNUSEDSIGNAL */
      wire                  data_full;  // credited
      /* verilator lint_on UNUSEDSIGNAL */
      wire                  head_write = req_head[BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] == BSLC_OP_WRITE;
      wire                  head_valid = !req_empty && (!head_write || !data_empty);
      wire                  head_take = head_valid && xbar_voq_ready[s];

      bslc_fifo #(
          .WIDTH(BSLC_REQ_W),
          .DEPTH(PORT_VOQ_DEPTH)
      ) u_req (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (rd_here || wr_here),
          .push_data(req_in),
          .pop      (head_take),
          .pop_data (req_head),
          .empty    (req_empty),
          .full     (req_full[s]),
          .count    (req_count[s])
      );

      bslc_fifo #(
          .WIDTH(DATA_W),
          .DEPTH(PORT_VOQ_DATA_DEP)
      ) u_data (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (wd2_valid_q && (wd2_slice_q == s)),
          .push_data({wbuf_wl_mask, wbuf_wl_data}),
          .pop      (head_take && head_write),
          .pop_data (data_head),
          .empty    (data_empty),
          .full     (data_full),
          .count    (data_count[s])
      );

      assign port_voq_valid[s] = head_valid;
      assign port_voq_req[s*BSLC_REQ_W+:BSLC_REQ_W] = req_head;
      assign port_voq_wdata[s*BSLC_LINE_W+:BSLC_LINE_W] = data_head[BSLC_LINE_W-1:0];
      assign port_voq_wmask[s*BSLC_LINE_MASK_W+:BSLC_LINE_MASK_W] = data_head[DATA_W-1:BSLC_LINE_W];
    end
  endgenerate

  assign voq_rd_take = rd_take;
  assign voq_wr_take = wr_take;

endmodule
