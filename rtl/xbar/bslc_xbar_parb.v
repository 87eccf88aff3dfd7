// Response arbiter of one port, round-robin over the slices.
module bslc_xbar_parb (
    clk,
    rst_n,
    sl_rsp_valid,
    sl_rsp_meta,
    sl_rsp_data,
    port_grant,
    port_rsp_busy,
    xbar_rsp_valid,
    xbar_rsp_meta,
    xbar_rsp_data
);

  parameter PORT = 0;

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [BSLC_PORT_W-1:0] PORT_ID = PORT;

  input clk;
  input rst_n;

  input [BSLC_NUM_SLICES-1:0] sl_rsp_valid;
  input [BSLC_NUM_SLICES*BSLC_RSP_W-1:0] sl_rsp_meta;
  input [BSLC_NUM_SLICES*BSLC_LINE_W-1:0] sl_rsp_data;
  output [BSLC_NUM_SLICES-1:0] port_grant;

  input port_rsp_busy;
  output xbar_rsp_valid;
  output [BSLC_RSP_W-1:0] xbar_rsp_meta;
  output [BSLC_LINE_W-1:0] xbar_rsp_data;


  // REQUESTS FOR THIS PORT
  reg [BSLC_NUM_SLICES-1:0] xbar_rsp_req;

  always @(*) begin : b_rsp_req
    integer i;
    for (i = 0; i < BSLC_NUM_SLICES; i = i + 1) begin
      xbar_rsp_req[i] = sl_rsp_valid[i] && !port_rsp_busy &&
          (sl_rsp_meta[i*BSLC_RSP_W+BSLC_RSP_PORT_LSB+:BSLC_PORT_W] == PORT_ID);
    end
  end

  wire [BSLC_NUM_SLICES-1:0] xbar_rsp_grant;

  bslc_rr_arb #(
      .N(BSLC_NUM_SLICES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (xbar_rsp_req),
      .advance(1'b1),
      .grant  (xbar_rsp_grant)
  );

  // RESPONSE MUX
  reg [ BSLC_RSP_W-1:0] xbar_rsp_meta_mux;
  reg [BSLC_LINE_W-1:0] xbar_rsp_data_mux;

  always @(*) begin : b_rsp_mux
    integer i;
    xbar_rsp_meta_mux = {BSLC_RSP_W{1'b0}};
    xbar_rsp_data_mux = {BSLC_LINE_W{1'b0}};
    for (i = 0; i < BSLC_NUM_SLICES; i = i + 1) begin
      xbar_rsp_meta_mux = xbar_rsp_meta_mux |
          ({BSLC_RSP_W{xbar_rsp_grant[i]}} & sl_rsp_meta[i*BSLC_RSP_W+:BSLC_RSP_W]);
      xbar_rsp_data_mux = xbar_rsp_data_mux |
          ({BSLC_LINE_W{xbar_rsp_grant[i]}} & sl_rsp_data[i*BSLC_LINE_W+:BSLC_LINE_W]);
    end
  end

  assign port_grant     = xbar_rsp_grant;
  assign xbar_rsp_valid = |xbar_rsp_grant;
  assign xbar_rsp_meta  = xbar_rsp_meta_mux;
  assign xbar_rsp_data  = xbar_rsp_data_mux;

endmodule
