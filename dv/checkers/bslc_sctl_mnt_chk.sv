// Checker of the slice maintenance engine: queue room, lock reservations, the relocation pause, the poisoned-line sweep and completion.
module bslc_sctl_mnt_chk #(
    parameter int QUEUE = 16,
    parameter int LOCKS = 8,
    parameter int WBTS  = 64
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state,
    input logic       mnt_req,
    input logic       mnt_take,
    input logic       res_valid,
    input logic       res_lock,
    input logic       lock_free_found,
    input int         lock_count,
    input int         clean_inflight,
    input int         inflight,
    input int         queue_count,
    input logic       queue_push,
    input logic       queue_full,
    input int         wb_count,
    input logic       wb_done,
    input logic       wb_drop,
    input logic       wb_keep,
    input logic [1:0] scope,
    input logic [7:0] poison_valid,
    input logic [7:0] poison_added,
    input logic [7:0] poison_hit,
    input logic       poison_sweep,
    input logic [7:0] poison_sweep_vec,
    input logic       reloc_pause,
    input logic       reloc_paused,
    input logic [WBTS-1:0] wbt_busy,
    input logic       done
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_SETUP = 3'd1;
  localparam logic [2:0] ST_ADDR = 3'd2;
  localparam logic [2:0] ST_ROWS = 3'd4;
  localparam logic [2:0] ST_SWEEP = 3'd5;
  localparam logic [2:0] ST_DRAIN = 3'd6;
  localparam logic [1:0] SCOPE_ALL = 2'd2;

  a_take_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_take |-> mnt_req)
  else $error("%m: S0 took a maintenance op that was not requested");

  a_req_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_req |-> (state == ST_ADDR || state == ST_ROWS))
  else $error("%m: request outside a walk, state %0d", state);

  // Every line in flight has a place in the retry queue.
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == ST_ADDR) |-> (inflight + queue_count <= QUEUE))
  else $error("%m: %0d lines in flight and %0d queued", inflight, queue_count);

  a_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("%m: retry queue pushed while full");

  a_result_has_op :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> (inflight > 0))
  else $error("%m: result without an op in flight");

  // A clean that keeps its line holds a lock reserved at S0.
  a_lock_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) lock_count + clean_inflight <= LOCKS)
  else $error("%m: %0d locks held and %0d reserved", lock_count, clean_inflight);

  a_lock_free :
  assert property (@(posedge clk) disable iff (!rst_n) res_lock |-> lock_free_found)
  else $error("%m: clean lock taken with none free");

  a_wb_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_done || wb_drop) |-> (wb_count >= int'(wb_done) + int'(wb_drop)))
  else $error("%m: writeback of maintenance finished that was not counted");

  // No line moves while the array is walked.
  a_pause_held :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_ROWS) |-> (reloc_pause && reloc_paused))
  else $error("%m: relocation runs during an array walk");

  // OWN FAILED WRITEBACKS
  // A table add in the cycle that a non-clean writeback of maintenance leaves
  // its tracker is that writeback's line. The entries it wrote or found since
  // the operation started are its own.
  logic       own_add;
  logic [7:0] own_now;
  logic [7:0] own_q;
  assign own_add = (wb_done && !wb_keep) || wb_drop;
  assign own_now = own_add ? (poison_added | poison_hit) : 8'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) own_q <= 8'd0;
    else if (state == ST_SETUP) own_q <= own_now;
    else own_q <= (own_q & ~poison_added) | own_now;
  end

  a_own_add_running :
  assert property (@(posedge clk) disable iff (!rst_n) (own_now != 8'd0) |-> (state != ST_IDLE))
  else $error("%m: a maintenance writeback listed a line with no operation running");

  // The sweep keeps every line that the operation's own writebacks listed,
  // also one listed in the sweep cycle, and removes every other listed line
  // of a whole-cache scope.
  a_sweep_keeps_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_sweep |-> ((poison_sweep_vec & (own_q | own_now)) == 8'd0))
  else $error("%m: the sweep removed entries %b listed by the operation's own writebacks",
              $sampled(poison_sweep_vec & (own_q | own_now)));

  a_sweep_removes_older :
  assert property (@(posedge clk) disable iff (!rst_n)
      (poison_sweep && scope == SCOPE_ALL) |-> (poison_sweep_vec == (poison_valid & ~(own_q | own_now))))
  else $error("%m: the whole-cache sweep named %b with %b valid and %b own",
              $sampled(poison_sweep_vec), $sampled(poison_valid), $sampled(own_q | own_now));

  // SWEEP WAIT
  // The trackers busy when the walk leaves its last row must all have
  // released before the sweep. A tracker that releases is dropped from the
  // set, so a later allocation of it does not count.
  logic [WBTS-1:0] wait_set_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_set_q <= '0;
    else if (state == ST_ROWS) wait_set_q <= wbt_busy;
    else wait_set_q <= wait_set_q & wbt_busy;
  end

  a_sweep_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_sweep |-> ((wait_set_q & wbt_busy) == '0))
  else $error("%m: the sweep ran with trackers %h still busy from the end of the walk",
              $sampled(wait_set_q & wbt_busy));

  a_sweep_state :
  assert property (@(posedge clk) disable iff (!rst_n) poison_sweep |-> (state == ST_SWEEP))
  else $error("%m: sweep outside its state");

  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(done) |-> ($past(state) == ST_DRAIN && $past(wb_count) == 0 && $past(inflight) == 0))
  else $error("%m: done before every writeback had its response");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (state == ST_IDLE) ##1 !done)
  else $error("%m: done held for more than one cycle");

endmodule

`default_nettype none

bind bslc_sctl_mnt bslc_sctl_mnt_chk #(
    .QUEUE(SCTL_MNT_QUEUE),
    .LOCKS(SCTL_MNT_LOCKS),
    .WBTS (WBTS)
) u_mnt_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .state           (mnt_state_q),
    .mnt_req         (mnt_req),
    .mnt_take        (mnt_take),
    .res_valid       (res_valid),
    .res_lock        (res_lock),
    .lock_free_found (lock_free_found),
    .lock_count      (int'(lock_count)),
    .clean_inflight  (int'(mnt_clean_inflight_q)),
    .inflight        (int'(mnt_inflight_q)),
    .queue_count     (int'(mnt_queue_count)),
    .queue_push      (mnt_line_again),
    .queue_full      (mnt_queue_full),
    .wb_count        (int'(mnt_wb_count_q)),
    .wb_done         (wb_done),
    .wb_drop         (wb_drop),
    .wb_keep         (wb_keep),
    .scope           (mnt_scope_q),
    .poison_valid    (poison_valid),
    .poison_added    (poison_added),
    .poison_hit      (poison_hit),
    .poison_sweep    (poison_sweep),
    .poison_sweep_vec(poison_sweep_vec),
    .reloc_pause     (mnt_reloc_pause),
    .reloc_paused    (reloc_paused),
    .wbt_busy        (wbt_busy),
    .done            (mnt_done_q)
);

`default_nettype wire
