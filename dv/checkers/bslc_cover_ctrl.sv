// Cover points of the slice control: retry holders, error answers, hazards and budgets.
`include "bslc_cover.svh"

module bslc_cover_retry #(
    parameter int DEPTH = 32,
    parameter int MSHRS = 64,
    parameter int WBTS  = 64,
    parameter int TRACKERS = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                retry_push,
    input logic [         2:0] retry_push_hold_kind,
    input logic [        10:0] retry_push_hold_idx,
    input logic                retry_sel_take,
    input logic [         5:0] retry_count,
    input logic [   MSHRS-1:0] mshr_valid,
    input logic [    WBTS-1:0] wbt_valid,
    input logic [TRACKERS-1:0] trk_busy
);

  localparam string COVER_UNIT = "retry";

  logic take_q;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) take_q <= 1'b0;
    else take_q <= retry_sel_take;

  wire push_mshr = retry_push && retry_push_hold_kind == 3'd1;
  wire holder_gone = push_mshr && retry_push_hold_idx < MSHRS &&
      !mshr_valid[retry_push_hold_idx[$clog2(MSHRS)-1:0]];

  // HOLDER KINDS
  `BSLC_COVER(hold_none, retry_push && retry_push_hold_kind == 3'd0)
  `BSLC_COVER(hold_mshr, push_mshr)
  `BSLC_COVER(hold_wbt, retry_push && retry_push_hold_kind == 3'd2)
  `BSLC_COVER(hold_entry, retry_push && retry_push_hold_kind == 3'd3)
  `BSLC_COVER(hold_trk_line, retry_push && retry_push_hold_kind == 3'd4)
  `BSLC_COVER(hold_trk_busy, retry_push && retry_push_hold_kind == 3'd5)
  `BSLC_COVER(hold_stopped_row, retry_push && retry_push_hold_kind == 3'd6)

  // REVIEW FINDINGS
  `BSLC_COVER(op1_holder_gone_at_push, holder_gone)
  `BSLC_COVER(op8_replays_back_to_back, retry_sel_take && take_q)
  `BSLC_COVER(retry_full, retry_count == DEPTH)
  `BSLC_COVER(bu3_trackers_with_32_mshrs, trk_busy != '0 && $countones(mshr_valid) >= 32)
  `BSLC_COVER(bu6_48_writebacks, $countones(wbt_valid) >= 48)

endmodule

module bslc_cover_decide #(
    parameter int MOVED = 16  // dirty victims of destination passes remembered
) (
    input logic        clk,
    input logic        rst_n,
    input logic        lk_valid_s7,
    input logic [31:0] lk_tag,
    input logic        lk_write,
    input logic        lk_wfull,
    input logic        err_answer,
    input logic        lk_poisoned,
    input logic        loss,
    input logic        over_cap_s7,
    input logic        wbt_hit,
    input logic        move_victim,      // a committed destination pass evicts a dirty line
    input logic [31:0] move_victim_tag
);

  localparam string COVER_UNIT = "decide";

  // The decision makes an error read only for a poisoned line or lost data,
  // and the bind passes it only when the decision commits.
  wire answered = lk_valid_s7 && err_answer;

  // A line in motion never has a writeback of its own, so the line of the
  // corner case is the one that a move pushes out. The point keeps the last
  // MOVED such lines and does not check that the writeback it meets is the
  // one that the move started.
  logic [MOVED-1:0][31:0] moved_tag;
  logic [MOVED-1:0] moved_valid;
  logic [$clog2(MOVED)-1:0] moved_next;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      moved_valid <= '0;
      moved_next  <= '0;
    end else if (move_victim) begin
      moved_tag[moved_next]   <= move_victim_tag;
      moved_valid[moved_next] <= 1'b1;
      moved_next              <= moved_next + 1'b1;
    end

  logic moved_line;
  always_comb begin
    moved_line = 1'b0;
    for (int m = 0; m < MOVED; m++) if (moved_valid[m] && moved_tag[m] == lk_tag) moved_line = 1'b1;
  end

  // ERROR ANSWERS
  `BSLC_COVER(err_poisoned_line, answered && lk_poisoned)
  `BSLC_COVER(err_lost_data_flag, answered && !lk_poisoned && loss)

  // CORNER CASES AND CAPS
  `BSLC_COVER(corner_partial_write_in_motion_with_writeback,
              lk_valid_s7 && lk_write && !lk_wfull && wbt_hit && moved_line)
  `BSLC_COVER(part_over_cap, lk_valid_s7 && over_cap_s7)

endmodule

module bslc_cover_pipe #(
    parameter int RSETS = 16,
    parameter int ROW_W = 10
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   valid_s4,
    input logic                   valid_s5,
    input logic [RSETS*ROW_W-1:0] rows_s4,
    input logic [RSETS*ROW_W-1:0] rows_s5,
    input logic [           31:0] tag_s4,
    input logic [           31:0] tag_s5
);

  localparam string COVER_UNIT = "pipe";

  logic same_row;
  always_comb begin
    same_row = 1'b0;
    for (int b = 0; b < RSETS; b++)
      if (rows_s4[ROW_W*b+:ROW_W] == rows_s5[ROW_W*b+:ROW_W]) same_row = 1'b1;
  end

  // CORNER CASES
  // Two lines enter one row of a bank on consecutive cycles.
  `BSLC_COVER(corner_same_bank_row_back_to_back,
              valid_s4 && valid_s5 && tag_s4 != tag_s5 && same_row)

endmodule

module bslc_cover_dopq (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] dopq_count,
    input logic       dopq_lock_s7
);

  localparam string COVER_UNIT = "dopq";

  `BSLC_COVER(op6_dopq_two_from_full, dopq_count >= 5'd14)
  `BSLC_COVER(dopq_lock, dopq_lock_s7)

endmodule

// BINDS
// A name that the bound unit does not declare would become an undriven
// implicit net, so implicit nets are off here.
`default_nettype none

bind bslc_sctl_retry bslc_cover_retry #(
    .DEPTH   (DEPTH),
    .MSHRS   (MSHRS),
    .WBTS    (WBTS),
    .TRACKERS(TRACKERS)
) u_cover_retry (
    .clk                 (clk),
    .rst_n               (rst_n),
    .retry_push          (retry_push),
    .retry_push_hold_kind(retry_push_hold_kind),
    .retry_push_hold_idx (retry_push_hold_idx),
    .retry_sel_take      (retry_sel_take),
    .retry_count         (retry_count),
    .mshr_valid          (mshr_valid),
    .wbt_valid           (wbt_valid),
    .trk_busy            (trk_busy)
);

bind bslc_sctl_pipe bslc_cover_pipe #(
    .RSETS(RSETS),
    .ROW_W(ROW_W)
) u_cover_pipe (
    .clk     (clk),
    .rst_n   (rst_n),
    .valid_s4(!pipe_s4_empty),
    .valid_s5(pipe_v_s5_q),
    .rows_s4 (pipe_rows_s4),
    .rows_s5 (pipe_rows_s5_q),
    .tag_s4  (pipe_op_s4[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W]),
    .tag_s5  (pipe_op_s5_q[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W])
);

bind bslc_sctl_dopq bslc_cover_dopq u_cover_dopq (
    .clk         (clk),
    .rst_n       (rst_n),
    .dopq_count  (dopq_count),
    .dopq_lock_s7(dopq_lock_s7)
);

`default_nettype wire
