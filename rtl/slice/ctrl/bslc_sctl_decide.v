// Lock resolution and the S7 decision, registered as the S8 commit record.
module bslc_sctl_decide #(
    parameter SLICE = 0,
    parameter ROW_W = 10,
    parameter MSHRS = 64,
    parameter WBTS  = 64
) (
    input clk,
    input rst_n,

    // S7 op
    input                lk_valid_s7,
    input [       103:0] lk_op_s7,
    input [16*ROW_W-1:0] lk_rows_s7,
    input [        15:0] lk_epoch_s7,
    input [        15:0] lk_fixed_s7,
    input [    16*5-1:0] lk_owner_s7,
    input                kc_epoch,
    input                loss,

    // tag entries, stopped row and victim draw
    input [16*46-1:0] lk_rdata_s7,
    input [     15:0] trk_loc_lock_s7,
    input [     15:0] mnt_loc_lock_s7,
    input [     15:0] stop_vec_s7,
    input             over_cap_s7,
    input [      7:0] prng_bits,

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
    input [       15:0] trk_line_match_s7,
    input [       15:0] trk_loc_match_s7,
    input [       31:0] trk_gen,
    input [       15:0] trk_dirty,
    input [ ROW_W-1:0]  cap_row,
    input [       10:0] stop_row_s7,

    // maintenance operation fields
    input [ 1:0] mnt_cur_op,
    input [ 1:0] mnt_cur_scope,
    input [ 3:0] mnt_cur_part,
    input [33:0] mnt_cur_lo,
    input [33:0] mnt_cur_hi,

    // S8 commit record
    output reg             sctl_valid_s8,
    output reg [     47:0] sctl_req_s8,
    output reg [      4:0] sctl_wslot_s8,
    output reg             sctl_wfull_s8,
    output reg [      5:0] sctl_ref_s8,
    output     [      1:0] sctl_act_s8,
    output                 sctl_ev_hit_s8,
    output                 sctl_ev_miss_s8,
    output     [     15:0] sctl_tag_we_s8,
    output reg [16*39-1:0] sctl_tag_entry_s8,
    output reg [ 16*5-1:0] sctl_owner_s8,
    output                 sctl_mshr_alloc_s8,
    output reg [      5:0] sctl_mshr_idx_s8,
    output reg [      3:0] sctl_mshr_way_s8,
    output reg [ROW_W-1:0] sctl_mshr_row_s8,
    output reg             sctl_mshr_install_s8,
    output                 sctl_pass_release_s8,
    output                 sctl_q1_valid_s8,
    output reg [    101:0] sctl_q1_s8,
    output                 sctl_q2_valid_s8,
    output reg [    101:0] sctl_q2_s8,
    output                 sctl_retry_push_s8,
    output                 sctl_retry_new_s8,
    output reg [      4:0] sctl_retry_slot_s8,
    output     [      2:0] sctl_hold_kind_s8,
    output reg [     10:0] sctl_hold_idx_s8,
    output reg [      1:0] sctl_hold_gen_s8,
    output                 sctl_retry_leave_s8,
    output                 sctl_poison_clear_s8,
    output reg [      7:0] sctl_poison_vec_s8,
    output reg             sctl_ecc_valid_s8,
    output reg             sctl_ecc_uncorr_s8,
    output reg [      3:0] sctl_ecc_bank_s8,
    output reg [ROW_W-1:0] sctl_ecc_row_s8,
    output reg [      6:0] sctl_ecc_syndrome_s8,
    output reg             sctl_ecc_line_valid_s8,
    output reg [     31:0] sctl_ecc_tag_s8,
    output                 sctl_mshr_ret_s8,
    output                 sctl_wbt_ret_s8,
    output     [      1:0] sctl_dop_ret_s8,
    output                 sctl_retry_ret_s8,
    output                 sctl_cap_commit_s8,
    output reg [     15:0] sctl_cap_vec_s8,
    output                 sctl_move_commit_s8,
    output                 sctl_move_fail_s8,
    output                 sctl_swap_wr_s8,
    output reg [      3:0] sctl_swap_wr_trk_s8,
    output                 sctl_pass_again_s8,
    output                 sctl_cap_retry_s8,

    // invalidating pass of a failed fill
    output sctl_inval_release_s8,
    output sctl_inval_again_s8,

    // maintenance and redirty results
    output                 sctl_mnt_res_valid_s8,
    output                 sctl_mnt_res_again_s8,
    output reg [      2:0] sctl_mnt_res_kind_s8,
    output reg [      3:0] sctl_mnt_res_bank_s8,
    output reg [     15:0] sctl_mnt_res_pend_s8,
    output                 sctl_mnt_res_wb_s8,
    output                 sctl_mnt_res_lock_s8,
    output reg [      3:0] sctl_mnt_lock_bank_s8,
    output reg [ROW_W-1:0] sctl_mnt_lock_row_s8,
    output reg [     31:0] sctl_mnt_lock_tag_s8,
    output                 sctl_wbt_release_s8,
    output                 sctl_wbt_again_s8
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_axi.vh"
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TE_W = BSLC_TE_W_SKEW;

  integer b;
  integer m;

  // OP FIELDS
  wire [ 1:0] lk_src = lk_op_s7[SCTL_OP_SRC_LSB+:2];
  wire [47:0] lk_req = lk_op_s7[SCTL_OP_REQ_LSB+:BSLC_REQ_W];
  wire [ 4:0] lk_wslot = lk_op_s7[SCTL_OP_WSLOT_LSB+:5];
  wire        lk_wfull = lk_op_s7[SCTL_OP_WFULL_BIT];
  wire [ 5:0] lk_ref = lk_op_s7[SCTL_OP_REF_LSB+:SCTL_OP_REF_W];
  wire        lk_write = (lk_req[BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] == BSLC_OP_WRITE);
  wire        lk_alloc = lk_req[BSLC_REQ_ALLOC_BIT];
  wire [ 3:0] lk_part = lk_req[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  wire [ 1:0] lk_port = lk_req[BSLC_REQ_PORT_LSB+:BSLC_PORT_W];
  wire [ 6:0] lk_token = lk_req[BSLC_REQ_TOKEN_LSB+:BSLC_TOKEN_W];
  wire [31:0] lk_tag = lk_req[BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire        lk_pass = (lk_src == SCTL_SRC_PASS);
  wire [ 2:0] lk_sub = lk_op_s7[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire        lk_inval = lk_pass && (lk_sub == SCTL_PASS_INVAL);
  wire        lk_redirty = lk_pass && (lk_sub == SCTL_PASS_REDIRTY);
  wire        lk_mnt = lk_pass && !lk_inval && !lk_redirty;
  wire        lk_reloc = (lk_src == SCTL_SRC_RELOC);
  wire        lk_capture = lk_reloc && lk_op_s7[SCTL_OP_CAPTURE_BIT];
  wire        lk_move = lk_reloc && !lk_op_s7[SCTL_OP_CAPTURE_BIT];
  wire [ 3:0] lk_trk = lk_ref[3:0];

  // TAG CHECK
  wire [16*TE_W-1:0] lk_ent;
  wire [16*TE_W-1:0] lk_corr;
  wire [      15:0] lk_ent_valid;
  wire [      15:0] lk_ecc_single;
  wire [      15:0] lk_ecc_double;
  wire [  16*7-1:0] lk_syndrome;
  wire [      15:0] lk_hit_vec;
  wire              lk_hit;
  wire [       3:0] lk_hit_way;
  wire [  TE_W-1:0] lk_hit_ent;
  wire [ ROW_W-1:0] lk_hit_row;
  wire              lk_has_victim;
  wire              lk_any_unlocked;
  wire [       3:0] lk_vic_way;
  wire [      15:0] lk_vic_vec;
  wire [      15:0] lk_move_bank;
  // The victim's valid, dirty and epoch bits arrive apart.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  TE_W-1:0] lk_vic_ent;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ ROW_W-1:0] lk_vic_row;
  wire              lk_vic_dirty;

  bslc_sctl_lookup #(
      .ROW_W(ROW_W)
  ) u_lookup (
      .lk_op_s7        (lk_op_s7),
      .lk_rows_s7      (lk_rows_s7),
      .lk_epoch_s7     (lk_epoch_s7),
      .lk_fixed_s7     (lk_fixed_s7),
      .lk_rdata_s7     (lk_rdata_s7),
      .kc_epoch        (kc_epoch),
      .mshr_loc_lock_s7(mshr_loc_lock_s7),
      .trk_loc_lock_s7 (trk_loc_lock_s7),
      .mnt_loc_lock_s7 (mnt_loc_lock_s7),
      .stop_vec_s7     (stop_vec_s7),
      .over_cap_s7     (over_cap_s7),
      .prng_bits       (prng_bits),
      .lk_ent          (lk_ent),
      .lk_corr         (lk_corr),
      .lk_ent_valid    (lk_ent_valid),
      .lk_ecc_single   (lk_ecc_single),
      .lk_ecc_double   (lk_ecc_double),
      .lk_syndrome     (lk_syndrome),
      .lk_hit_vec      (lk_hit_vec),
      .lk_hit          (lk_hit),
      .lk_hit_way      (lk_hit_way),
      .lk_hit_ent      (lk_hit_ent),
      .lk_hit_row      (lk_hit_row),
      .lk_has_victim   (lk_has_victim),
      .lk_any_unlocked (lk_any_unlocked),
      .lk_vic_way      (lk_vic_way),
      .lk_vic_vec      (lk_vic_vec),
      .lk_move_bank    (lk_move_bank),
      .lk_vic_ent      (lk_vic_ent),
      .lk_vic_row      (lk_vic_row),
      .lk_vic_dirty    (lk_vic_dirty)
  );

  // HOLDERS
  reg  [ 5:0] lk_line_holder;
  reg  [ 5:0] lk_loc_holder;
  reg  [ 5:0] lk_wbt_holder;
  reg  [ 3:0] lk_trk_line_holder;
  reg  [ 3:0] lk_trk_loc_holder;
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
    lk_trk_line_holder = 4'd0;
    lk_trk_loc_holder  = 4'd0;
    for (m = 15; m >= 0; m = m - 1) begin
      if (trk_line_match_s7[m]) begin
        lk_trk_line_holder = m[3:0];
      end
      if (trk_loc_match_s7[m]) begin
        lk_trk_loc_holder = m[3:0];
      end
    end
  end

  wire lk_line_locked = |mshr_line_match_s7;
  wire lk_wbt_locked = |wbt_match_s7;
  wire lk_trk_locked = |trk_line_match_s7;
  wire lk_hit_loc_locked = |(lk_hit_vec & mshr_loc_lock_s7);
  wire lk_poisoned = |poison_match_s7;

  // MAINTENANCE AND REDIRTY PASSES
  wire                  mn_again;
  wire [          15:0] mn_we;
  wire [  16*TE_W-1:0]  mn_entry;
  wire                  mn_q1_valid;
  wire [SCTL_Q_W-1:0]   mn_q1;
  wire [          15:0] mn_pend;
  wire                  mn_poison_clear;
  wire                  mn_lock;
  wire [           3:0] mn_lock_bank;
  wire [     ROW_W-1:0] mn_lock_row;
  wire [          31:0] mn_lock_tag;

  bslc_sctl_decide_mnt #(
      .SLICE(SLICE),
      .ROW_W(ROW_W)
  ) u_decide_mnt (
      .lk_op_s7        (lk_op_s7),
      .lk_ent          (lk_ent),
      .lk_ent_valid    (lk_ent_valid),
      .lk_hit          (lk_hit),
      .lk_hit_vec      (lk_hit_vec),
      .lk_hit_way      (lk_hit_way),
      .lk_hit_ent      (lk_hit_ent),
      .lk_hit_row      (lk_hit_row),
      .line_locked     (lk_line_locked),
      .wbt_locked      (lk_wbt_locked),
      .trk_locked      (lk_trk_locked),
      .dopq_locked     (dopq_lock_s7),
      .hit_loc_locked  (lk_hit_loc_locked),
      .mshr_loc_lock_s7(mshr_loc_lock_s7),
      .trk_loc_lock_s7 (trk_loc_lock_s7),
      .stop_vec_s7     (stop_vec_s7),
      .cur_op          (mnt_cur_op),
      .cur_scope       (mnt_cur_scope),
      .cur_part        (mnt_cur_part),
      .cur_lo          (mnt_cur_lo),
      .cur_hi          (mnt_cur_hi),
      .mn_again        (mn_again),
      .mn_we           (mn_we),
      .mn_entry        (mn_entry),
      .mn_q1_valid     (mn_q1_valid),
      .mn_q1           (mn_q1),
      .mn_pend         (mn_pend),
      .mn_poison_clear (mn_poison_clear),
      .mn_lock         (mn_lock),
      .mn_lock_bank    (mn_lock_bank),
      .mn_lock_row     (mn_lock_row),
      .mn_lock_tag     (mn_lock_tag)
  );

  // While lost dirty data is flagged, a miss other than a full-line write
  // answers with an error, because memory may hold a stale copy of the line.
  wire lk_err_miss = !(lk_write && lk_wfull) && (lk_poisoned || (loss && !lk_hit));

  // The S7 hit must be unique, and a move never finds its line elsewhere.
  // Capture takes every valid entry of the current key in the row.
  wire [15:0] lk_cap_vec;
  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_cap
      assign lk_cap_vec[g] = lk_ent_valid[g] && (lk_ent[TE_W*g+BSLC_TE_EPOCH_BIT] == kc_epoch);
    end
  endgenerate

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

  function [13:0] make_loc;
    input [3:0] way;
    input [ROW_W-1:0] row;
    begin
      make_loc = {{(10 - ROW_W) {1'b0}}, way, row};
    end
  endfunction

  function [SCTL_Q_W-1:0] make_q;
    input dop;
    input [3:0] kind;
    input [13:0] loc;
    input [5:0] mshr;
    input [31:0] tag;
    input dirty;
    input [3:0] part;
    input [4:0] flags;  // lock, merge, forward, install, fetch
    begin
      make_q = {SCTL_Q_W{1'b0}};
      make_q[SCTL_Q_DOP_BIT] = dop;
      make_q[SCTL_Q_KIND_LSB+:SCTL_Q_KIND_W] = kind;
      make_q[SCTL_Q_LOC_LSB+:14] = loc;
      make_q[SCTL_Q_MSHR_LSB+:6] = mshr;
      make_q[SCTL_Q_TAG_LSB+:32] = tag;
      make_q[SCTL_Q_DIRTY_BIT] = dirty;
      make_q[SCTL_Q_PART_LSB+:4] = part;
      make_q[SCTL_Q_RESP_LSB+:2] = BSLC_RESP_OKAY;
      make_q[SCTL_Q_FETCH_BIT] = flags[0];
      make_q[SCTL_Q_INSTALL_BIT] = flags[1];
      make_q[SCTL_Q_FWD_BIT] = flags[2];
      make_q[SCTL_Q_MERGE_BIT] = flags[3];
      make_q[SCTL_Q_LOCK_BIT] = flags[4];
    end
  endfunction

  localparam [4:0] Q_PLAIN = 5'b00000;
  localparam [4:0] Q_LOCK = 5'b10000;
  localparam [4:0] Q_READ_FILL = 5'b00111;
  localparam [4:0] Q_MERGE_FILL = 5'b01011;
  localparam [4:0] Q_READ_AROUND = 5'b00101;

  // The request's slot, port and token ride in every entry.
  reg [SCTL_Q_W-1:0] lk_q_base;
  always @* begin
    lk_q_base = {SCTL_Q_W{1'b0}};
    lk_q_base[SCTL_Q_WSLOT_LSB+:5] = lk_wslot;
    lk_q_base[SCTL_Q_PORT_LSB+:2] = lk_port;
    lk_q_base[SCTL_Q_TOKEN_LSB+:7] = lk_token;
  end

  wire [13:0] lk_hit_loc = make_loc(lk_hit_way, lk_hit_row);
  wire [13:0] lk_vic_loc = make_loc(lk_vic_way, lk_vic_row);
  wire [13:0] lk_src_loc = make_loc(lk_trk, lk_rows_s7[ROW_W*lk_trk+:ROW_W]);
  wire [13:0] lk_swap_loc = make_loc(lk_trk_line_holder, cap_row);
  wire [TE_W-1:0] lk_dirty_bit = {{(TE_W - 1) {1'b0}}, 1'b1} << BSLC_TE_DIRTY_BIT;

  // DECISION
  reg                        lk_act_retry;
  reg                        lk_act_squash;
  reg [SCTL_HOLD_KIND_W-1:0] lk_hold_kind;
  reg [ SCTL_HOLD_IDX_W-1:0] lk_hold_idx;
  reg [                 1:0] lk_hold_gen;
  reg                        lk_ev_hit;
  reg                        lk_ev_miss;
  reg [                15:0] lk_op_we;
  reg                        lk_mshr_alloc;
  reg                        lk_mshr_install;
  reg                        lk_q1_valid;
  reg [        SCTL_Q_W-1:0] lk_q1;
  reg                        lk_q2_valid;
  reg [        SCTL_Q_W-1:0] lk_q2;
  reg                        lk_poison_clear;
  reg                        lk_swap_wr;
  reg                        lk_vic_use;  // the op writes the drawn victim
  reg                        lk_q2_vic_loc;
  reg                        lk_q2_vic_loc2;

  always @* begin
    lk_act_retry    = 1'b0;
    lk_act_squash   = 1'b0;
    lk_hold_kind    = SCTL_HOLD_NONE;
    lk_hold_idx     = {SCTL_HOLD_IDX_W{1'b0}};
    lk_hold_gen     = 2'd0;
    lk_ev_hit       = 1'b0;
    lk_ev_miss      = 1'b0;
    lk_op_we        = 16'd0;
    lk_mshr_alloc   = 1'b0;
    lk_mshr_install = 1'b0;
    lk_q1_valid     = 1'b0;
    lk_q1           = {SCTL_Q_W{1'b0}};
    lk_q2_valid     = 1'b0;
    lk_q2           = {SCTL_Q_W{1'b0}};
    lk_poison_clear = 1'b0;
    lk_swap_wr      = 1'b0;
    lk_vic_use      = 1'b0;
    lk_q2_vic_loc   = 1'b0;
    lk_q2_vic_loc2  = 1'b0;

    if (lk_inval) begin
      // FAILED-FILL INVALIDATE
      if (lk_hit) begin
        lk_op_we = lk_hit_vec;
      end
    end else if (lk_pass) begin
      // MAINTENANCE AND REDIRTY
      // A pass that must go again is returned to its source, never to the
      // retry structure.
      lk_act_retry    = mn_again;
      lk_op_we        = mn_we;
      lk_q1_valid     = mn_q1_valid;
      lk_q1           = mn_q1;
      lk_poison_clear = mn_poison_clear;
    end else if (lk_capture) begin
      // ROW CAPTURE
      // Trackers are taken at S8 and nothing is written but ECC repairs.
    end else if (lk_move) begin
      // DESTINATION PASS
      // The destination is written and the source cleared in one commit, and
      // the data side is told to read the source into the swap entry. A
      // pass without a candidate is sent again later by its tracker.
      if (lk_has_victim) begin
        lk_op_we = lk_move_bank;
        lk_vic_use = 1'b1;
        lk_q2_valid = 1'b1;
        lk_q2 = make_q(1'b1, SCTL_DOP_SWAP_RD, lk_src_loc, 6'd0, lk_tag, trk_dirty[lk_trk],
                       lk_part, Q_PLAIN);
        lk_q2[SCTL_Q_TRK_LSB+:4] = lk_trk;
        lk_q2_vic_loc2 = 1'b1;
      end
    end else if ((lk_src == SCTL_SRC_REPLAY) && retry_behind_waiting_s7) begin
      lk_act_squash = 1'b1;
    end else if ((lk_src == SCTL_SRC_DEMAND) && retry_match_s7) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_ENTRY;
      lk_hold_idx  = {6'd0, retry_match_slot_s7};
      lk_hold_gen  = retry_match_gen_s7;
    end else if (dopq_lock_s7) begin
      lk_act_retry = 1'b1;
    end else if (lk_line_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_MSHR;
      lk_hold_idx  = {5'd0, lk_line_holder};
      lk_hold_gen  = mshr_gen[2*lk_line_holder+:2];
    end else if (lk_wbt_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_WBT;
      lk_hold_idx  = {5'd0, lk_wbt_holder};
      lk_hold_gen  = wbt_gen[2*lk_wbt_holder+:2];
    end else if (lk_trk_locked && lk_write) begin
      // WRITE TO A LINE IN MOTION
      // The write merges at the source location ahead of the source read and
      // is acknowledged by the data side, so it never waits for the move. It
      // carries the line's dirty state, so a clean line is refetched.
      lk_ev_hit   = 1'b1;
      lk_swap_wr  = 1'b1;
      lk_q2_valid = 1'b1;
      lk_q2 = make_q(1'b1, SCTL_DOP_SWAP_WR, lk_swap_loc, 6'd0, lk_tag,
                     trk_dirty[lk_trk_line_holder], lk_part, Q_PLAIN);
      lk_q2[SCTL_Q_TRK_LSB+:4] = lk_trk_line_holder;
      lk_q2[SCTL_Q_WRITE_BIT] = 1'b1;
    end else if (lk_trk_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_TRK_LINE;
      lk_hold_idx  = {7'd0, lk_trk_line_holder};
      lk_hold_gen  = trk_gen[2*lk_trk_line_holder+:2];
    end else if ((lk_hit && lk_hit_loc_locked) || (!lk_hit && lk_alloc && !lk_has_victim &&
                                                    !lk_err_miss)) begin
      lk_act_retry = 1'b1;
      if (lk_hit || (mshr_loc_lock_s7 != 16'd0)) begin
        lk_hold_kind = SCTL_HOLD_MSHR;
        lk_hold_idx  = {5'd0, lk_loc_holder};
        lk_hold_gen  = mshr_gen[2*lk_loc_holder+:2];
      end else if (trk_loc_match_s7 != 16'd0) begin
        lk_hold_kind = SCTL_HOLD_TRK_FREE;
        lk_hold_idx  = {7'd0, lk_trk_loc_holder};
        lk_hold_gen  = trk_gen[2*lk_trk_loc_holder+:2];
      end else if (lk_any_unlocked) begin
        lk_hold_kind = SCTL_HOLD_ROW;
        lk_hold_idx  = stop_row_s7;
      end
    end else if (lk_err_miss) begin
      // POISONED LINE OR LOST DATA
      lk_ev_miss = 1'b1;
      lk_q2_valid = 1'b1;
      lk_q2 = make_q(1'b1, SCTL_DOP_RD_ERR, 14'd0, 6'd0, lk_tag, 1'b0, lk_part, Q_PLAIN);
      lk_q2[SCTL_Q_RESP_LSB+:2] = BSLC_RESP_SLVERR;
      lk_q2[SCTL_Q_WRITE_BIT] = lk_write;
    end else if (lk_hit) begin
      // HIT
      lk_ev_hit       = 1'b1;
      lk_q2_valid     = 1'b1;
      lk_poison_clear = lk_poisoned;
      if (lk_write) begin
        lk_op_we = lk_hit_vec;
        lk_q2 = make_q(1'b1, lk_wfull ? SCTL_DOP_WR_FULL : SCTL_DOP_WR_MERGE, lk_hit_loc, 6'd0,
                       lk_tag, lk_hit_ent[BSLC_TE_DIRTY_BIT], lk_part, Q_PLAIN);
      end else begin
        lk_q2 = make_q(1'b1, SCTL_DOP_RD_HIT, lk_hit_loc, 6'd0, lk_tag,
                       lk_hit_ent[BSLC_TE_DIRTY_BIT], lk_part, Q_PLAIN);
      end
    end else if (lk_alloc) begin
      // ALLOCATING MISS
      lk_ev_miss = 1'b1;
      lk_poison_clear = lk_poisoned;
      lk_vic_use = 1'b1;
      lk_q2_valid = 1'b1;
      lk_q2_vic_loc = 1'b1;
      if (!lk_write) begin
        lk_mshr_alloc = 1'b1;
        lk_mshr_install = 1'b1;
        lk_q2 = make_q(1'b0, SCTL_DOP_RD_HIT, 14'd0, mshr_free_idx, lk_tag, 1'b0, lk_part,
                       Q_READ_FILL);
      end else if (!lk_wfull) begin
        lk_mshr_alloc = 1'b1;
        lk_mshr_install = 1'b1;
        lk_q2 = make_q(1'b1, SCTL_DOP_MSHR_LOAD, 14'd0, mshr_free_idx, lk_tag, 1'b0, lk_part,
                       Q_MERGE_FILL);
      end else begin
        // A full-line write miss needs no MSHR. Its victim read is queued ahead
        // of it and the data ops for one location run in commit order.
        lk_q2 = make_q(1'b1, SCTL_DOP_WR_FULL, 14'd0, 6'd0, lk_tag, 1'b0, lk_part, Q_PLAIN);
      end
    end else begin
      // NON-ALLOCATING MISS
      lk_ev_miss      = 1'b1;
      lk_q2_valid     = 1'b1;
      lk_poison_clear = lk_poisoned;
      if (!lk_write) begin
        lk_mshr_alloc = 1'b1;
        lk_q2 = make_q(1'b0, SCTL_DOP_RD_HIT, 14'd0, mshr_free_idx, lk_tag, 1'b0, lk_part,
                       Q_READ_AROUND);
      end else begin
        lk_q2 = make_q(1'b1, SCTL_DOP_WR_AROUND, 14'd0, 6'd0, lk_tag, 1'b0, lk_part, Q_LOCK);
      end
    end
  end

  // VICTIM MERGE
  // The drawn victim arrives last, so its write enable, its victim read and
  // its location in the main op join the decision here. Whether a victim
  // read is queued, which needs the victim's dirty bit, is settled at S8.
  wire [SCTL_Q_W-1:0] lk_vic_loc_q = {{(SCTL_Q_W - 14) {1'b0}}, lk_vic_loc};
  wire [SCTL_Q_W-1:0] lk_vic_q1 = make_q(1'b1, SCTL_DOP_VICTIM_RD, lk_vic_loc, 6'd0,
                                         lk_vic_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W], 1'b1,
                                         lk_vic_ent[BSLC_TE_PART_LSB+:BSLC_PART_W], Q_LOCK);
  wire [SCTL_Q_W-1:0] lk_q1_all = lk_vic_use ? lk_vic_q1 : lk_q1;
  wire [SCTL_Q_W-1:0] lk_q2_all = lk_q2 |
      ({SCTL_Q_W{lk_q2_vic_loc}} & (lk_vic_loc_q << SCTL_Q_LOC_LSB)) |
      ({SCTL_Q_W{lk_q2_vic_loc2}} & (lk_vic_loc_q << SCTL_Q_LOC2_LSB));
  wire [15:0] lk_op_we_all = lk_op_we | (lk_vic_use ? lk_vic_vec : 16'd0);

  // BANK ENTRIES
  // Each bank gets the entry the op would write there, worked out without
  // the victim draw, so only the write enables wait for the draw. Banks that
  // are not written keep the stored entry, which a row capture takes.
  reg [16*TE_W-1:0] lk_bank_entry;
  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      if (lk_pass && !lk_inval) begin
        lk_bank_entry[TE_W*b+:TE_W] = mn_entry[TE_W*b+:TE_W];
      end else if (lk_inval || (lk_move && lk_move_bank[b])) begin
        lk_bank_entry[TE_W*b+:TE_W] = {TE_W{1'b0}};
      end else if (lk_move) begin
        lk_bank_entry[TE_W*b+:TE_W] =
            make_entry(1'b1, trk_dirty[lk_trk], lk_epoch_s7[b], lk_part, lk_tag);
      end else if (lk_capture) begin
        // A capture carries tag 0, so it can match line 0 and must not take
        // the hit path.
        lk_bank_entry[TE_W*b+:TE_W] = lk_ent[TE_W*b+:TE_W];
      end else if (lk_hit) begin
        lk_bank_entry[TE_W*b+:TE_W] = lk_ent[TE_W*b+:TE_W] | lk_dirty_bit;
      end else begin
        lk_bank_entry[TE_W*b+:TE_W] = make_entry(1'b1, lk_write, lk_epoch_s7[b], lk_part, lk_tag);
      end
    end
  end

  // ERROR REPORT
  wire        lk_commit = !lk_act_retry && !lk_act_squash;
  wire [15:0] lk_op_we_final = lk_commit ? lk_op_we_all : 16'd0;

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

  // The reported line counts only when no entry had a double error, so its
  // tag is taken from the lowest bank with a single error without waiting
  // for the double-error vector.
  reg [          15:0] lk_ecc_first;
  reg                  lk_ecc_below;
  reg [BSLC_TAG_W-1:0] lk_ecc_tag;
  always @* begin
    lk_ecc_below = 1'b0;
    lk_ecc_tag   = {BSLC_TAG_W{1'b0}};
    for (b = 0; b < 16; b = b + 1) begin
      lk_ecc_first[b] = lk_ecc_single[b] && !lk_ecc_below;
      lk_ecc_below    = lk_ecc_below || lk_ecc_single[b];
      lk_ecc_tag      = lk_ecc_tag |
          ({BSLC_TAG_W{lk_ecc_first[b]}} & lk_corr[TE_W*b+BSLC_TE_TAG_LSB+:BSLC_TAG_W]);
    end
  end

  // COMMIT RECORD
  // Demands and replays hold an MSHR, a writeback tracker and two queue
  // entries from S0. Destination passes hold the last two. Whatever the
  // commit does not use goes back at S8.
  wire lk_demand = lk_valid_s7 && (lk_src == SCTL_SRC_DEMAND);
  wire lk_replay = lk_valid_s7 && (lk_src == SCTL_SRC_REPLAY);
  wire lk_held_mshr = lk_demand || lk_replay;
  wire lk_held_data = lk_held_mshr || (lk_valid_s7 && lk_move) ||
      (lk_valid_s7 && lk_mnt && lk_ref[0]);
  wire lk_q1_use = lk_commit && lk_q1_valid;  // a victim read is added at S8
  wire lk_q2_use = lk_commit && lk_q2_valid;
  wire lk_q2_dop = lk_q2_use && lk_q2[SCTL_Q_DOP_BIT];
  wire lk_wbt_use = (lk_q1_use && lk_q1[SCTL_Q_LOCK_BIT]) || (lk_q2_use && lk_q2[SCTL_Q_LOCK_BIT]);
  wire [15:0] lk_ecc_err = lk_ecc_single | lk_ecc_double;

  // The decision and the replay flag are registered apart. An op that read
  // an entry with a nonzero syndrome drops its decision at S8, writes the
  // repairs and goes round again, so the replay sees the corrected entries.
  // Its own write enables are dropped here already, because the replay flag
  // at S8 would otherwise fan out into the bank enables and the occupancy
  // counters.
  wire lk_ecc_any = |lk_ecc_err;
  reg                        dc_replay_q;
  reg [                 1:0] dc_act_q;
  reg                        dc_ev_hit_q;
  reg                        dc_ev_miss_q;
  reg [                15:0] dc_op_we_q;
  reg [                15:0] dc_err_q;
  reg                        dc_mshr_alloc_q;
  reg                        dc_pass_q;
  reg                        dc_q1_use_q;
  reg                        dc_q2_use_q;
  reg                        dc_q2_dop_q;
  reg                        dc_vic_q1_q;
  reg                        dc_vic_dirty_q;
  reg                        dc_demand_q;
  reg                        dc_replay_src_q;
  reg                        dc_retry_q;
  reg                        dc_commit_q;
  reg [SCTL_HOLD_KIND_W-1:0] dc_hold_kind_q;
  reg                        dc_poison_clear_q;
  reg                        dc_held_mshr_q;
  reg                        dc_held_data_q;
  reg                        dc_mshr_used_q;
  reg                        dc_wbt_used_q;
  reg                        dc_capture_q;
  reg                        dc_move_q;
  reg                        dc_move_ok_q;
  reg                        dc_swap_wr_q;
  reg                        dc_inval_q;
  reg                        dc_mnt_q;
  reg                        dc_redirty_q;
  reg                        dc_lock_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_valid_s8     <= 1'b0;
      sctl_ecc_valid_s8 <= 1'b0;
      dc_replay_q       <= 1'b0;
      dc_act_q          <= SCTL_ACT_COMMIT;
      dc_ev_hit_q       <= 1'b0;
      dc_ev_miss_q      <= 1'b0;
      dc_op_we_q        <= 16'd0;
      dc_err_q          <= 16'd0;
      dc_mshr_alloc_q   <= 1'b0;
      dc_pass_q         <= 1'b0;
      dc_q1_use_q       <= 1'b0;
      dc_q2_use_q       <= 1'b0;
      dc_q2_dop_q       <= 1'b0;
      dc_vic_q1_q       <= 1'b0;
      dc_vic_dirty_q    <= 1'b0;
      dc_demand_q       <= 1'b0;
      dc_replay_src_q   <= 1'b0;
      dc_retry_q        <= 1'b0;
      dc_commit_q       <= 1'b0;
      dc_hold_kind_q    <= SCTL_HOLD_NONE;
      dc_poison_clear_q <= 1'b0;
      dc_held_mshr_q    <= 1'b0;
      dc_held_data_q    <= 1'b0;
      dc_mshr_used_q    <= 1'b0;
      dc_wbt_used_q     <= 1'b0;
      dc_capture_q      <= 1'b0;
      dc_move_q         <= 1'b0;
      dc_move_ok_q      <= 1'b0;
      dc_swap_wr_q      <= 1'b0;
      dc_inval_q        <= 1'b0;
      dc_mnt_q          <= 1'b0;
      dc_redirty_q      <= 1'b0;
      dc_lock_q         <= 1'b0;
    end else begin
      sctl_valid_s8     <= lk_valid_s7;
      sctl_ecc_valid_s8 <= lk_valid_s7 && lk_ecc_any;
      dc_replay_q       <= lk_valid_s7 && lk_ecc_any && !lk_act_squash;
      dc_act_q <= lk_act_squash ? SCTL_ACT_SQUASH : lk_act_retry ? SCTL_ACT_RETRY : SCTL_ACT_COMMIT;
      dc_ev_hit_q       <= lk_valid_s7 && lk_commit && lk_ev_hit;
      dc_ev_miss_q      <= lk_valid_s7 && lk_commit && lk_ev_miss;
      dc_op_we_q        <= (lk_valid_s7 && !lk_ecc_any) ? lk_op_we_final : 16'd0;
      dc_err_q          <= lk_valid_s7 ? lk_ecc_err : 16'd0;
      dc_mshr_alloc_q   <= lk_valid_s7 && lk_commit && lk_mshr_alloc;
      dc_pass_q         <= lk_valid_s7 && lk_pass;
      dc_q1_use_q       <= lk_valid_s7 && lk_q1_use;
      dc_q2_use_q       <= lk_valid_s7 && lk_q2_use;
      dc_q2_dop_q       <= lk_q2_dop;
      dc_vic_q1_q       <= lk_valid_s7 && lk_commit && lk_vic_use;
      dc_vic_dirty_q    <= lk_vic_dirty;
      dc_demand_q       <= lk_demand;
      dc_replay_src_q   <= lk_replay;
      dc_retry_q        <= lk_act_retry;
      dc_commit_q       <= lk_commit;
      dc_hold_kind_q    <= lk_hold_kind;
      dc_poison_clear_q <= lk_valid_s7 && lk_commit && lk_poison_clear;
      dc_held_mshr_q    <= lk_held_mshr;
      dc_held_data_q    <= lk_held_data;
      dc_mshr_used_q    <= lk_commit && lk_mshr_alloc;
      dc_wbt_used_q     <= lk_wbt_use;
      dc_capture_q      <= lk_valid_s7 && lk_capture;
      dc_move_q         <= lk_valid_s7 && lk_move;
      dc_move_ok_q      <= lk_has_victim;
      dc_swap_wr_q      <= lk_valid_s7 && lk_commit && lk_swap_wr;
      dc_inval_q        <= lk_valid_s7 && lk_inval;
      dc_mnt_q          <= lk_valid_s7 && lk_mnt;
      dc_redirty_q      <= lk_valid_s7 && lk_redirty;
      dc_lock_q         <= lk_valid_s7 && lk_mnt && lk_commit && mn_lock;
    end
  end

  // S8 ACTIONS
  // A committed fill or move with a dirty victim queues the victim read.
  wire dc_keep = !dc_replay_q;
  wire dc_vic_read = dc_vic_q1_q && dc_vic_dirty_q;
  wire dc_q1_any = dc_q1_use_q || dc_vic_read;
  wire [1:0] dc_dop_used = {1'b0, dc_q1_any} + {1'b0, dc_q2_dop_q};

  assign sctl_act_s8 = dc_replay_q ? SCTL_ACT_RETRY : dc_act_q;
  assign sctl_ev_hit_s8 = dc_keep && dc_ev_hit_q;
  assign sctl_ev_miss_s8 = dc_keep && dc_ev_miss_q;
  assign sctl_tag_we_s8 = dc_op_we_q | dc_err_q;
  assign sctl_mshr_alloc_s8 = dc_keep && dc_mshr_alloc_q;
  assign sctl_pass_release_s8 = dc_keep && dc_pass_q && !dc_retry_q;
  assign sctl_pass_again_s8 = dc_pass_q && (dc_replay_q || dc_retry_q);
  assign sctl_inval_release_s8 = dc_keep && dc_inval_q;
  assign sctl_inval_again_s8 = dc_replay_q && dc_inval_q;
  assign sctl_q1_valid_s8 = dc_keep && dc_q1_any;
  assign sctl_q2_valid_s8 = dc_keep && dc_q2_use_q;
  assign sctl_retry_push_s8 = (dc_demand_q || dc_replay_src_q) && (dc_retry_q || dc_replay_q);
  assign sctl_retry_new_s8 = dc_demand_q && (dc_retry_q || dc_replay_q);
  assign sctl_hold_kind_s8 = dc_replay_q ? SCTL_HOLD_NONE : dc_hold_kind_q;
  assign sctl_retry_leave_s8 = dc_keep && dc_replay_src_q && dc_commit_q;
  assign sctl_poison_clear_s8 = dc_keep && dc_poison_clear_q;
  assign sctl_mshr_ret_s8 = dc_held_mshr_q && !(dc_keep && dc_mshr_used_q);
  assign sctl_wbt_ret_s8 = dc_held_data_q && !(dc_keep && (dc_wbt_used_q || dc_vic_read));
  assign sctl_dop_ret_s8 = !dc_held_data_q ? 2'd0 : dc_replay_q ? 2'd2 : (2'd2 - dc_dop_used);
  assign sctl_retry_ret_s8 = dc_keep &&
      ((dc_demand_q && !dc_retry_q) || (dc_replay_src_q && dc_commit_q));
  assign sctl_cap_commit_s8 = dc_keep && dc_capture_q;
  assign sctl_cap_retry_s8 = dc_replay_q && dc_capture_q;
  assign sctl_move_commit_s8 = dc_keep && dc_move_q && dc_move_ok_q;
  assign sctl_move_fail_s8 = dc_move_q && (dc_replay_q || !dc_move_ok_q);
  assign sctl_swap_wr_s8 = dc_keep && dc_swap_wr_q;
  assign sctl_mnt_res_valid_s8 = dc_mnt_q;
  assign sctl_mnt_res_again_s8 = dc_replay_q || dc_retry_q;
  assign sctl_mnt_res_wb_s8 = dc_keep && dc_mnt_q && dc_q1_any;
  assign sctl_mnt_res_lock_s8 = dc_keep && dc_lock_q;
  assign sctl_wbt_release_s8 = dc_keep && dc_redirty_q && !dc_retry_q;
  assign sctl_wbt_again_s8 = dc_redirty_q && (dc_replay_q || dc_retry_q);

  // A bank with an error gets its corrected entry, or an invalid one when the
  // error is uncorrectable.
  always @(posedge clk) begin
    sctl_req_s8            <= lk_req;
    sctl_wslot_s8          <= lk_wslot;
    sctl_wfull_s8          <= lk_wfull;
    sctl_ref_s8            <= lk_ref;
    sctl_owner_s8          <= lk_owner_s7;
    sctl_mshr_idx_s8       <= mshr_free_idx;
    sctl_mshr_way_s8       <= lk_vic_way;
    sctl_mshr_row_s8       <= lk_vic_row;
    sctl_mshr_install_s8   <= lk_mshr_install;
    sctl_q1_s8             <= lk_q1_all | lk_q_base;
    sctl_q2_s8             <= lk_q2_all | lk_q_base;
    sctl_retry_slot_s8     <= (lk_src == SCTL_SRC_REPLAY) ? lk_ref[4:0] : retry_free_slot;
    sctl_hold_idx_s8       <= lk_hold_idx;
    sctl_hold_gen_s8       <= lk_hold_gen;
    sctl_poison_vec_s8     <= poison_match_s7;
    sctl_ecc_uncorr_s8     <= lk_ecc_any_double;
    sctl_ecc_bank_s8       <= lk_ecc_bank;
    sctl_ecc_row_s8        <= lk_rows_s7[ROW_W*lk_ecc_bank+:ROW_W];
    sctl_ecc_syndrome_s8   <= lk_syndrome[7*lk_ecc_bank+:7];
    sctl_ecc_line_valid_s8 <= !lk_ecc_any_double;
    sctl_ecc_tag_s8        <= lk_ecc_tag;
    sctl_cap_vec_s8        <= lk_cap_vec;
    sctl_swap_wr_trk_s8    <= lk_trk_line_holder;
    sctl_mnt_res_kind_s8   <= lk_sub;
    sctl_mnt_res_bank_s8   <= lk_op_s7[SCTL_OP_AUX_LSB+:4];
    sctl_mnt_res_pend_s8   <= mn_pend;
    sctl_mnt_lock_bank_s8  <= mn_lock_bank;
    sctl_mnt_lock_row_s8   <= mn_lock_row;
    sctl_mnt_lock_tag_s8   <= mn_lock_tag;
    for (b = 0; b < 16; b = b + 1) begin
      if (lk_ecc_double[b]) begin
        sctl_tag_entry_s8[TE_W*b+:TE_W] <= {TE_W{1'b0}};
      end else if (lk_ecc_single[b]) begin
        sctl_tag_entry_s8[TE_W*b+:TE_W] <= lk_corr[TE_W*b+:TE_W];
      end else begin
        sctl_tag_entry_s8[TE_W*b+:TE_W] <= lk_bank_entry[TE_W*b+:TE_W];
      end
    end
  end

endmodule
