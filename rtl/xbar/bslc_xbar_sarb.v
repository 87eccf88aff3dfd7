// Request arbiter of one slice, weighted by partition and sent on credits.
module bslc_xbar_sarb (
    clk,
    rst_n,
    voq_valid,
    voq_req,
    voq_wdata,
    voq_wmask,
    voq_ready,
    xsl_req_valid,
    xsl_req,
    xsl_wdata,
    xsl_wmask,
    sl_req_credit,
    sl_wd_credit,
    cfg_part_weight
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WEIGHT_W = 8;
  localparam REQ_CREDIT_W = $clog2(BSLC_SLICE_REQ_DEPTH + 1);
  localparam WD_CREDIT_W = $clog2(BSLC_SLICE_WD_LINES + 1);
  localparam [REQ_CREDIT_W-1:0] REQ_CREDIT_INIT = BSLC_SLICE_REQ_DEPTH;
  localparam [WD_CREDIT_W-1:0] WD_CREDIT_INIT = BSLC_SLICE_WD_LINES;

  input clk;
  input rst_n;

  // port VOQ heads for this slice
  input [BSLC_NUM_PORTS-1:0] voq_valid;
  input [BSLC_NUM_PORTS*BSLC_REQ_W-1:0] voq_req;
  input [BSLC_NUM_PORTS*BSLC_LINE_W-1:0] voq_wdata;
  input [BSLC_NUM_PORTS*BSLC_LINE_MASK_W-1:0] voq_wmask;
  output [BSLC_NUM_PORTS-1:0] voq_ready;

  // slice request channel
  output xsl_req_valid;
  output [BSLC_REQ_W-1:0] xsl_req;
  output [BSLC_LINE_W-1:0] xsl_wdata;
  output [BSLC_LINE_MASK_W-1:0] xsl_wmask;
  input sl_req_credit;
  input sl_wd_credit;

  input [BSLC_PARTS*WEIGHT_W-1:0] cfg_part_weight;


  // CREDIT COUNTERS
  reg [REQ_CREDIT_W-1:0] xbar_req_credit_q;
  reg [WD_CREDIT_W-1:0] xbar_wd_credit_q;
  wire xbar_req_credit_ok = (xbar_req_credit_q != {REQ_CREDIT_W{1'b0}});
  wire xbar_wd_credit_ok = (xbar_wd_credit_q != {WD_CREDIT_W{1'b0}});

  // DEFICIT COUNTERS
  reg [WEIGHT_W-1:0] xbar_deficit_q[0:BSLC_PARTS-1];
  reg [WEIGHT_W-1:0] xbar_weight[0:BSLC_PARTS-1];
  reg [BSLC_PARTS-1:0] xbar_deficit_nz;

  // A programmed weight of 0 is used as 1, so every partition gets a share of
  // each round and none can starve.
  always @(*) begin : b_weight
    integer i;
    for (i = 0; i < BSLC_PARTS; i = i + 1) begin
      xbar_weight[i] = cfg_part_weight[i*WEIGHT_W+:WEIGHT_W];
      if (xbar_weight[i] == {WEIGHT_W{1'b0}}) begin
        xbar_weight[i] = {{(WEIGHT_W - 1) {1'b0}}, 1'b1};
      end
      xbar_deficit_nz[i] = (xbar_deficit_q[i] != {WEIGHT_W{1'b0}});
    end
  end

  // CANDIDATES
  reg [BSLC_NUM_PORTS-1:0] xbar_is_write;
  reg [BSLC_NUM_PORTS-1:0] xbar_cand;
  reg [BSLC_NUM_PORTS-1:0] xbar_eligible;
  reg [BSLC_NUM_PORTS*BSLC_PART_W-1:0] xbar_cand_part;

  always @(*) begin : b_cand
    integer i;
    for (i = 0; i < BSLC_NUM_PORTS; i = i + 1) begin
      xbar_cand_part[i*BSLC_PART_W+:BSLC_PART_W] = voq_req[i*BSLC_REQ_W+BSLC_REQ_PART_LSB+:BSLC_PART_W];
      xbar_is_write[i] = (voq_req[i*BSLC_REQ_W+BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] == BSLC_OP_WRITE);
      xbar_cand[i] = voq_valid[i] && xbar_req_credit_ok && (!xbar_is_write[i] || xbar_wd_credit_ok);
      xbar_eligible[i] = xbar_cand[i] && xbar_deficit_nz[xbar_cand_part[i*BSLC_PART_W+:BSLC_PART_W]];
    end
  end

  // A round ends when no candidate has deficit left. That cycle reloads every
  // partition and still grants, so the arbiter never idles with work queued.
  wire xbar_any_eligible = |xbar_eligible;
  wire xbar_reload = |xbar_cand && !xbar_any_eligible;
  wire [BSLC_NUM_PORTS-1:0] xbar_arb_req = xbar_any_eligible ? xbar_eligible : xbar_cand;
  wire [BSLC_NUM_PORTS-1:0] xbar_grant;

  bslc_rr_arb #(
      .N(BSLC_NUM_PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (xbar_arb_req),
      .advance(1'b1),
      .grant  (xbar_grant)
  );

  // GRANTED REQUEST
  wire                        xbar_granted = |xbar_grant;
  reg  [     BSLC_PART_W-1:0] xbar_grant_part;
  reg                         xbar_grant_write;
  reg  [      BSLC_REQ_W-1:0] xbar_grant_req;
  reg  [     BSLC_LINE_W-1:0] xbar_grant_wdata;
  reg  [BSLC_LINE_MASK_W-1:0] xbar_grant_wmask;

  always @(*) begin : b_grant_mux
    integer i;
    xbar_grant_part  = {BSLC_PART_W{1'b0}};
    xbar_grant_write = 1'b0;
    xbar_grant_req   = {BSLC_REQ_W{1'b0}};
    xbar_grant_wdata = {BSLC_LINE_W{1'b0}};
    xbar_grant_wmask = {BSLC_LINE_MASK_W{1'b0}};
    for (i = 0; i < BSLC_NUM_PORTS; i = i + 1) begin
      xbar_grant_part  = xbar_grant_part | ({BSLC_PART_W{xbar_grant[i]}} & xbar_cand_part[i*BSLC_PART_W+:BSLC_PART_W]);
      xbar_grant_write = xbar_grant_write | (xbar_grant[i] & xbar_is_write[i]);
      xbar_grant_req   = xbar_grant_req | ({BSLC_REQ_W{xbar_grant[i]}} & voq_req[i*BSLC_REQ_W+:BSLC_REQ_W]);
      xbar_grant_wdata = xbar_grant_wdata | ({BSLC_LINE_W{xbar_grant[i]}} & voq_wdata[i*BSLC_LINE_W+:BSLC_LINE_W]);
      xbar_grant_wmask = xbar_grant_wmask |
          ({BSLC_LINE_MASK_W{xbar_grant[i]}} & voq_wmask[i*BSLC_LINE_MASK_W+:BSLC_LINE_MASK_W]);
    end
  end

  // DEFICIT UPDATE
  always @(posedge clk or negedge rst_n) begin : b_deficit
    integer i;
    if (!rst_n) begin
      for (i = 0; i < BSLC_PARTS; i = i + 1) begin
        xbar_deficit_q[i] <= {WEIGHT_W{1'b0}};
      end
    end else if (xbar_reload) begin
      for (i = 0; i < BSLC_PARTS; i = i + 1) begin
        if (xbar_grant_part == i[BSLC_PART_W-1:0]) begin
          xbar_deficit_q[i] <= xbar_weight[i] - 1'b1;
        end else begin
          xbar_deficit_q[i] <= xbar_weight[i];
        end
      end
    end else if (xbar_granted) begin
      for (i = 0; i < BSLC_PARTS; i = i + 1) begin
        if (xbar_grant_part == i[BSLC_PART_W-1:0]) begin
          xbar_deficit_q[i] <= xbar_deficit_q[i] - 1'b1;
        end
      end
    end
  end

  // CREDIT UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_req_credit_q <= REQ_CREDIT_INIT;
      xbar_wd_credit_q  <= WD_CREDIT_INIT;
    end else begin
      if (xbar_granted && !sl_req_credit) begin
        xbar_req_credit_q <= xbar_req_credit_q - 1'b1;
      end else if (!xbar_granted && sl_req_credit) begin
        xbar_req_credit_q <= xbar_req_credit_q + 1'b1;
      end
      if (xbar_granted && xbar_grant_write && !sl_wd_credit) begin
        xbar_wd_credit_q <= xbar_wd_credit_q - 1'b1;
      end else if (!(xbar_granted && xbar_grant_write) && sl_wd_credit) begin
        xbar_wd_credit_q <= xbar_wd_credit_q + 1'b1;
      end
    end
  end

  // OUTPUT REGISTER
  reg                        xsl_req_valid_q;
  reg [      BSLC_REQ_W-1:0] xsl_req_q;
  reg [     BSLC_LINE_W-1:0] xsl_wdata_q;
  reg [BSLC_LINE_MASK_W-1:0] xsl_wmask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xsl_req_valid_q <= 1'b0;
    end else begin
      xsl_req_valid_q <= xbar_granted;
    end
  end

  always @(posedge clk) begin
    if (xbar_granted) begin
      xsl_req_q   <= xbar_grant_req;
      xsl_wdata_q <= xbar_grant_wdata;
      xsl_wmask_q <= xbar_grant_wmask;
    end
  end

  assign voq_ready     = xbar_grant;
  assign xsl_req_valid = xsl_req_valid_q;
  assign xsl_req       = xsl_req_q;
  assign xsl_wdata     = xsl_wdata_q;
  assign xsl_wmask     = xsl_wmask_q;

endmodule
