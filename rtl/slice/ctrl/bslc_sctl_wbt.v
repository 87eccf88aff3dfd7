// Lock view of the writeback trackers kept by the data side.
module bslc_sctl_wbt #(
    parameter WBTS = 64
) (
    input clk,
    input rst_n,

    input [   WBTS-1:0] sdat_wbt_valid,
    input [WBTS*32-1:0] sdat_wbt_tag,

    input  [      31:0] wbt_cmp_tag_s6,
    output [  WBTS-1:0] wbt_match_s7,
    output [WBTS*2-1:0] wbt_gen
);

  // GENERATIONS
  // A tracker's generation steps when it is allocated, so a retry entry can
  // tell the lock it waited for from a later one on the same tracker.
  reg [WBTS-1:0] wbt_valid_prev_q;
  reg [WBTS*2-1:0] wbt_gen_q;
  reg [WBTS-1:0] wbt_match_q;

  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbt_valid_prev_q <= {WBTS{1'b0}};
      wbt_gen_q        <= {(WBTS * 2) {1'b0}};
      wbt_match_q      <= {WBTS{1'b0}};
    end else begin
      wbt_valid_prev_q <= sdat_wbt_valid;
      for (t = 0; t < WBTS; t = t + 1) begin
        if (sdat_wbt_valid[t] && !wbt_valid_prev_q[t]) begin
          wbt_gen_q[2*t+:2] <= wbt_gen_q[2*t+:2] + 2'd1;
        end
        wbt_match_q[t] <= sdat_wbt_valid[t] && (sdat_wbt_tag[32*t+:32] == wbt_cmp_tag_s6);
      end
    end
  end

  // A tracker seen at S6 in the cycle it rises already carries its new
  // generation, so the rise is folded in here.
  genvar g;
  generate
    for (g = 0; g < WBTS; g = g + 1) begin : g_gen
      assign wbt_gen[2*g+:2] = wbt_gen_q[2*g+:2] +
          {1'b0, sdat_wbt_valid[g] && !wbt_valid_prev_q[g]};
    end
  endgenerate

  assign wbt_match_s7 = wbt_match_q;

endmodule
