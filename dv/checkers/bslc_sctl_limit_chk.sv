module bslc_sctl_limit_chk #(
    parameter int BANKS = 16,
    parameter int LINES = 16,
    parameter int LIMIT = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             upd_line,
    input logic             upd_err,
    input logic             upd_line_found,
    input logic             upd_free_found,
    input logic             limit_s8_q,
    input logic [BANKS-1:0] excl_add,
    input logic [      2:0] cnt_s8_q,
    input logic             valid_s8,
    input logic [      1:0] act_s8
);

  logic chk_active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_active <= 1'b0;
    else chk_active <= 1'b1;
  end

  // PLACES
  // The address walk holds at most LINES lines, so a line that a tag error
  // repeats always finds its place or a free one.
  a_line_place :
  assert property (@(posedge clk) disable iff (!chk_active)
      upd_line && upd_err && !upd_line_found |-> upd_free_found)
  else $error("%m: no place for an address-walk line repeated for a tag error");

  // COUNTS
  a_count_range :
  assert property (@(posedge clk) disable iff (!chk_active) int'(cnt_s8_q) <= LIMIT)
  else $error("%m: repeat count %0d past the limit", cnt_s8_q);

  a_exclude_past_limit :
  assert property (@(posedge clk) disable iff (!chk_active)
      (excl_add != '0) |-> limit_s8_q && (int'(cnt_s8_q) == LIMIT))
  else $error("%m: bank excluded before the repeat limit");

  a_known :
  assert property (@(posedge clk) disable iff (!chk_active) !$isunknown({valid_s8}) &&
      (!valid_s8 || !$isunknown({act_s8, limit_s8_q, cnt_s8_q})))
  else $error("%m: unknown outcome or count at S8");

endmodule

`default_nettype none
bind bslc_sctl_decide_limit bslc_sctl_limit_chk #(
    .BANKS(BANKS),
    .LINES(LINES),
    .LIMIT(SCTL_REP_LIMIT)
) u_limit_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .upd_line      (upd_line),
    .upd_err       (upd_err),
    .upd_line_found(upd_line_found),
    .upd_free_found(upd_free_found),
    .limit_s8_q    (limit_s8_q),
    .excl_add      (excl_add),
    .cnt_s8_q      (cnt_s8_q),
    .valid_s8      (valid_s8),
    .act_s8        (act_s8)
);
`default_nettype wire
