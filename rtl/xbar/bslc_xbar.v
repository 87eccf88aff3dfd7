// Four-by-four line crossbar between the port queues and the slices.
module bslc_xbar (
    clk,
    rst_n,
    port_voq_valid,
    port_voq_req,
    port_voq_wdata,
    port_voq_wmask,
    xbar_voq_ready,
    port_rsp_busy,
    xbar_rsp_valid,
    xbar_rsp_meta,
    xbar_rsp_data,
    xbar_ack_valid,
    xbar_ack_meta,
    xsl_req_valid,
    xsl_req,
    xsl_wdata,
    xsl_wmask,
    sl_req_credit,
    sl_wd_credit,
    sl_rsp_valid,
    sl_rsp_meta,
    sl_rsp_data,
    sl_rsp_ready,
    sl_ack_valid,
    sl_ack_meta,
    cfg_part_weight
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WEIGHT_W = 8;
  localparam PS = BSLC_NUM_PORTS * BSLC_NUM_SLICES;  // port-slice pairs, index p*4+s

  input clk;
  input rst_n;

  // ports
  input [PS-1:0] port_voq_valid;
  input [PS*BSLC_REQ_W-1:0] port_voq_req;
  input [PS*BSLC_LINE_W-1:0] port_voq_wdata;
  input [PS*BSLC_LINE_MASK_W-1:0] port_voq_wmask;
  output [PS-1:0] xbar_voq_ready;
  input [BSLC_NUM_PORTS-1:0] port_rsp_busy;
  output [BSLC_NUM_PORTS-1:0] xbar_rsp_valid;
  output [BSLC_NUM_PORTS*BSLC_RSP_W-1:0] xbar_rsp_meta;
  output [BSLC_NUM_PORTS*BSLC_LINE_W-1:0] xbar_rsp_data;
  output [PS-1:0] xbar_ack_valid;
  output [PS*BSLC_ACK_W-1:0] xbar_ack_meta;

  // slices
  output [BSLC_NUM_SLICES-1:0] xsl_req_valid;
  output [BSLC_NUM_SLICES*BSLC_REQ_W-1:0] xsl_req;
  output [BSLC_NUM_SLICES*BSLC_LINE_W-1:0] xsl_wdata;
  output [BSLC_NUM_SLICES*BSLC_LINE_MASK_W-1:0] xsl_wmask;
  input [BSLC_NUM_SLICES-1:0] sl_req_credit;
  input [BSLC_NUM_SLICES-1:0] sl_wd_credit;
  input [BSLC_NUM_SLICES-1:0] sl_rsp_valid;
  input [BSLC_NUM_SLICES*BSLC_RSP_W-1:0] sl_rsp_meta;
  input [BSLC_NUM_SLICES*BSLC_LINE_W-1:0] sl_rsp_data;
  output [BSLC_NUM_SLICES-1:0] sl_rsp_ready;
  input [BSLC_NUM_SLICES-1:0] sl_ack_valid;
  input [BSLC_NUM_SLICES*BSLC_ACK_W-1:0] sl_ack_meta;

  input [BSLC_PARTS*WEIGHT_W-1:0] cfg_part_weight;

  genvar p;
  genvar s;

  // REQUEST NETWORK
  generate
    for (s = 0; s < BSLC_NUM_SLICES; s = s + 1) begin : g_req
      wire [                 BSLC_NUM_PORTS-1:0] xbar_voq_valid;
      wire [                 BSLC_NUM_PORTS-1:0] xbar_voq_grant;
      wire [      BSLC_NUM_PORTS*BSLC_REQ_W-1:0] xbar_voq_req;
      wire [     BSLC_NUM_PORTS*BSLC_LINE_W-1:0] xbar_voq_wdata;
      wire [BSLC_NUM_PORTS*BSLC_LINE_MASK_W-1:0] xbar_voq_wmask;

      for (p = 0; p < BSLC_NUM_PORTS; p = p + 1) begin : g_port
        assign xbar_voq_valid[p] = port_voq_valid[p*BSLC_NUM_SLICES+s];
        assign xbar_voq_req[p*BSLC_REQ_W+:BSLC_REQ_W] =
            port_voq_req[(p*BSLC_NUM_SLICES+s)*BSLC_REQ_W+:BSLC_REQ_W];
        assign xbar_voq_wdata[p*BSLC_LINE_W+:BSLC_LINE_W] =
            port_voq_wdata[(p*BSLC_NUM_SLICES+s)*BSLC_LINE_W+:BSLC_LINE_W];
        assign xbar_voq_wmask[p*BSLC_LINE_MASK_W+:BSLC_LINE_MASK_W] =
            port_voq_wmask[(p*BSLC_NUM_SLICES+s)*BSLC_LINE_MASK_W+:BSLC_LINE_MASK_W];
        assign xbar_voq_ready[p*BSLC_NUM_SLICES+s] = xbar_voq_grant[p];
      end

      bslc_xbar_sarb u_sarb (
          .clk            (clk),
          .rst_n          (rst_n),
          .voq_valid      (xbar_voq_valid),
          .voq_req        (xbar_voq_req),
          .voq_wdata      (xbar_voq_wdata),
          .voq_wmask      (xbar_voq_wmask),
          .voq_ready      (xbar_voq_grant),
          .xsl_req_valid  (xsl_req_valid[s]),
          .xsl_req        (xsl_req[s*BSLC_REQ_W+:BSLC_REQ_W]),
          .xsl_wdata      (xsl_wdata[s*BSLC_LINE_W+:BSLC_LINE_W]),
          .xsl_wmask      (xsl_wmask[s*BSLC_LINE_MASK_W+:BSLC_LINE_MASK_W]),
          .sl_req_credit  (sl_req_credit[s]),
          .sl_wd_credit   (sl_wd_credit[s]),
          .cfg_part_weight(cfg_part_weight)
      );
    end
  endgenerate

  // RESPONSE NETWORK
  wire [PS-1:0] xbar_rsp_grant;  // index p*4+s

  generate
    for (p = 0; p < BSLC_NUM_PORTS; p = p + 1) begin : g_rsp
      bslc_xbar_parb #(
          .PORT(p)
      ) u_parb (
          .clk           (clk),
          .rst_n         (rst_n),
          .sl_rsp_valid  (sl_rsp_valid),
          .sl_rsp_meta   (sl_rsp_meta),
          .sl_rsp_data   (sl_rsp_data),
          .port_grant    (xbar_rsp_grant[p*BSLC_NUM_SLICES+:BSLC_NUM_SLICES]),
          .port_rsp_busy (port_rsp_busy[p]),
          .xbar_rsp_valid(xbar_rsp_valid[p]),
          .xbar_rsp_meta (xbar_rsp_meta[p*BSLC_RSP_W+:BSLC_RSP_W]),
          .xbar_rsp_data (xbar_rsp_data[p*BSLC_LINE_W+:BSLC_LINE_W])
      );
    end

    for (s = 0; s < BSLC_NUM_SLICES; s = s + 1) begin : g_rsp_ready
      assign sl_rsp_ready[s] = xbar_rsp_grant[0*BSLC_NUM_SLICES+s] |
          xbar_rsp_grant[1*BSLC_NUM_SLICES+s] |
          xbar_rsp_grant[2*BSLC_NUM_SLICES+s] |
          xbar_rsp_grant[3*BSLC_NUM_SLICES+s];
    end
  endgenerate

  // WRITE ACKNOWLEDGES
  reg [BSLC_NUM_SLICES-1:0] xbar_ack_valid_q;
  reg [BSLC_NUM_SLICES*BSLC_ACK_W-1:0] xbar_ack_meta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_ack_valid_q <= {BSLC_NUM_SLICES{1'b0}};
    end else begin
      xbar_ack_valid_q <= sl_ack_valid;
    end
  end

  always @(posedge clk) begin
    xbar_ack_meta_q <= sl_ack_meta;
  end

  generate
    for (p = 0; p < BSLC_NUM_PORTS; p = p + 1) begin : g_ack_port
      for (s = 0; s < BSLC_NUM_SLICES; s = s + 1) begin : g_ack_slice
        assign xbar_ack_valid[p*BSLC_NUM_SLICES+s] = xbar_ack_valid_q[s] &&
            (xbar_ack_meta_q[s*BSLC_ACK_W+BSLC_ACK_PORT_LSB+:BSLC_PORT_W] == p);
        assign xbar_ack_meta[(p*BSLC_NUM_SLICES+s)*BSLC_ACK_W+:BSLC_ACK_W] =
            xbar_ack_meta_q[s*BSLC_ACK_W+:BSLC_ACK_W];
      end
    end
  endgenerate

endmodule
