// The commit-order queue hands out every entry once, in push order.
module bslc_sctl_dopq_chk #(
    parameter int W     = 102,
    parameter int DEPTH = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         push_first,
    input logic [W-1:0] first,
    input logic         push_second,
    input logic [W-1:0] second,
    input logic         out_valid,
    input logic [W-1:0] out,
    input logic [  4:0] count
);

  // ROOM
  // Slice control admits an op only while the queue has room for its
  // entries, so a push never meets a full queue.
  a_dopq_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) + int'(push_first) + int'(push_second) <= DEPTH)
  else $error("%m: push into a full commit-order queue");

  // WATCHED ENTRY
  // One pushed entry is watched at a time, with the number of entries ahead
  // of it. The proof picks the entry freely, simulation watches the next
  // entry pushed once the last one has left.
  logic         pick;
  logic         pick_second;
  logic         watching;
  logic [W-1:0] watched;
  logic [  4:0] ahead;

`ifdef FORMAL
  (* anyseq *) logic pick_free;
  (* anyseq *) logic pick_second_free;
  assign pick        = pick_free;
  assign pick_second = pick_second_free;
`else
  assign pick        = 1'b1;
  assign pick_second = !push_first;
`endif

  wire pop = count != 5'd0;
  wire take_first = !watching && pick && push_first && !pick_second;
  wire take_second = !watching && pick && push_second && (pick_second || !push_first);
  wire watched_out = watching && pop && ahead == 5'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watched  <= '0;
      ahead    <= 5'd0;
    end else if (take_first) begin
      watching <= 1'b1;
      watched  <= first;
      ahead    <= count - 5'(pop);
    end else if (take_second) begin
      watching <= 1'b1;
      watched  <= second;
      ahead    <= count - 5'(pop) + 5'(push_first);
    end else if (watched_out) begin
      watching <= 1'b0;
    end else if (watching && pop) begin
      ahead <= ahead - 5'd1;
    end
  end

  // ORDER AND LOSS
  a_dopq_pops_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 5'd0))
  else $error("%m: queue holds %0d entries but the output valid is %0d", count, out_valid);

  a_dopq_watched_held :
  assert property (@(posedge clk) disable iff (!rst_n) !watching || ahead < count)
  else $error("%m: watched entry lost, %0d ahead of it and %0d held", ahead, count);

  a_dopq_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !watched_out || out == watched)
  else $error("%m: entry left out of push order");

endmodule

`default_nettype none

bind bslc_sctl_dopq bslc_sctl_dopq_chk #(
    .W    (SCTL_Q_W),
    .DEPTH(SCTL_Q_DEPTH)
) u_dopq_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_first (dopq_push_first),
    .first      (dopq_first),
    .push_second(dopq_push_second),
    .second     (dopq_second),
    .out_valid  (dopq_out_valid),
    .out        (dopq_out),
    .count      (dopq_count)
);

`default_nettype wire
