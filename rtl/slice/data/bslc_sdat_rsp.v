// Read-response FIFO and write acknowledges towards the crossbar.
module bslc_sdat_rsp #(
    parameter DEPTH = 4,
    parameter CNT_W = 3
) (
    input clk,
    input rst_n,

    // STAGE 3
    input         rsp_push,
    input [  1:0] rsp_port,
    input [  6:0] rsp_token,
    input [  1:0] rsp_resp,
    input [511:0] rsp_line,
    input         ack_push,
    input [  1:0] ack_port,
    input [  6:0] ack_token,
    input [  1:0] ack_resp,

    // WRITEBACK BUFFER ACKNOWLEDGES
    input       wb_ack_valid,
    input [1:0] wb_ack_port,
    input [6:0] wb_ack_token,
    input [1:0] wb_ack_resp,

    // ROOM
    output             pop,
    output [CNT_W-1:0] count,

    // CROSSBAR
    output         sl_rsp_valid,
    output [ 10:0] sl_rsp_meta,
    output [511:0] sl_rsp_data,
    input          sl_rsp_ready,
    output         sl_ack_valid,
    output [ 10:0] sl_ack_meta
);

  // verilator lint_off UNUSEDPARAM
  `include "bslc_req.vh"
  // verilator lint_on UNUSEDPARAM

  // RESPONSE FIFO
  wire                    empty;
  wire                    full;
  wire [  BSLC_RSP_W-1:0] push_meta;
  wire [BSLC_RSP_W+511:0] head;

  assign push_meta[BSLC_RSP_PORT_LSB+:2] = rsp_port;
  assign push_meta[BSLC_RSP_TOKEN_LSB+:7] = rsp_token;
  assign push_meta[BSLC_RSP_RESP_LSB+:2] = rsp_resp;
  assign pop = sl_rsp_ready && !empty;

  bslc_fifo #(
      .WIDTH(BSLC_RSP_W + 512),
      .DEPTH(DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rsp_push),
      .push_data({push_meta, rsp_line}),
      .pop      (pop),
      .pop_data (head),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  assign sl_rsp_valid = !empty;
  assign sl_rsp_meta = head[512+:BSLC_RSP_W];
  assign sl_rsp_data = head[511:0];

  // WRITE ACKNOWLEDGES
  // Stage 3 has the channel first, and the writeback buffer holds its
  // acknowledge back while stage 3 sends one.
  assign sl_ack_valid = ack_push || wb_ack_valid;
  assign sl_ack_meta[BSLC_ACK_PORT_LSB+:2] = ack_push ? ack_port : wb_ack_port;
  assign sl_ack_meta[BSLC_ACK_TOKEN_LSB+:7] = ack_push ? ack_token : wb_ack_token;
  assign sl_ack_meta[BSLC_ACK_RESP_LSB+:2] = ack_push ? ack_resp : wb_ack_resp;

  // verilator lint_off UNUSEDSIGNAL
  wire unused_ok = &{1'b0, full};
  // verilator lint_on UNUSEDSIGNAL

endmodule
