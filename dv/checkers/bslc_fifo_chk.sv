module bslc_fifo_chk #(
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count
);

  // Checks run from the second clock after reset and stop at once when reset
  // is asserted. The reset is read only through this flop, so that it stays a
  // purely asynchronous net for lint.
  logic chk_active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_active <= 1'b0;
    else chk_active <= 1'b1;
  end

  // Illegal operations are dropped by the FIFO, so only legal ones move the count.
  logic               pop_taken;
  logic               push_taken;
  logic [COUNT_W-1:0] count_next;
  assign pop_taken  = pop && !empty;
  assign push_taken = push && (!full || pop_taken);
  assign count_next = COUNT_W'(int'(count) + int'(push_taken) - int'(pop_taken));

  // HANDSHAKE RULES
  // A push into a full FIFO is legal only together with a pop.
  a_push_when_full :
  assert property (@(posedge clk) disable iff (!chk_active) push && full |-> pop)
  else $error("%m: push into a full FIFO without a pop");

  a_pop_when_empty :
  assert property (@(posedge clk) disable iff (!chk_active) pop |-> !empty)
  else $error("%m: pop from an empty FIFO");

  // OCCUPANCY
  a_count_range :
  assert property (@(posedge clk) disable iff (!chk_active) int'(count) <= DEPTH)
  else $error("%m: count %0d past depth %0d", count, DEPTH);

  a_flags :
  assert property (@(posedge clk) disable iff (!chk_active)
      (empty == (count == '0)) && (full == (count == COUNT_W'(DEPTH))))
  else $error("%m: flags disagree with count %0d", count);

  a_count_step :
  assert property (@(posedge clk) disable iff (!chk_active) 1'b1 |=> count == $past(count_next))
  else $error("%m: count moved by other than the pushes and pops taken");

  a_known :
  assert property (@(posedge clk) disable iff (!chk_active) !$isunknown(
      {push, pop, empty, full, count}
  ))
  else $error("%m: unknown control");

endmodule

`default_nettype none

bind bslc_fifo bslc_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);

`default_nettype wire
