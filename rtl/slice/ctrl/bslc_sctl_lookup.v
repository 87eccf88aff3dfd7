// Tag check, lock resolution and victim choice at S7, registered as the S8 commit record.
module bslc_sctl_lookup #(
    parameter ROW_W = 10,
    parameter MSHRS = 64,
    parameter WBTS  = 64
) (
    input clk,
    input rst_n,

    // S7 op and tag entries
    input                lk_valid_s7,
    input [        61:0] lk_op_s7,
    input [16*ROW_W-1:0] lk_rows_s7,
    input [        15:0] lk_epoch_s7,
    input [   16*46-1:0] lk_rdata_s7,

    // registered lock results
    input [  MSHRS-1:0] mshr_line_match_s7,
    input [  MSHRS-1:0] mshr_loc_match_s7,
    input [       15:0] mshr_loc_lock_s7,
    input [MSHRS*2-1:0] mshr_gen,
    input [        5:0] mshr_free_idx,
    input [   WBTS-1:0] wbt_match_s7,
    input [ WBTS*2-1:0] wbt_gen,
    input               retry_match_s7,
    input [        4:0] retry_match_slot_s7,
    input [        1:0] retry_match_gen_s7,
    input               retry_behind_waiting_s7,
    input [        4:0] retry_free_slot,
    input               dopq_lock_s7,
    input [        7:0] poison_match_s7,
    input               over_cap_s7,
    input [        7:0] prng_bits,

    // S8 commit record
    output reg             sctl_valid_s8,
    output reg [     47:0] sctl_req_s8,
    output reg [      4:0] sctl_wslot_s8,
    output reg             sctl_wfull_s8,
    output reg [      5:0] sctl_ref_s8,
    output reg [      1:0] sctl_act_s8,
    output reg             sctl_ev_hit_s8,
    output reg             sctl_ev_miss_s8,
    output reg [     15:0] sctl_tag_we_s8,
    output reg [16*39-1:0] sctl_tag_entry_s8,
    output reg             sctl_occ_inc_s8,
    output reg [      3:0] sctl_occ_inc_part_s8,
    output reg [     15:0] sctl_occ_dec_s8,
    output reg [     63:0] sctl_occ_dec_part_s8,
    output reg             sctl_mshr_alloc_s8,
    output reg [      5:0] sctl_mshr_idx_s8,
    output reg [      3:0] sctl_mshr_way_s8,
    output reg [ROW_W-1:0] sctl_mshr_row_s8,
    output reg             sctl_mshr_install_s8,
    output reg             sctl_pass_release_s8,
    output reg             sctl_q1_valid_s8,
    output reg [     82:0] sctl_q1_s8,
    output reg             sctl_q2_valid_s8,
    output reg [     82:0] sctl_q2_s8,
    output reg             sctl_retry_push_s8,
    output reg             sctl_retry_new_s8,
    output reg [      4:0] sctl_retry_slot_s8,
    output reg [      1:0] sctl_hold_kind_s8,
    output reg [      5:0] sctl_hold_idx_s8,
    output reg [      1:0] sctl_hold_gen_s8,
    output reg             sctl_retry_leave_s8,
    output reg             sctl_poison_clear_s8,
    output reg [      7:0] sctl_poison_vec_s8,
    output reg             sctl_ecc_valid_s8,
    output reg             sctl_ecc_uncorr_s8,
    output reg [      3:0] sctl_ecc_bank_s8,
    output reg [ROW_W-1:0] sctl_ecc_row_s8,
    output reg [      6:0] sctl_ecc_syndrome_s8,
    output reg             sctl_ecc_line_valid_s8,
    output reg [     31:0] sctl_ecc_tag_s8,
    output reg             sctl_mshr_ret_s8,
    output reg             sctl_wbt_ret_s8,
    output reg [      1:0] sctl_dop_ret_s8,
    output reg             sctl_retry_ret_s8
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_axi.vh"
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TE_W = BSLC_TE_W_SKEW;
  localparam ST_W = BSLC_TE_W_SKEW + BSLC_TE_CHECK_W;

  integer               b;
  integer               m;

  // OP FIELDS
  wire    [        1:0] lk_src = lk_op_s7[SCTL_OP_SRC_LSB+:2];
  wire    [       47:0] lk_req = lk_op_s7[SCTL_OP_REQ_LSB+:BSLC_REQ_W];
  wire    [        4:0] lk_wslot = lk_op_s7[SCTL_OP_WSLOT_LSB+:5];
  wire                  lk_wfull = lk_op_s7[SCTL_OP_WFULL_BIT];
  wire    [        5:0] lk_ref = lk_op_s7[SCTL_OP_REF_LSB+:SCTL_OP_REF_W];
  wire                  lk_write = (lk_req[BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] == BSLC_OP_WRITE);
  wire                  lk_alloc = lk_req[BSLC_REQ_ALLOC_BIT];
  wire    [        3:0] lk_part = lk_req[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  wire    [        1:0] lk_port = lk_req[BSLC_REQ_PORT_LSB+:BSLC_PORT_W];
  wire    [        6:0] lk_token = lk_req[BSLC_REQ_TOKEN_LSB+:BSLC_TOKEN_W];
  wire    [       31:0] lk_tag = lk_req[BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire                  lk_pass = (lk_src == SCTL_SRC_PASS);

  // TAG ECC
  wire    [16*TE_W-1:0] lk_ent;
  wire    [       15:0] lk_ecc_single;
  wire    [       15:0] lk_ecc_double;
  wire    [   16*7-1:0] lk_syndrome;

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_dec
      bslc_secded_dec #(
          .DATA_W (TE_W),
          .CHECK_W(BSLC_TE_CHECK_W)
      ) u_dec (
          .data      (lk_rdata_s7[ST_W*g+:TE_W]),
          .check     (lk_rdata_s7[ST_W*g+TE_W+:BSLC_TE_CHECK_W]),
          .data_corr (lk_ent[TE_W*g+:TE_W]),
          .err_single(lk_ecc_single[g]),
          .err_double(lk_ecc_double[g]),
          .syndrome  (lk_syndrome[7*g+:7])
      );
    end
  endgenerate

  // COMPARE
  reg [15:0] lk_ent_valid;
  reg [15:0] lk_hit_vec;
  reg [15:0] lk_own;
  reg [15:0] lk_raw_valid;
  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      lk_ent_valid[b] = lk_ent[TE_W*b+BSLC_TE_VALID_BIT] && !lk_ecc_double[b];
      lk_raw_valid[b] = lk_rdata_s7[ST_W*b+BSLC_TE_VALID_BIT];
      lk_hit_vec[b] = lk_ent_valid[b] &&
          (lk_ent[TE_W*b+BSLC_TE_TAG_LSB+:BSLC_TAG_W] == lk_tag) &&
          (lk_ent[TE_W*b+BSLC_TE_EPOCH_BIT] == lk_epoch_s7[b]);
      lk_own[b] = lk_ent_valid[b] && (lk_ent[TE_W*b+BSLC_TE_PART_LSB+:BSLC_PART_W] == lk_part);
    end
  end

  reg [3:0] lk_hit_way;
  always @* begin
    lk_hit_way = 4'd0;
    for (b = 15; b >= 0; b = b - 1) begin
      if (lk_hit_vec[b]) begin
        lk_hit_way = b[3:0];
      end
    end
  end

  wire lk_hit = |lk_hit_vec;
  wire [TE_W-1:0] lk_hit_ent = lk_ent[TE_W*lk_hit_way+:TE_W];
  wire [ROW_W-1:0] lk_hit_row = lk_rows_s7[ROW_W*lk_hit_way+:ROW_W];
  wire lk_hit_dirty = lk_hit_ent[BSLC_TE_DIRTY_BIT];

  // VICTIM CANDIDATES
  // An over-cap partition replaces its own line when one is unlocked. Otherwise
  // invalid unlocked ways come first, then any unlocked way.
  wire [15:0] lk_cand = ~mshr_loc_lock_s7;
  wire [15:0] lk_cand_own = lk_cand & lk_own;
  wire [15:0] lk_cand_inv = lk_cand & ~lk_ent_valid;
  wire [15:0] lk_pool = (over_cap_s7 && |lk_cand_own) ? lk_cand_own :
      (|lk_cand_inv) ? lk_cand_inv : lk_cand;
  wire lk_has_victim = |lk_pool;

  // VICTIM DRAW
  // A random byte is scaled by the pool size, and the set bit of that rank is
  // taken, so every candidate is drawn alike to within 1/256.
  reg [4:0] lk_pool_count;
  reg [4:0] lk_rank;
  reg [3:0] lk_vic_way;
  // The low byte of the product is the fraction that the draw drops.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] lk_scaled = prng_bits * lk_pool_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] lk_pick = lk_scaled[12:8];
  always @* begin
    lk_pool_count = 5'd0;
    for (b = 0; b < 16; b = b + 1) begin
      lk_pool_count = lk_pool_count + {4'd0, lk_pool[b]};
    end
    lk_rank    = 5'd0;
    lk_vic_way = 4'd0;
    for (b = 0; b < 16; b = b + 1) begin
      if (lk_pool[b] && (lk_rank == lk_pick)) begin
        lk_vic_way = b[3:0];
      end
      lk_rank = lk_rank + {4'd0, lk_pool[b]};
    end
  end

  wire [ TE_W-1:0] lk_vic_ent = lk_ent[TE_W*lk_vic_way+:TE_W];
  wire [ROW_W-1:0] lk_vic_row = lk_rows_s7[ROW_W*lk_vic_way+:ROW_W];
  wire             lk_vic_valid = lk_ent_valid[lk_vic_way];
  wire             lk_vic_dirty = lk_vic_valid && lk_vic_ent[BSLC_TE_DIRTY_BIT];

  // HOLDERS
  reg  [      5:0] lk_line_holder;
  reg  [      5:0] lk_loc_holder;
  reg  [      5:0] lk_wbt_holder;
  always @* begin
    lk_line_holder = 6'd0;
    lk_loc_holder  = 6'd0;
    for (m = MSHRS - 1; m >= 0; m = m - 1) begin
      if (mshr_line_match_s7[m]) begin
        lk_line_holder = m[5:0];
      end
      if (mshr_loc_match_s7[m]) begin
        lk_loc_holder = m[5:0];
      end
    end
    lk_wbt_holder = 6'd0;
    for (m = WBTS - 1; m >= 0; m = m - 1) begin
      if (wbt_match_s7[m]) begin
        lk_wbt_holder = m[5:0];
      end
    end
  end

  wire lk_line_locked = |mshr_line_match_s7;
  wire lk_wbt_locked = |wbt_match_s7;
  wire lk_hit_loc_locked = |(lk_hit_vec & mshr_loc_lock_s7);
  wire lk_poisoned = |poison_match_s7;

  // ENTRY BUILDERS
  function [TE_W-1:0] make_entry;
    input valid;
    input dirty;
    input epoch;
    input [3:0] part;
    input [31:0] tag;
    begin
      make_entry = {valid, dirty, epoch, part, tag};
    end
  endfunction

  function [SCTL_Q_W-1:0] make_q;
    input dop;
    input [2:0] kind;
    input [3:0] way;
    input [ROW_W-1:0] row;
    input [4:0] wslot;
    input [1:0] port;
    input [6:0] token;
    input [5:0] mshr;
    input [31:0] tag;
    input dirty;
    input [3:0] part;
    input [1:0] resp;
    input fetch;
    input install;
    input fwd;
    input merge;
    input lock;
    reg [13:0] loc;
    begin
      loc = {{(10 - ROW_W) {1'b0}}, way, row};
      make_q = {
        1'b0,
        lock,
        merge,
        fwd,
        install,
        fetch,
        resp,
        part,
        dirty,
        tag,
        mshr,
        token,
        port,
        wslot,
        loc,
        kind,
        dop
      };
    end
  endfunction

  // DECISION
  reg               lk_act_retry;
  reg               lk_act_squash;
  reg [        1:0] lk_hold_kind;
  reg [        5:0] lk_hold_idx;
  reg [        1:0] lk_hold_gen;
  reg               lk_ev_hit;
  reg               lk_ev_miss;
  reg [       15:0] lk_op_we;
  reg [16*TE_W-1:0] lk_op_entry;
  reg               lk_occ_inc;
  reg [       15:0] lk_op_removed;
  reg               lk_mshr_alloc;
  reg               lk_mshr_install;
  reg               lk_q1_valid;
  reg [       82:0] lk_q1;
  reg               lk_q2_valid;
  reg [       82:0] lk_q2;
  reg               lk_poison_clear;
  reg               lk_pass_release;

  always @* begin
    lk_act_retry    = 1'b0;
    lk_act_squash   = 1'b0;
    lk_hold_kind    = SCTL_HOLD_NONE;
    lk_hold_idx     = 6'd0;
    lk_hold_gen     = 2'd0;
    lk_ev_hit       = 1'b0;
    lk_ev_miss      = 1'b0;
    lk_op_we        = 16'd0;
    lk_op_entry     = {(16 * TE_W) {1'b0}};
    lk_occ_inc      = 1'b0;
    lk_op_removed   = 16'd0;
    lk_mshr_alloc   = 1'b0;
    lk_mshr_install = 1'b0;
    lk_q1_valid     = 1'b0;
    lk_q1           = 83'd0;
    lk_q2_valid     = 1'b0;
    lk_q2           = 83'd0;
    lk_poison_clear = 1'b0;
    lk_pass_release = 1'b0;

    if (lk_pass) begin
      // FAILED-FILL INVALIDATE
      lk_pass_release = 1'b1;
      if (lk_hit) begin
        lk_op_we[lk_hit_way]               = 1'b1;
        lk_op_removed[lk_hit_way]          = 1'b1;
        lk_op_entry[TE_W*lk_hit_way+:TE_W] = {TE_W{1'b0}};
      end
    end else if ((lk_src == SCTL_SRC_REPLAY) && retry_behind_waiting_s7) begin
      lk_act_squash = 1'b1;
    end else if ((lk_src == SCTL_SRC_DEMAND) && retry_match_s7) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_ENTRY;
      lk_hold_idx  = {1'b0, retry_match_slot_s7};
      lk_hold_gen  = retry_match_gen_s7;
    end else if (dopq_lock_s7) begin
      lk_act_retry = 1'b1;
    end else if (lk_line_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_MSHR;
      lk_hold_idx  = lk_line_holder;
      lk_hold_gen  = mshr_gen[2*lk_line_holder+:2];
    end else if (lk_wbt_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_WBT;
      lk_hold_idx  = lk_wbt_holder;
      lk_hold_gen  = wbt_gen[2*lk_wbt_holder+:2];
    end else if ((lk_hit && lk_hit_loc_locked) || (!lk_hit && lk_alloc && !lk_has_victim &&
                                                    !(lk_poisoned && !(lk_write && lk_wfull)))) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_MSHR;
      lk_hold_idx  = lk_loc_holder;
      lk_hold_gen  = mshr_gen[2*lk_loc_holder+:2];
    end else if (lk_poisoned && !(lk_write && lk_wfull)) begin
      // POISONED LINE
      lk_ev_miss = 1'b1;
      lk_q2_valid = 1'b1;
      lk_q2 = make_q(
        1'b1,
        SCTL_DOP_RD_ERR,
        4'd0,
        {ROW_W{1'b0}},
        lk_wslot,
        lk_port,
        lk_token,
        6'd0,
        lk_tag,
        1'b0,
        lk_part,
        BSLC_RESP_SLVERR,
        1'b0,
        1'b0,
        1'b0,
        1'b0,
        1'b0
      );
      lk_q2[SCTL_Q_WRITE_BIT] = lk_write;
    end else if (lk_hit) begin
      // HIT
      lk_ev_hit       = 1'b1;
      lk_q2_valid     = 1'b1;
      lk_poison_clear = lk_poisoned;
      if (lk_write) begin
        lk_op_we[lk_hit_way] = 1'b1;
        lk_op_entry[TE_W*lk_hit_way+:TE_W] = lk_hit_ent | ({{(TE_W - 1) {1'b0}}, 1'b1} <<
                                                              BSLC_TE_DIRTY_BIT);
        lk_q2 = make_q(
          1'b1,
          lk_wfull ? SCTL_DOP_WR_FULL : SCTL_DOP_WR_MERGE,
          lk_hit_way,
          lk_hit_row,
          lk_wslot,
          lk_port,
          lk_token,
          6'd0,
          lk_tag,
          lk_hit_dirty,
          lk_part,
          BSLC_RESP_OKAY,
          1'b0,
          1'b0,
          1'b0,
          1'b0,
          1'b0
        );
      end else begin
        lk_q2 = make_q(
          1'b1,
          SCTL_DOP_RD_HIT,
          lk_hit_way,
          lk_hit_row,
          lk_wslot,
          lk_port,
          lk_token,
          6'd0,
          lk_tag,
          lk_hit_dirty,
          lk_part,
          BSLC_RESP_OKAY,
          1'b0,
          1'b0,
          1'b0,
          1'b0,
          1'b0
        );
      end
    end else if (lk_alloc) begin
      // ALLOCATING MISS
      lk_ev_miss = 1'b1;
      lk_poison_clear = lk_poisoned;
      lk_occ_inc = 1'b1;
      lk_op_we[lk_vic_way] = 1'b1;
      lk_op_removed[lk_vic_way] = lk_vic_valid;
      lk_op_entry[TE_W*lk_vic_way+:TE_W] =
          make_entry(1'b1, lk_write, lk_epoch_s7[lk_vic_way], lk_part, lk_tag);
      if (lk_vic_dirty) begin
        lk_q1_valid = 1'b1;
        lk_q1 = make_q(
          1'b1,
          SCTL_DOP_VICTIM_RD,
          lk_vic_way,
          lk_vic_row,
          lk_wslot,
          lk_port,
          lk_token,
          6'd0,
          lk_vic_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W],
          1'b1,
          lk_vic_ent[BSLC_TE_PART_LSB+:BSLC_PART_W],
          BSLC_RESP_OKAY,
          1'b0,
          1'b0,
          1'b0,
          1'b0,
          1'b1
        );
      end
      lk_q2_valid = 1'b1;
      if (!lk_write) begin
        lk_mshr_alloc = 1'b1;
        lk_mshr_install = 1'b1;
        lk_q2 = make_q(
          1'b0,
          SCTL_DOP_RD_HIT,
          lk_vic_way,
          lk_vic_row,
          lk_wslot,
          lk_port,
          lk_token,
          mshr_free_idx,
          lk_tag,
          1'b0,
          lk_part,
          BSLC_RESP_OKAY,
          1'b1,
          1'b1,
          1'b1,
          1'b0,
          1'b0
        );
      end else if (!lk_wfull) begin
        lk_mshr_alloc = 1'b1;
        lk_mshr_install = 1'b1;
        lk_q2 = make_q(
          1'b1,
          SCTL_DOP_MSHR_LOAD,
          lk_vic_way,
          lk_vic_row,
          lk_wslot,
          lk_port,
          lk_token,
          mshr_free_idx,
          lk_tag,
          1'b0,
          lk_part,
          BSLC_RESP_OKAY,
          1'b1,
          1'b1,
          1'b0,
          1'b1,
          1'b0
        );
      end else begin
        // A full-line write miss needs no MSHR. Its victim read is queued ahead
        // of it and the data ops for one location run in commit order.
        lk_q2 = make_q(
          1'b1,
          SCTL_DOP_WR_FULL,
          lk_vic_way,
          lk_vic_row,
          lk_wslot,
          lk_port,
          lk_token,
          6'd0,
          lk_tag,
          1'b0,
          lk_part,
          BSLC_RESP_OKAY,
          1'b0,
          1'b0,
          1'b0,
          1'b0,
          1'b0
        );
      end
    end else begin
      // NON-ALLOCATING MISS
      lk_ev_miss      = 1'b1;
      lk_q2_valid     = 1'b1;
      lk_poison_clear = lk_poisoned;
      if (!lk_write) begin
        lk_mshr_alloc = 1'b1;
        lk_q2 = make_q(
          1'b0,
          SCTL_DOP_RD_HIT,
          4'd0,
          {ROW_W{1'b0}},
          lk_wslot,
          lk_port,
          lk_token,
          mshr_free_idx,
          lk_tag,
          1'b0,
          lk_part,
          BSLC_RESP_OKAY,
          1'b1,
          1'b0,
          1'b1,
          1'b0,
          1'b0
        );
      end else begin
        lk_q2 = make_q(
          1'b1,
          SCTL_DOP_WR_AROUND,
          4'd0,
          {ROW_W{1'b0}},
          lk_wslot,
          lk_port,
          lk_token,
          6'd0,
          lk_tag,
          1'b0,
          lk_part,
          BSLC_RESP_OKAY,
          1'b0,
          1'b0,
          1'b0,
          1'b0,
          1'b1
        );
      end
    end
  end

  // ECC WRITE-BACK
  // Banks the op does not write get their corrected entry back, or an invalid
  // entry when the error is uncorrectable.
  wire        lk_commit = !lk_act_retry && !lk_act_squash;
  wire [15:0] lk_op_we_final = lk_commit ? lk_op_we : 16'd0;
  wire [15:0] lk_ecc_we = (lk_ecc_single | lk_ecc_double) & ~lk_op_we_final;

  reg  [ 3:0] lk_ecc_bank;
  reg         lk_ecc_any_double;
  always @* begin
    lk_ecc_bank = 4'd0;
    lk_ecc_any_double = |lk_ecc_double;
    for (b = 15; b >= 0; b = b - 1) begin
      if ((lk_ecc_any_double && lk_ecc_double[b]) || (!lk_ecc_any_double && lk_ecc_single[b])) begin
        lk_ecc_bank = b[3:0];
      end
    end
  end

  // COMMIT RECORD
  wire lk_reserved = lk_valid_s7 && !lk_pass;
  wire lk_demand = lk_valid_s7 && (lk_src == SCTL_SRC_DEMAND);
  wire lk_replay = lk_valid_s7 && (lk_src == SCTL_SRC_REPLAY);
  wire lk_q1_use = lk_commit && lk_q1_valid;
  wire lk_q2_use = lk_commit && lk_q2_valid;
  wire lk_q2_dop = lk_q2_use && lk_q2[SCTL_Q_DOP_BIT];
  wire lk_wbt_use = (lk_q1_use && lk_q1[SCTL_Q_LOCK_BIT]) || (lk_q2_use && lk_q2[SCTL_Q_LOCK_BIT]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_valid_s8        <= 1'b0;
      sctl_act_s8          <= SCTL_ACT_COMMIT;
      sctl_ev_hit_s8       <= 1'b0;
      sctl_ev_miss_s8      <= 1'b0;
      sctl_tag_we_s8       <= 16'd0;
      sctl_occ_inc_s8      <= 1'b0;
      sctl_occ_dec_s8      <= 16'd0;
      sctl_mshr_alloc_s8   <= 1'b0;
      sctl_pass_release_s8 <= 1'b0;
      sctl_q1_valid_s8     <= 1'b0;
      sctl_q2_valid_s8     <= 1'b0;
      sctl_retry_push_s8   <= 1'b0;
      sctl_retry_new_s8    <= 1'b0;
      sctl_retry_leave_s8  <= 1'b0;
      sctl_poison_clear_s8 <= 1'b0;
      sctl_ecc_valid_s8    <= 1'b0;
      sctl_mshr_ret_s8     <= 1'b0;
      sctl_wbt_ret_s8      <= 1'b0;
      sctl_dop_ret_s8      <= 2'd0;
      sctl_retry_ret_s8    <= 1'b0;
    end else begin
      sctl_valid_s8 <= lk_valid_s7;
      sctl_act_s8 <= lk_act_squash ? SCTL_ACT_SQUASH : lk_act_retry ? SCTL_ACT_RETRY : SCTL_ACT_COMMIT;
      sctl_ev_hit_s8 <= lk_valid_s7 && lk_commit && lk_ev_hit;
      sctl_ev_miss_s8 <= lk_valid_s7 && lk_commit && lk_ev_miss;
      sctl_tag_we_s8 <= lk_valid_s7 ? (lk_op_we_final | lk_ecc_we) : 16'd0;
      sctl_occ_inc_s8 <= lk_valid_s7 && lk_commit && lk_occ_inc;
      sctl_occ_dec_s8      <= lk_valid_s7 ? ((lk_op_we_final & lk_op_removed) | (lk_ecc_double & lk_raw_valid)) :
          16'd0;
      sctl_mshr_alloc_s8 <= lk_valid_s7 && lk_commit && lk_mshr_alloc;
      sctl_pass_release_s8 <= lk_valid_s7 && lk_pass_release;
      sctl_q1_valid_s8 <= lk_valid_s7 && lk_q1_use;
      sctl_q2_valid_s8 <= lk_valid_s7 && lk_q2_use;
      sctl_retry_push_s8 <= (lk_demand || lk_replay) && lk_act_retry;
      sctl_retry_new_s8 <= lk_demand && lk_act_retry;
      sctl_retry_leave_s8 <= lk_replay && lk_commit;
      sctl_poison_clear_s8 <= lk_valid_s7 && lk_commit && lk_poison_clear;
      sctl_ecc_valid_s8 <= lk_valid_s7 && |(lk_ecc_single | lk_ecc_double);
      sctl_mshr_ret_s8 <= lk_reserved && !(lk_commit && lk_mshr_alloc);
      sctl_wbt_ret_s8 <= lk_reserved && !lk_wbt_use;
      sctl_dop_ret_s8 <= lk_reserved ? (2'd2 - {1'b0, lk_q1_use} - {1'b0, lk_q2_dop}) : 2'd0;
      sctl_retry_ret_s8 <= (lk_demand && !lk_act_retry) || (lk_replay && lk_commit);
    end
  end

  always @(posedge clk) begin
    sctl_req_s8            <= lk_req;
    sctl_wslot_s8          <= lk_wslot;
    sctl_wfull_s8          <= lk_wfull;
    sctl_ref_s8            <= lk_ref;
    sctl_occ_inc_part_s8   <= lk_part;
    sctl_mshr_idx_s8       <= mshr_free_idx;
    sctl_mshr_way_s8       <= lk_vic_way;
    sctl_mshr_row_s8       <= lk_vic_row;
    sctl_mshr_install_s8   <= lk_mshr_install;
    sctl_q1_s8             <= lk_q1;
    sctl_q2_s8             <= lk_q2;
    sctl_retry_slot_s8     <= (lk_src == SCTL_SRC_REPLAY) ? lk_ref[4:0] : retry_free_slot;
    sctl_hold_kind_s8      <= lk_hold_kind;
    sctl_hold_idx_s8       <= lk_hold_idx;
    sctl_hold_gen_s8       <= lk_hold_gen;
    sctl_poison_vec_s8     <= poison_match_s7;
    sctl_ecc_uncorr_s8     <= lk_ecc_any_double;
    sctl_ecc_bank_s8       <= lk_ecc_bank;
    sctl_ecc_row_s8        <= lk_rows_s7[ROW_W*lk_ecc_bank+:ROW_W];
    sctl_ecc_syndrome_s8   <= lk_syndrome[7*lk_ecc_bank+:7];
    sctl_ecc_line_valid_s8 <= !lk_ecc_any_double;
    sctl_ecc_tag_s8        <= lk_ent[TE_W*lk_ecc_bank+BSLC_TE_TAG_LSB+:BSLC_TAG_W];
    for (b = 0; b < 16; b = b + 1) begin
      sctl_occ_dec_part_s8[4*b+:4] <= lk_ecc_double[b] ? lk_rdata_s7[ST_W*b+BSLC_TE_PART_LSB+:4] :
          lk_ent[TE_W*b+BSLC_TE_PART_LSB+:4];
      if (lk_op_we_final[b]) begin
        sctl_tag_entry_s8[TE_W*b+:TE_W] <= lk_op_entry[TE_W*b+:TE_W];
      end else if (lk_ecc_double[b]) begin
        sctl_tag_entry_s8[TE_W*b+:TE_W] <= {TE_W{1'b0}};
      end else begin
        sctl_tag_entry_s8[TE_W*b+:TE_W] <= lk_ent[TE_W*b+:TE_W];
      end
    end
  end

endmodule
