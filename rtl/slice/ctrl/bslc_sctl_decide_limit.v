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
  localparam PLACE_W = $clog2(PLACES);

  localparam [31:0] RETRY_WORD = RETRY_BASE;
  localparam [31:0] MSHR_WORD = MSHR_BASE;
  localparam [31:0] WBT_WORD = WBT_BASE;
  localparam [31:0] TRK_WORD = TRK_BASE;
  localparam [31:0] ENTRY_WORD = ENTRY_BASE;
  localparam [31:0] CAP_WORD = CAP_BASE;
  localparam [31:0] ROW_WORD = ROW_PLACE;
  localparam [PLACE_W-1:0] RETRY_AT = RETRY_WORD[PLACE_W-1:0];
  localparam [PLACE_W-1:0] MSHR_AT = MSHR_WORD[PLACE_W-1:0];
  localparam [PLACE_W-1:0] WBT_AT = WBT_WORD[PLACE_W-1:0];
  localparam [PLACE_W-1:0] TRK_AT = TRK_WORD[PLACE_W-1:0];
  localparam [PLACE_W-1:0] ENTRY_AT = ENTRY_WORD[PLACE_W-1:0];
  localparam [PLACE_W-1:0] CAP_AT = CAP_WORD[PLACE_W-1:0];
  localparam [PLACE_W-1:0] ROW_AT = ROW_WORD[PLACE_W-1:0];
  localparam [PLACE_W-1:0] LAST_AT = ROW_AT;  // the row read has the last place

  localparam [1:0] KIND_NONE = 2'd0;  // a demand before its first push
  localparam [1:0] KIND_PLACE = 2'd1;
  localparam [1:0] KIND_LINE = 2'd2;

  integer p;
  integer r;
  integer l;

  wire [1:0] op_src = op_s6[SCTL_OP_SRC_LSB+:2];
  wire [2:0] op_sub = op_s6[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire [5:0] op_ref = op_s6[SCTL_OP_REF_LSB+:SCTL_OP_REF_W];
  wire [31:0] op_tag = op_s6[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire [MNT_BANK_W-1:0] op_bank = op_s6[SCTL_OP_AUX_LSB+:MNT_BANK_W];
  wire [PLACE_W-1:0] ref_slot = {{(PLACE_W - 5) {1'b0}}, op_ref[4:0]};
  wire [PLACE_W-1:0] ref_trk = {{(PLACE_W - TRK_W) {1'b0}}, op_ref[TRK_W-1:0]};
  wire [PLACE_W-1:0] ref_full = {{(PLACE_W - 6) {1'b0}}, op_ref};
  wire [PLACE_W-1:0] ref_bank = {{(PLACE_W - MNT_BANK_W) {1'b0}}, op_bank};

  reg [1:0] op_kind;
  reg [PLACE_W-1:0] op_place;
  always @* begin
    op_kind  = KIND_PLACE;
    op_place = {PLACE_W{1'b0}};
    case (op_src)
      SCTL_SRC_DEMAND: op_kind = KIND_NONE;
      SCTL_SRC_REPLAY: op_place = RETRY_AT + ref_slot;
      SCTL_SRC_RELOC:  op_place = (op_ref[5] ? CAP_AT : TRK_AT) + ref_trk;
      default: begin
        case (op_sub)
          SCTL_PASS_INVAL, SCTL_PASS_EVICT: op_place = MSHR_AT + ref_full;
          SCTL_PASS_REDIRTY: op_place = WBT_AT + ref_full;
          SCTL_PASS_MNT_LINE: op_kind = KIND_LINE;
          SCTL_PASS_MNT_ROW: op_place = ROW_AT;
          default: op_place = ENTRY_AT + ref_bank;
        endcase
      end
    endcase
  end

  // STATE
  reg [CNT_W-1:0] cnt_q        [0:PLACES-1];
  reg [BANKS-1:0] excl_q       [0:PLACES-1];
  reg [LINES-1:0] line_valid_q;
  reg [     31:0] line_tag_q   [ 0:LINES-1];
  reg [CNT_W-1:0] line_cnt_q   [ 0:LINES-1];
  reg [BANKS-1:0] line_excl_q  [ 0:LINES-1];

  // S6 READ
  reg [CNT_W-1:0] rd_cnt;
  reg [BANKS-1:0] rd_excl;
  reg [LINES-1:0] rd_line_hit;
  always @* begin
    rd_cnt  = {CNT_W{1'b0}};
    rd_excl = {BANKS{1'b0}};
    for (l = 0; l < LINES; l = l + 1) begin
      rd_line_hit[l] = line_valid_q[l] && (line_tag_q[l] == op_tag);
    end
    // The places are read through a one-hot select, so that a reference
    // past its own range, which cannot occur, reads zero.
    if (op_kind == KIND_PLACE) begin
      for (r = 0; r < PLACES; r = r + 1) begin
        if (op_place == r[PLACE_W-1:0]) begin
          rd_cnt  = cnt_q[r];
          rd_excl = excl_q[r];
        end
      end
    end else if (op_kind == KIND_LINE) begin
      for (l = 0; l < LINES; l = l + 1) begin
        if (rd_line_hit[l]) begin
          rd_cnt  = rd_cnt | line_cnt_q[l];
          rd_excl = rd_excl | line_excl_q[l];
        end
      end
    end
  end

  assign excl_s6 = rd_excl;

  // S7 AND S8 COPIES
  reg [  BANKS-1:0] excl_s7_q;
  reg [        1:0] kind_s7_q;
  reg [PLACE_W-1:0] place_s7_q;
  reg [       31:0] tag_s7_q;
  reg [  CNT_W-1:0] cnt_s7_q;
  reg [        1:0] kind_s8_q;
  reg [        1:0] src_s7_q;
  reg [        1:0] src_s8_q;
  reg [PLACE_W-1:0] place_s8_q;
  reg [       31:0] tag_s8_q;
  reg [  CNT_W-1:0] cnt_s8_q;
  reg [  BANKS-1:0] excl_s8_q;
  reg               limit_s8_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excl_s7_q  <= {BANKS{1'b0}};
      limit_s7   <= 1'b0;
      kind_s7_q  <= KIND_NONE;
      cnt_s7_q   <= {CNT_W{1'b0}};
      kind_s8_q  <= KIND_NONE;
      cnt_s8_q   <= {CNT_W{1'b0}};
      excl_s8_q  <= {BANKS{1'b0}};
      limit_s8_q <= 1'b0;
    end else begin
      excl_s7_q  <= rd_excl;
      limit_s7   <= (rd_cnt >= LIMIT);
      kind_s7_q  <= op_kind;
      cnt_s7_q   <= rd_cnt;
      kind_s8_q  <= kind_s7_q;
      cnt_s8_q   <= cnt_s7_q;
      excl_s8_q  <= excl_s7_q;
      limit_s8_q <= limit_s7;
    end
  end

  always @(posedge clk) begin
    src_s7_q   <= op_src;
    place_s7_q <= op_place;
    tag_s7_q   <= op_tag;
    src_s8_q   <= src_s7_q;
    place_s8_q <= place_s7_q;
    tag_s8_q   <= tag_s7_q;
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
  wire is_retry = (src_s8_q == SCTL_SRC_DEMAND) || (src_s8_q == SCTL_SRC_REPLAY);
  wire [PLACE_W-1:0] upd_place = is_retry ?
      RETRY_AT + {{(PLACE_W - 5) {1'b0}}, retry_slot_s8} : place_s8_q;
  wire upd_place_we = valid_s8 && ((kind_s8_q == KIND_PLACE) ||
      ((src_s8_q == SCTL_SRC_DEMAND) && (upd_err || upd_wait)));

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

  wire upd_line = valid_s8 && (kind_s8_q == KIND_LINE);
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
      if (upd_place_we && (upd_place <= LAST_AT)) begin
        cnt_q[upd_place]  <= cnt_new;
        excl_q[upd_place] <= excl_new;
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
