// Registered redirty pass pick of the writeback-tracker view.
module bslc_sctl_wbt_chk #(
    parameter int WBTS = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic [   WBTS-1:0] redirty,
    input logic [WBTS*32-1:0] tag,
    input logic [   WBTS-1:0] busy,
    input logic               pick_valid,
    input logic [        5:0] pick_idx,
    input logic [       31:0] pick_line,
    input logic               take
);

  a_pick_wanted :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> redirty[pick_idx] && !busy[pick_idx])
  else $error("%m: redirty pick %0d offered without its request", $sampled(pick_idx));

  a_pick_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |-> pick_line == tag[32*pick_idx+:32])
  else $error("%m: redirty pick %0d carries a stale line", $sampled(pick_idx));

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> pick_valid)
  else $error("%m: redirty pass taken with no pick");

endmodule

`default_nettype none
bind bslc_sctl_wbt bslc_sctl_wbt_chk #(
    .WBTS(WBTS)
) u_wbt_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .redirty   (sdat_wbt_redirty),
    .tag       (sdat_wbt_tag),
    .busy      (wbt_pass_busy_q),
    .pick_valid(wbt_pick_valid_q),
    .pick_idx  (wbt_pick_idx_q),
    .pick_line (wbt_pick_line_q),
    .take      (wbt_pass_take)
);
`default_nettype wire
