// Checker of the maintenance sequencer: one operation at a time, broadcast and completion.
module bslc_regs_mnt_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       start_req,
    input logic       mnt_start,
    input logic       mnt_refuse,
    input logic       mnt_valid,
    input logic       busy,
    input logic       done,
    input logic [3:0] slice_done,
    input logic [3:0] sl_mnt_done,
    input logic       finish
);

  a_start_or_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) start_req |-> (mnt_start ^ mnt_refuse))
  else $error("%m: start request neither accepted nor refused");

  a_no_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_start |-> !busy)
  else $error("%m: start accepted while an operation runs");

  a_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_start |=> (mnt_valid && busy))
  else $error("%m: accepted start not sent to the slices");

  a_broadcast_only :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_valid |-> $past(mnt_start))
  else $error("%m: operation sent without an accepted start");

  a_finish_all :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> (busy && &(slice_done | sl_mnt_done)))
  else $error("%m: completion before every slice reported");

  a_busy_falls :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(busy) |-> $past(finish) && done)
  else $error("%m: BUSY fell without completion");

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy)
  else $error("%m: DONE and BUSY set together");

endmodule

`default_nettype none

bind bslc_regs_mnt bslc_regs_mnt_chk u_regs_mnt_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_req  (start_req),
    .mnt_start  (mnt_start),
    .mnt_refuse (mnt_refuse),
    .mnt_valid  (mnt_valid),
    .busy       (seq_busy_q),
    .done       (seq_done_q),
    .slice_done (seq_slice_done_q),
    .sl_mnt_done(sl_mnt_done),
    .finish     (seq_finish)
);

`default_nettype wire
