// Replay order of the retry FIFO, bound to bslc_sctl_retry.
module bslc_sctl_retry_chk #(
    parameter DEPTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             retry_push,
    input logic             retry_push_new,
    input logic [      4:0] retry_push_slot,
    input logic [DEPTH-1:0] retry_ready,
    input logic             retry_sel_take,
    input logic             head_valid_q,
    input logic [      4:0] head_slot_q,
    input logic [DEPTH-1:0] retry_valid_q,
    input logic [DEPTH-1:0] retry_inflight_q,
    input logic [      1:0] retry_gen_q     [DEPTH],
    input logic [      7:0] head_first_hold,  // on-entry flag, holder slot, holder generation
    input logic [      7:0] head_rest_hold,
    input logic             head_blocked_q
);

  // AGE STAMPS
  // An entry is as old as its first push. A failed replay is pushed back into
  // its own slot and keeps its age.
  longint unsigned stamp[DEPTH];
  longint unsigned next_stamp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_stamp <= 0;
      foreach (stamp[i]) stamp[i] <= 0;
    end else if (retry_push && retry_push_new) begin
      stamp[retry_push_slot] <= next_stamp;
      next_stamp <= next_stamp + 1;
    end
  end

  // EXPECTED HEAD
  // The head is picked among the ready entries, without the one that S0
  // takes in the same cycle, and must be the oldest of them.
  logic       expect_valid_q;
  logic [4:0] expect_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
      expect_slot_q  <= 5'd0;
    end else begin
      logic found;
      longint unsigned best;
      logic [4:0] slot;
      found = 1'b0;
      best  = 0;
      slot  = 5'd0;
      for (int i = 0; i < DEPTH; i++) begin
        if (!retry_ready[i] || (retry_sel_take && head_slot_q == 5'(i))) continue;
        if (!found || stamp[i] < best) begin
          found = 1'b1;
          best  = stamp[i];
          slot  = 5'(i);
        end
      end
      expect_valid_q <= found;
      expect_slot_q  <= slot;
    end
  end

  a_retry_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q |-> head_valid_q && head_slot_q == expect_slot_q)
  else $error("%m: replay head is slot %0d, the oldest ready entry is slot %0d", head_slot_q,
              expect_slot_q);

  // HEAD BLOCK
  // The registered block must equal the test of the head's holder on the
  // current entry state.
  logic [7:0] hold_q;
  always @(posedge clk) hold_q <= retry_sel_take ? head_rest_hold : head_first_hold;

  a_retry_head_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_blocked_q == (hold_q[7] && retry_valid_q[hold_q[6:2]] &&
                         !retry_inflight_q[hold_q[6:2]] &&
                         retry_gen_q[hold_q[6:2]] == hold_q[1:0]))
  else $error("%m: registered head block disagrees with holder slot %0d", hold_q[6:2]);

endmodule

`default_nettype none

bind bslc_sctl_retry bslc_sctl_retry_chk #(
    .DEPTH(DEPTH)
) u_retry_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .retry_push    (retry_push),
    .retry_push_new(retry_push_new),
    .retry_push_slot(retry_push_slot),
    .retry_ready   (retry_ready),
    .retry_sel_take(retry_sel_take),
    .head_valid_q  (head_valid_q),
    .head_slot_q   (head_slot_q),
    .retry_valid_q (retry_valid_q),
    .retry_inflight_q(retry_inflight_q),
    .retry_gen_q   (retry_gen_q),
    .head_first_hold(head_first_fields[7:0]),
    .head_rest_hold(head_rest_fields[7:0]),
    .head_blocked_q(head_blocked_q)
);

`default_nettype wire
