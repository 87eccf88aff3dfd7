// Stage 3 of the data pipeline: merge, array write, retire and answer codes.
module bslc_sdat_retire #(
    parameter PW_W = 92
) (
    // STAGE 3 REGISTERS
    input            s3_valid,
    input            s3_refetch,
    input            s3_install,
    input [PW_W-1:0] s3_op,
    input [   511:0] s3_old,
    input [   575:0] s3_new,
    input [     7:0] s3_single,
    input [     7:0] s3_double,

    // ARRAY WRITE
    output         we,
    output [287:0] col0,
    output [287:0] col1,

    // SWAP ENTRY UPDATE
    input          swap_merge_bad,
    output         swap_merge,
    output         swap_source,
    output [511:0] swap_data,
    output [ 63:0] mask,

    // RETIRE
    output victim_retire,
    output dq_retire,
    output fill_retire,
    output wdb_free,
    output mload_valid,

    // WRITEBACK ENTRIES
    output         ent_valid,
    output         ent_errout,
    output [511:0] ent_data,
    output [ 63:0] ent_mask,
    output         drop_valid,

    // FILL COMPLETION
    output       mshr_done,
    output [1:0] mshr_done_resp,

    // READ RESPONSES AND WRITE ACKNOWLEDGES
    output         rsp_push,
    output [  1:0] rsp_resp,
    output [511:0] rsp_line,
    output         ack_push,
    output [  1:0] ack_resp
);

  // verilator lint_off UNUSEDPARAM
  `include "bslc_cfg.vh"
  `include "bslc_axi.vh"
  `include "bslc_sdat_defs.vh"
  // verilator lint_on UNUSEDPARAM

  integer i;

  // STAGE 3 DECODE
  wire [3:0] s3_kind = s3_op[BSLC_DQ_KIND_LSB+:4];
  wire s3_dop = s3_op[BSLC_PW_DOP];
  wire s3_swap = s3_op[BSLC_PW_SWAP];
  wire s3_fill = s3_op[BSLC_PW_FILL];
  wire s3_refill = s3_op[BSLC_PW_REFILL];
  wire live3 = s3_valid && !s3_refetch;
  wire s3_rd = s3_dop && s3_kind == BSLC_DOP_RD_HIT;
  wire s3_full = s3_dop && s3_kind == BSLC_DOP_WR_FULL && !s3_swap;
  wire s3_merge = s3_dop && s3_kind == BSLC_DOP_WR_MERGE && !s3_swap;
  wire s3_victim = s3_dop && s3_kind == BSLC_DOP_VICTIM_RD;
  wire s3_mload = s3_dop && s3_kind == BSLC_DOP_MSHR_LOAD;
  wire s3_around = s3_dop && s3_kind == BSLC_DOP_WR_AROUND;
  wire s3_rderr = s3_dop && s3_kind == BSLC_DOP_RD_ERR;
  wire s3_swap_rd = s3_dop && s3_kind == BSLC_DOP_SWAP_RD;
  wire s3_swap_merge = s3_dop && s3_swap && !s3_swap_rd;
  wire [1:0] s3_resp = s3_op[BSLC_DQ_RESP_LSB+:2];
  wire s3_fill_err = s3_fill && s3_resp[1];
  wire s3_single_any = |s3_single;
  wire s3_double_any = |s3_double;
  wire [63:0] s3_mask = s3_new[575:512];

  // MERGE UNDER THE BYTE MASK
  reg [511:0] s3_line;
  reg [7:0] s3_word_full;
  reg [7:0] s3_word_any;
  always @(*) begin
    for (i = 0; i < 64; i = i + 1) begin
      s3_line[8*i+:8] = s3_mask[i] ? s3_new[8*i+:8] : s3_old[8*i+:8];
    end
    for (i = 0; i < 8; i = i + 1) begin
      s3_word_full[i] = &s3_mask[8*i+:8];
      s3_word_any[i]  = |s3_mask[8*i+:8];
    end
  end

  wire s3_rmw_bad = |(s3_double & s3_word_any & ~s3_word_full);
  wire [7:0] s3_poison = s3_merge ? (s3_double & ~s3_word_full) :
                         (s3_rd || s3_victim) ? s3_double : 8'd0;

  // ARRAY WRITE
  assign we = live3 && (s3_full || s3_merge || s3_refill ||
                        (s3_fill && s3_install && !s3_fill_err) ||
                        ((s3_rd || s3_victim) && s3_single_any));

  bslc_sdat_lenc u_lenc (
      .line  (s3_line),
      .poison(s3_poison),
      .col0  (col0),
      .col1  (col1)
  );

  // SWAP ENTRY UPDATE
  assign swap_merge  = live3 && s3_swap_merge;
  assign swap_source = live3 && s3_swap_rd;
  assign swap_data   = s3_swap_rd ? s3_old : s3_new[511:0];
  assign mask        = s3_mask;

  // RETIRE
  // A victim read is counted once, at retire, since a squash can issue it twice.
  assign victim_retire = live3 && s3_victim;
  assign dq_retire     = live3 && s3_dop;
  assign fill_retire   = live3 && s3_fill;
  assign wdb_free      = live3 && s3_op[BSLC_PW_WDB];
  assign mload_valid   = live3 && s3_mload;

  // WRITEBACK ENTRIES
  assign ent_valid  = live3 && ((s3_victim && !s3_double_any) || s3_around ||
                                (s3_fill_err && s3_op[BSLC_PW_MERGE]));
  assign ent_errout = s3_fill;
  assign ent_data   = s3_victim ? s3_old : s3_new[511:0];
  assign ent_mask   = s3_victim ? {64{1'b1}} : s3_mask;
  assign drop_valid = live3 && s3_victim && s3_double_any;

  // FILL COMPLETION
  assign mshr_done      = live3 && s3_fill;
  assign mshr_done_resp = s3_fill_err ? s3_resp : BSLC_RESP_OKAY;

  // READ RESPONSES AND WRITE ACKNOWLEDGES
  // An op that runs again after a failed refetch carries memory's code, and
  // any other op finding an uncorrectable word answers SLVERR.
  wire [1:0] s3_uncorr_resp = s3_resp[1] ? s3_resp : BSLC_RESP_SLVERR;
  reg  [1:0] rsp3_resp;
  always @(*) begin
    if (s3_rderr) rsp3_resp = s3_resp;
    else if (s3_fill) rsp3_resp = s3_fill_err ? s3_resp : BSLC_RESP_OKAY;
    else rsp3_resp = s3_double_any ? s3_uncorr_resp : BSLC_RESP_OKAY;
  end

  reg [1:0] ack3_resp;
  always @(*) begin
    if (s3_rderr) ack3_resp = s3_resp;
    else if (s3_merge && s3_rmw_bad) ack3_resp = s3_uncorr_resp;
    else if (s3_swap_merge && swap_merge_bad) ack3_resp = BSLC_RESP_SLVERR;
    else ack3_resp = BSLC_RESP_OKAY;
  end

  assign rsp_push = live3 && s3_op[BSLC_PW_RSP];
  assign rsp_resp = rsp3_resp;
  assign rsp_line = s3_fill ? s3_line : s3_old;
  assign ack_push = live3 && s3_op[BSLC_PW_ACK];
  assign ack_resp = ack3_resp;

endmodule
