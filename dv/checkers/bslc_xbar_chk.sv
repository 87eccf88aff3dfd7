module bslc_xbar_chk (
    input clk,
    input rst_n,
    input [15:0] port_voq_valid,
    input [15:0] xbar_voq_ready,
    input [3:0] port_rsp_busy,
    input [3:0] xbar_rsp_valid,
    input [4*11-1:0] xbar_rsp_meta,
    input [4*512-1:0] xbar_rsp_data,
    input [3:0] xsl_req_valid,
    input [4*48-1:0] xsl_req,
    input [3:0] sl_req_credit,
    input [3:0] sl_wd_credit,
    input [3:0] sl_rsp_valid,
    input [4*11-1:0] sl_rsp_meta,
    input [4*512-1:0] sl_rsp_data,
    input [3:0] sl_rsp_ready
);

  localparam int REQ_INIT = 16;  // slice input FIFO depth
  localparam int WD_INIT = 32;  // slice write-data lines
  localparam int OP_LSB = 0;
  localparam int PORT_LSB = 0;

  // CREDIT MIRRORS
  // Counted from the slice interface alone: a send spends a credit returned
  // before its cycle.
  int req_credit[4];
  int wd_credit [4];

  for (genvar s = 0; s < 4; s++) begin : g_slice
    wire sent = xsl_req_valid[s];
    wire sent_write = sent && (xsl_req[s*48+OP_LSB+:2] == 2'd1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_credit[s] <= REQ_INIT;
        wd_credit[s]  <= WD_INIT;
      end else begin
        req_credit[s] <= req_credit[s] - int'(sent) + int'(sl_req_credit[s]);
        wd_credit[s]  <= wd_credit[s] - int'(sent_write) + int'(sl_wd_credit[s]);
      end
    end

    a_req_credit_pos :
    assert property (@(posedge clk) disable iff (!rst_n) sent |-> req_credit[s] >= 1)
    else $error("slice %0d request sent without a request credit", s);

    a_wd_credit_pos :
    assert property (@(posedge clk) disable iff (!rst_n) sent_write |-> wd_credit[s] >= 1)
    else $error("slice %0d write sent without a write-data credit", s);

    a_req_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n) req_credit[s] <= REQ_INIT)
    else $error("slice %0d request credits above %0d", s, REQ_INIT);

    a_wd_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n) wd_credit[s] <= WD_INIT)
    else $error("slice %0d write-data credits above %0d", s, WD_INIT);

    // REQUEST GRANTS
    wire [3:0] voq_ready_s = {
      xbar_voq_ready[12+s], xbar_voq_ready[8+s], xbar_voq_ready[4+s], xbar_voq_ready[s]
    };
    wire [3:0] voq_valid_s = {
      port_voq_valid[12+s], port_voq_valid[8+s], port_voq_valid[4+s], port_voq_valid[s]
    };

    a_req_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(voq_ready_s))
    else $error("slice %0d granted more than one port", s);

    a_req_grant_valid :
    assert property (@(posedge clk) disable iff (!rst_n) (voq_ready_s & ~voq_valid_s) == 4'b0)
    else $error("slice %0d granted an empty VOQ", s);

    // The grant is kept in a flop here so the check holds however a
    // simulator samples combinational signals at the clock edge.
    logic granted_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) granted_q <= 1'b0;
      else granted_q <= |voq_ready_s;
    end

    a_req_follows_grant :
    assert property (@(posedge clk) disable iff (!rst_n) xsl_req_valid[s] == granted_q)
    else $error("slice %0d request sent without a grant, or a grant not sent", s);

    a_rsp_ready_valid :
    assert property (@(posedge clk) disable iff (!rst_n) sl_rsp_ready[s] |-> sl_rsp_valid[s])
    else $error("slice %0d response taken while not valid", s);
  end

  // RESPONSE STEERING
  for (genvar p = 0; p < 4; p++) begin : g_port
    logic [  3:0] taken_for_p;
    logic [ 10:0] taken_meta;
    logic [511:0] taken_data;

    always_comb begin
      taken_meta = '0;
      taken_data = '0;
      for (int s = 0; s < 4; s++) begin
        taken_for_p[s] = sl_rsp_ready[s] && (sl_rsp_meta[s*11+PORT_LSB+:2] == p[1:0]);
        if (taken_for_p[s]) begin
          taken_meta = sl_rsp_meta[s*11+:11];
          taken_data = sl_rsp_data[s*512+:512];
        end
      end
    end

    a_rsp_payload :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_rsp_valid[p] |->
        xbar_rsp_meta[p*11+:11] === taken_meta && xbar_rsp_data[p*512+:512] === taken_data)
    else $error("port %0d response payload is not the taken slice's", p);

    a_rsp_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n) port_rsp_busy[p] |-> !xbar_rsp_valid[p])
    else $error("response granted to busy port %0d", p);

    a_rsp_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken_for_p))
    else $error("port %0d took two responses in one cycle", p);

    a_rsp_valid_matches :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_rsp_valid[p] == |taken_for_p)
    else $error("port %0d response valid does not match the slice taken", p);
  end

endmodule

`default_nettype none

bind bslc_xbar bslc_xbar_chk u_xbar_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_voq_valid(port_voq_valid),
    .xbar_voq_ready(xbar_voq_ready),
    .port_rsp_busy (port_rsp_busy),
    .xbar_rsp_valid(xbar_rsp_valid),
    .xbar_rsp_meta (xbar_rsp_meta),
    .xbar_rsp_data (xbar_rsp_data),
    .xsl_req_valid (xsl_req_valid),
    .xsl_req       (xsl_req),
    .sl_req_credit (sl_req_credit),
    .sl_wd_credit  (sl_wd_credit),
    .sl_rsp_valid  (sl_rsp_valid),
    .sl_rsp_meta   (sl_rsp_meta),
    .sl_rsp_data   (sl_rsp_data),
    .sl_rsp_ready  (sl_rsp_ready)
);

`default_nettype wire
