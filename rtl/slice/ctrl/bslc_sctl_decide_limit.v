// Repeat counts and excluded banks of the ops that a tag error repeats.
module bslc_sctl_decide_limit #(
    parameter BANKS      = 16,
    parameter MSHRS      = 64,
    parameter WBTS       = 64,
    parameter TRACKERS   = 16,
    parameter TRK_W      = 4,   // tracker number in the reference field
    parameter MNT_BANK_W = 4    // bank of a maintenance entry step
) (
    input clk,
    input rst_n,

    // S6 op with its excluded banks, and its limit flag at S7
    // Only the source, reference, tag and bank of the S6 op are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input      [    103:0] op_s6,
    /* verilator lint_on UNUSEDSIGNAL */
    output     [BANKS-1:0] excl_s6,
    output reg             limit_s7,

    // S8 outcome of the op
    input        valid_s8,
    input  [1:0] act_s8,
    input  [4:0] retry_slot_s8,
    input        err_s8,         // the pass reported a tag error
    input  [4:0] err_bank_s8,
    input        err_retire_s8,  // and invalidated the entry as an uncorrectable one
    output       limit_s8
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = SCTL_REP_CNT_W;
  localparam [CNT_W-1:0] LIMIT = SCTL_REP_LIMIT;
  localparam LINES = SCTL_MNT_QUEUE;  // address-walk lines in flight or queued

  // OP NUMBERS
  // Every source that can repeat an op has a place of its own. Demands and
  // replays use their retry slot, passes the MSHR or writeback tracker that
  // issued them, and captures and moves their tracker. The array walk steps
  // one row at a time, so its entry steps are told apart by bank. Lines of
  // the address walk carry no number and are found by tag.
  localparam RETRY_BASE = 0;
  localparam MSHR_BASE = RETRY_BASE + 32;
  localparam WBT_BASE = MSHR_BASE + MSHRS;
  localparam TRK_BASE = WBT_BASE + WBTS;
  localparam ENTRY_BASE = TRK_BASE + TRACKERS;
  localparam CAP_BASE = ENTRY_BASE + BANKS;
  localparam ROW_PLACE = CAP_BASE + TRACKERS;
  localparam PLACES = ROW_PLACE + 1;

  integer p;
  integer r;
  integer l;

  // S6 PLACE
  // The place is decoded from the reference field of each source without an
  // adder, so the read is one level of decode and one AND-OR tree.
  wire [1:0] op_src = op_s6[SCTL_OP_SRC_LSB+:2];
  wire [2:0] op_sub = op_s6[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire [5:0] op_ref = op_s6[SCTL_OP_REF_LSB+:SCTL_OP_REF_W];
  wire [31:0] op_tag = op_s6[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire [MNT_BANK_W-1:0] op_bank = op_s6[SCTL_OP_AUX_LSB+:MNT_BANK_W];

  function [PLACES-1:0] place_sel;
    input retry;
    input [1:0] src;
    input [2:0] sub;
    input [5:0] ref_field;
    input [4:0] slot;
    input [MNT_BANK_W-1:0] bank;
    reg pass;
    integer i;
    begin
      pass = (src == SCTL_SRC_PASS);
      place_sel = {PLACES{1'b0}};
      for (i = 0; i < 32; i = i + 1) begin
        place_sel[RETRY_BASE+i] = retry && (slot == i[4:0]);
      end
      for (i = 0; i < MSHRS; i = i + 1) begin
        place_sel[MSHR_BASE+i] = pass && ((sub == SCTL_PASS_INVAL) || (sub == SCTL_PASS_EVICT)) &&
            (ref_field == i[5:0]);
      end
      for (i = 0; i < WBTS; i = i + 1) begin
        place_sel[WBT_BASE+i] = pass && (sub == SCTL_PASS_REDIRTY) && (ref_field == i[5:0]);
      end
      for (i = 0; i < TRACKERS; i = i + 1) begin
        place_sel[TRK_BASE+i] = (src == SCTL_SRC_RELOC) && !ref_field[5] &&
            (ref_field[TRK_W-1:0] == i[TRK_W-1:0]);
        place_sel[CAP_BASE+i] = (src == SCTL_SRC_RELOC) && ref_field[5] &&
            (ref_field[TRK_W-1:0] == i[TRK_W-1:0]);
      end
      for (i = 0; i < BANKS; i = i + 1) begin
        place_sel[ENTRY_BASE+i] = pass && (sub == SCTL_PASS_MNT_ENTRY) &&
            (bank == i[MNT_BANK_W-1:0]);
      end
      place_sel[ROW_PLACE] = pass && (sub == SCTL_PASS_MNT_ROW);
    end
  endfunction

  wire [PLACES-1:0] rd_sel = place_sel(
      op_src == SCTL_SRC_REPLAY, op_src, op_sub, op_ref, op_ref[4:0], op_bank
  );
  wire rd_line = (op_src == SCTL_SRC_PASS) && (op_sub == SCTL_PASS_MNT_LINE);

  // STATE
  reg [CNT_W-1:0] cnt_q[0:PLACES-1];
  reg [BANKS-1:0] excl_q[0:PLACES-1];
  reg [LINES-1:0] line_valid_q;
  reg [31:0] line_tag_q[0:LINES-1];
  reg [CNT_W-1:0] line_cnt_q[0:LINES-1];
  reg [BANKS-1:0] line_excl_q[0:LINES-1];

  // S6 READ
  reg [CNT_W-1:0] rd_cnt;
  reg [BANKS-1:0] rd_excl;
  reg [LINES-1:0] rd_line_hit;
  always @* begin
    rd_cnt  = {CNT_W{1'b0}};
    rd_excl = {BANKS{1'b0}};
    for (r = 0; r < PLACES; r = r + 1) begin
      rd_cnt  = rd_cnt | ({CNT_W{rd_sel[r]}} & cnt_q[r]);
      rd_excl = rd_excl | ({BANKS{rd_sel[r]}} & excl_q[r]);
    end
    for (l = 0; l < LINES; l = l + 1) begin
      rd_line_hit[l] = rd_line && line_valid_q[l] && (line_tag_q[l] == op_tag);
      rd_cnt = rd_cnt | ({CNT_W{rd_line_hit[l]}} & line_cnt_q[l]);
      rd_excl = rd_excl | ({BANKS{rd_line_hit[l]}} & line_excl_q[l]);
    end
  end

  assign excl_s6 = rd_excl;

  // S7 AND S8 COPIES
  reg [     BANKS-1:0] excl_s7_q;
  reg [     CNT_W-1:0] cnt_s7_q;
  reg [     CNT_W-1:0] cnt_s8_q;
  reg [     BANKS-1:0] excl_s8_q;
  reg                  limit_s8_q;
  reg [           1:0] src_s7_q;
  reg [           2:0] sub_s7_q;
  reg [           5:0] ref_s7_q;
  reg [MNT_BANK_W-1:0] bank_s7_q;
  reg [          31:0] tag_s7_q;
  reg [           1:0] src_s8_q;
  reg [           2:0] sub_s8_q;
  reg [           5:0] ref_s8_q;
  reg [MNT_BANK_W-1:0] bank_s8_q;
  reg [          31:0] tag_s8_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excl_s7_q  <= {BANKS{1'b0}};
      limit_s7   <= 1'b0;
      cnt_s7_q   <= {CNT_W{1'b0}};
      cnt_s8_q   <= {CNT_W{1'b0}};
      excl_s8_q  <= {BANKS{1'b0}};
      limit_s8_q <= 1'b0;
    end else begin
      excl_s7_q  <= rd_excl;
      limit_s7   <= (rd_cnt >= LIMIT);
      cnt_s7_q   <= rd_cnt;
      cnt_s8_q   <= cnt_s7_q;
      excl_s8_q  <= excl_s7_q;
      limit_s8_q <= limit_s7;
    end
  end

  always @(posedge clk) begin
    src_s7_q  <= op_src;
    sub_s7_q  <= op_sub;
    ref_s7_q  <= op_ref;
    bank_s7_q <= op_bank;
    tag_s7_q  <= op_tag;
    src_s8_q  <= src_s7_q;
    sub_s8_q  <= sub_s7_q;
    ref_s8_q  <= ref_s7_q;
    bank_s8_q <= bank_s7_q;
    tag_s8_q  <= tag_s7_q;
  end

  assign limit_s8 = limit_s8_q;

  // S8 UPDATE
  // A pass with a tag error counts one more repeat, and past the limit it
  // excludes the bank whose entry it invalidated. A wait on a lock keeps the
  // count and drops the exclusions, because the rows of the next pass can
  // differ. Any other end frees the place.
  wire upd_err = valid_s8 && err_s8 && (act_s8 == SCTL_ACT_RETRY);
  wire upd_wait = valid_s8 && !err_s8 && (act_s8 == SCTL_ACT_RETRY);
  wire upd_end = valid_s8 && !upd_err && !upd_wait;
  wire [CNT_W-1:0] cnt_inc = (cnt_s8_q >= LIMIT) ? LIMIT : cnt_s8_q + 1'b1;
  wire [BANKS-1:0]  excl_add = (limit_s8_q && err_retire_s8) ?
      {{(BANKS - 1) {1'b0}}, 1'b1} << err_bank_s8 : {BANKS{1'b0}};
  wire [CNT_W-1:0] cnt_new = upd_err ? cnt_inc : upd_wait ? cnt_s8_q : {CNT_W{1'b0}};
  wire [BANKS-1:0] excl_new = upd_err ? (excl_s8_q | excl_add) : {BANKS{1'b0}};

  // A demand takes its place when it is pushed into the retry FIFO.
  wire upd_retry = (src_s8_q == SCTL_SRC_REPLAY) ||
      ((src_s8_q == SCTL_SRC_DEMAND) && (upd_err || upd_wait));
  wire [PLACES-1:0] upd_sel = {PLACES{valid_s8}} & place_sel(
      upd_retry, src_s8_q, sub_s8_q, ref_s8_q, retry_slot_s8, bank_s8_q
  );

  // A line that is not found takes the lowest free place. The queue of the
  // address walk holds at most LINES lines, so one is always free.
  reg [LINES-1:0] upd_line_hit;
  reg [LINES-1:0] upd_line_free;
  reg upd_line_found;
  reg upd_free_found;
  always @* begin
    upd_line_found = 1'b0;
    upd_free_found = 1'b0;
    for (l = 0; l < LINES; l = l + 1) begin
      upd_line_hit[l]  = line_valid_q[l] && (line_tag_q[l] == tag_s8_q);
      upd_line_free[l] = !line_valid_q[l] && !upd_free_found;
      upd_line_found   = upd_line_found || upd_line_hit[l];
      upd_free_found   = upd_free_found || !line_valid_q[l];
    end
  end

  wire upd_line = valid_s8 && (src_s8_q == SCTL_SRC_PASS) && (sub_s8_q == SCTL_PASS_MNT_LINE);
  wire [LINES-1:0] upd_line_vec = upd_line_found ? upd_line_hit :
      (upd_err ? upd_line_free : {LINES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < PLACES; p = p + 1) begin
        cnt_q[p]  <= {CNT_W{1'b0}};
        excl_q[p] <= {BANKS{1'b0}};
      end
      line_valid_q <= {LINES{1'b0}};
      for (l = 0; l < LINES; l = l + 1) begin
        line_tag_q[l]  <= 32'd0;
        line_cnt_q[l]  <= {CNT_W{1'b0}};
        line_excl_q[l] <= {BANKS{1'b0}};
      end
    end else begin
      for (p = 0; p < PLACES; p = p + 1) begin
        if (upd_sel[p]) begin
          cnt_q[p]  <= cnt_new;
          excl_q[p] <= excl_new;
        end
      end
      for (l = 0; l < LINES; l = l + 1) begin
        if (upd_line && upd_line_vec[l]) begin
          line_valid_q[l] <= !upd_end;
          line_tag_q[l]   <= tag_s8_q;
          line_cnt_q[l]   <= cnt_new;
          line_excl_q[l]  <= excl_new;
        end
      end
    end
  end

endmodule
