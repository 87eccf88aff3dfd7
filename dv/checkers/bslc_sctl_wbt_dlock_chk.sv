// Pairing of victim data entries with the victim reads that retire them.
module bslc_sctl_wbt_dlock_chk #(
    parameter int WBTS = 64
) (
    input logic            clk,
    input logic            rst_n,
    input logic            dlock_set,
    input logic            dlock_retire,
    input logic [WBTS-1:0] dent_lock
);

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n) dlock_set |-> !(&dent_lock))
  else $error("%m: victim data entry added to a full ring");

  a_retire_held :
  assert property (@(posedge clk) disable iff (!rst_n) dlock_retire |-> |dent_lock)
  else $error("%m: victim read retired with no data entry held");

endmodule

`default_nettype none

bind bslc_sctl_wbt bslc_sctl_wbt_dlock_chk #(
    .WBTS(WBTS)
) u_wbt_dlock_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .dlock_set   (wbt_dlock_set),
    .dlock_retire(wbt_dlock_issue),
    .dent_lock   (wbt_dent_lock)
);

`default_nettype wire
