// Round-robin arbiter with a combinational grant.
module bslc_rr_arb #(
    parameter N = 4
) (
    input          clk,
    input          rst_n,
    input  [N-1:0] req,
    input          advance,
    output [N-1:0] grant
);

  // PRIORITY MASK
  // Bits at or above the next requester in turn are set. An empty masked set
  // falls back to the lowest requester, which closes the ring.
  reg  [N-1:0] arb_mask_q;

  wire [N-1:0] arb_req_masked = req & arb_mask_q;
  wire         arb_use_masked = |arb_req_masked;
  wire [N-1:0] arb_pick_in = arb_use_masked ? arb_req_masked : req;
  wire [N-1:0] arb_grant = arb_pick_in & (~arb_pick_in + 1'b1);
  wire [N-1:0] arb_mask_next = ~(arb_grant | (arb_grant - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask_q <= {N{1'b1}};
    end else if (advance && |arb_grant) begin
      arb_mask_q <= arb_mask_next;
    end
  end

  assign grant = arb_grant;

endmodule
