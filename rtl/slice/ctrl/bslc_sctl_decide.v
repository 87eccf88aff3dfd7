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
    // Only the source, pass kind, capture and request op fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input [       103:0] lk_op_s6,
    /* verilator lint_on UNUSEDSIGNAL */
    input [16*ROW_W-1:0] lk_rows_s7,
    input [16*ROW_W-1:0] lk_rows_s6,  // for the repair table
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
    // tag error report, a cycle behind the rest of the record
    output                 sctl_ecc_valid_s8,
    output                 sctl_ecc_uncorr_s8,
    output     [      3:0] sctl_ecc_bank_s8,
    output     [ROW_W-1:0] sctl_ecc_row_s8,
    output     [      6:0] sctl_ecc_syndrome_s8,
    output                 sctl_ecc_line_valid_s8,
    output     [     31:0] sctl_ecc_tag_s8,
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

  // OP KIND
  // The kind of the op is decoded from the S6 op and registered beside it,
  // because the S6 to S7 step never stalls. The victim pools and the data-op
  // records then start from these flops rather than from a decode of the
  // source and pass fields.
  function [SCTL_KIND_W-1:0] op_kind;
    input [SCTL_OP_W-1:0] op;
    reg [1:0] src;
    reg [2:0] sub;
    begin
      src = op[SCTL_OP_SRC_LSB+:2];
      sub = op[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
      op_kind = {SCTL_KIND_W{1'b0}};
      op_kind[SCTL_KIND_PASS] = (src == SCTL_SRC_PASS);
      op_kind[SCTL_KIND_INVAL] = (src == SCTL_SRC_PASS) && (sub == SCTL_PASS_INVAL);
      op_kind[SCTL_KIND_REDIRTY] = (src == SCTL_SRC_PASS) && (sub == SCTL_PASS_REDIRTY);
      op_kind[SCTL_KIND_MNT] = (src == SCTL_SRC_PASS) && (sub != SCTL_PASS_INVAL) &&
          (sub != SCTL_PASS_REDIRTY);
      op_kind[SCTL_KIND_CAPTURE] = (src == SCTL_SRC_RELOC) && op[SCTL_OP_CAPTURE_BIT];
      op_kind[SCTL_KIND_MOVE] = (src == SCTL_SRC_RELOC) && !op[SCTL_OP_CAPTURE_BIT];
      op_kind[SCTL_KIND_DEMAND] = (src == SCTL_SRC_DEMAND);
      op_kind[SCTL_KIND_REPLAY] = (src == SCTL_SRC_REPLAY);
      op_kind[SCTL_KIND_WRITE] =
          (op[SCTL_OP_REQ_LSB+BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] == BSLC_OP_WRITE);
    end
  endfunction

  reg [SCTL_KIND_W-1:0] lk_kind_s7_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_kind_s7_q <= {SCTL_KIND_W{1'b0}};
    end else begin
      lk_kind_s7_q <= op_kind(lk_op_s6);
    end
  end

  // OP FIELDS
  wire [47:0] lk_req = lk_op_s7[SCTL_OP_REQ_LSB+:BSLC_REQ_W];
  wire [ 4:0] lk_wslot = lk_op_s7[SCTL_OP_WSLOT_LSB+:5];
  wire        lk_wfull = lk_op_s7[SCTL_OP_WFULL_BIT];
  wire [ 5:0] lk_ref = lk_op_s7[SCTL_OP_REF_LSB+:SCTL_OP_REF_W];
  wire [ 2:0] lk_sub = lk_op_s7[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire        lk_pass = lk_kind_s7_q[SCTL_KIND_PASS];
  wire        lk_inval = lk_kind_s7_q[SCTL_KIND_INVAL];
  wire        lk_redirty = lk_kind_s7_q[SCTL_KIND_REDIRTY];
  wire        lk_mnt = lk_kind_s7_q[SCTL_KIND_MNT];
  wire        lk_capture = lk_kind_s7_q[SCTL_KIND_CAPTURE];
  wire        lk_move = lk_kind_s7_q[SCTL_KIND_MOVE];

  // TAG CHECK
  wire [      15:0] rp_retired_s7;
  wire [      15:0] rp_repaired_s7;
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
      .lk_move_s7      (lk_move),
      .lk_rows_s7      (lk_rows_s7),
      .lk_epoch_s7     (lk_epoch_s7),
      .lk_fixed_s7     (lk_fixed_s7),
      .lk_rdata_s7     (lk_rdata_s7),
      .kc_epoch        (kc_epoch),
      .mshr_loc_lock_s7(mshr_loc_lock_s7),
      .trk_loc_lock_s7 (trk_loc_lock_s7),
      .mnt_loc_lock_s7 (mnt_loc_lock_s7),
      .stop_vec_s7     (stop_vec_s7),
      .retired_s7      (rp_retired_s7),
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

  // DECISION CHAIN
  wire                        lk_chain_retry;
  wire                        lk_act_squash;
  wire [SCTL_HOLD_KIND_W-1:0] lk_hold_kind;
  wire [ SCTL_HOLD_IDX_W-1:0] lk_hold_idx;
  wire [                 1:0] lk_hold_gen;
  wire                        lk_ev_hit;
  wire                        lk_ev_miss;
  wire                        lk_mshr_alloc;
  wire                        lk_mshr_install;
  wire                        lk_q1_valid;
  wire [        SCTL_Q_W-1:0] lk_q1;
  wire                        lk_q2_valid;
  wire [        SCTL_Q_W-1:0] lk_q2;
  wire                        lk_poison_clear;
  wire                        lk_swap_wr;
  wire                        lk_vic_use;
  wire [                15:0] lk_op_we_all;
  wire [        SCTL_Q_W-1:0] lk_q1_rec;
  wire [        SCTL_Q_W-1:0] lk_q2_rec;
  wire [                15:0] lk_cap_vec;
  wire [        16*TE_W-1:0] lk_bank_entry;

  bslc_sctl_decide_chain #(
      .ROW_W(ROW_W),
      .MSHRS(MSHRS),
      .WBTS (WBTS)
  ) u_chain (
      .lk_op_s7               (lk_op_s7),
      .lk_kind_s7             (lk_kind_s7_q),
      .lk_rows_s7             (lk_rows_s7),
      .lk_epoch_s7            (lk_epoch_s7),
      .kc_epoch               (kc_epoch),
      .loss                   (loss),
      .lk_ent                 (lk_ent),
      .lk_ent_valid           (lk_ent_valid),
      .lk_hit                 (lk_hit),
      .lk_hit_vec             (lk_hit_vec),
      .lk_hit_way             (lk_hit_way),
      .lk_hit_ent             (lk_hit_ent),
      .lk_hit_row             (lk_hit_row),
      .lk_has_victim          (lk_has_victim),
      .lk_any_unlocked        (lk_any_unlocked),
      .lk_vic_way             (lk_vic_way),
      .lk_vic_vec             (lk_vic_vec),
      .lk_move_bank           (lk_move_bank),
      .lk_vic_ent             (lk_vic_ent),
      .lk_vic_row             (lk_vic_row),
      .lk_line_holder         (lk_line_holder),
      .lk_loc_holder          (lk_loc_holder),
      .lk_wbt_holder          (lk_wbt_holder),
      .lk_trk_line_holder     (lk_trk_line_holder),
      .lk_trk_loc_holder      (lk_trk_loc_holder),
      .lk_line_locked         (lk_line_locked),
      .lk_wbt_locked          (lk_wbt_locked),
      .lk_trk_locked          (lk_trk_locked),
      .lk_hit_loc_locked      (lk_hit_loc_locked),
      .lk_poisoned            (lk_poisoned),
      .mshr_loc_lock_s7       (mshr_loc_lock_s7),
      .trk_loc_match_s7       (trk_loc_match_s7),
      .dopq_lock_s7           (dopq_lock_s7),
      .retry_match_s7         (retry_match_s7),
      .retry_match_slot_s7    (retry_match_slot_s7),
      .retry_match_gen_s7     (retry_match_gen_s7),
      .retry_behind_waiting_s7(retry_behind_waiting_s7),
      .mshr_gen               (mshr_gen),
      .mshr_free_idx          (mshr_free_idx),
      .wbt_gen                (wbt_gen),
      .trk_gen                (trk_gen),
      .trk_dirty              (trk_dirty),
      .cap_row                (cap_row),
      .stop_row_s7            (stop_row_s7),
      .mn_we                  (mn_we),
      .mn_entry               (mn_entry),
      .mn_q1_valid            (mn_q1_valid),
      .mn_q1                  (mn_q1),
      .mn_poison_clear        (mn_poison_clear),
      .lk_act_retry           (lk_chain_retry),
      .lk_act_squash          (lk_act_squash),
      .lk_hold_kind           (lk_hold_kind),
      .lk_hold_idx            (lk_hold_idx),
      .lk_hold_gen            (lk_hold_gen),
      .lk_ev_hit              (lk_ev_hit),
      .lk_ev_miss             (lk_ev_miss),
      .lk_mshr_alloc          (lk_mshr_alloc),
      .lk_mshr_install        (lk_mshr_install),
      .lk_q1_valid            (lk_q1_valid),
      .lk_q1                  (lk_q1),
      .lk_q2_valid            (lk_q2_valid),
      .lk_q2                  (lk_q2),
      .lk_poison_clear        (lk_poison_clear),
      .lk_swap_wr             (lk_swap_wr),
      .lk_vic_use             (lk_vic_use),
      .lk_op_we_all           (lk_op_we_all),
      .lk_q1_rec              (lk_q1_rec),
      .lk_q2_rec              (lk_q2_rec),
      .lk_cap_vec             (lk_cap_vec),
      .lk_bank_entry          (lk_bank_entry)
  );

  // ERROR REPORT AND REPAIR TABLE
  // An error read again at a repaired location retires it, and its entry is
  // invalidated like an uncorrectable one. A location held by a relocation
  // tracker waits for the move, which clears it.
  // A pass that goes again has already cleared its own write enables, so
  // its enables skip the retry decision, which waits for the range and scope
  // compares of maintenance.
  wire        lk_act_retry = lk_pass ? mn_again : lk_chain_retry;
  wire        lk_commit = !lk_act_retry && !lk_act_squash;
  wire        lk_op_commit = !lk_chain_retry && !lk_act_squash;
  wire [15:0] lk_op_we_final = (lk_pass || lk_op_commit) ? lk_op_we_all : 16'd0;
  wire [15:0] lk_ecc_err = lk_ecc_single | lk_ecc_double;
  wire        rp_limit_s7;
  wire [15:0] rp_pick_s7;
  wire [15:0] lk_retire = lk_ecc_err & (rp_repaired_s7 | {16{rp_limit_s7}}) & ~trk_loc_lock_s7;

  wire [15:0] rp_err_s8;
  wire        rp_upd_s8;
  wire [ 4:0] rp_upd_bank_s8;
  wire [ROW_W-1:0] rp_upd_row_s8;
  wire        rp_upd_retire_s8;
  // The skewed build has no reverse pointers and 16 banks.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 4:0] rp_ecc_bank_s9;
  wire [ 1:0] rp_ecc_array_s9;
  wire        rp_ecc_dent_s9;
  /* verilator lint_on UNUSEDSIGNAL */

  bslc_sctl_decide_ecc #(
      .BANKS (16),
      .RSETS (16),
      .ROW_W (ROW_W),
      .DENT_W(1),
      .TE_W  (TE_W)
  ) u_ecc (
      .clk              (clk),
      .rst_n            (rst_n),
      .lk_valid_s7      (lk_valid_s7),
      .lk_ecc_single_s7 (lk_ecc_single),
      .lk_ecc_double_s7 (lk_ecc_double),
      .lk_retire_s7     (lk_retire),
      .lk_syndrome_s7   (lk_syndrome),
      .lk_rows_s7       (lk_rows_s7),
      .lk_rp_single_s7  (1'b0),
      .lk_rp_double_s7  (1'b0),
      .lk_rp_syndrome_s7(6'd0),
      .lk_dent_s7       (1'b0),
      .lk_limit_s7      (rp_limit_s7),
      .lk_repaired_s7   (rp_repaired_s7),
      .lk_corr_s7       (lk_corr),
      .pick_s7          (rp_pick_s7),
      .err_s8           (rp_err_s8),
      .upd_s8           (rp_upd_s8),
      .upd_bank_s8      (rp_upd_bank_s8),
      .upd_row_s8       (rp_upd_row_s8),
      .upd_retire_s8    (rp_upd_retire_s8),
      .ecc_valid_s9     (sctl_ecc_valid_s8),
      .ecc_uncorr_s9    (sctl_ecc_uncorr_s8),
      .ecc_array_s9     (rp_ecc_array_s9),
      .ecc_bank_s9      (rp_ecc_bank_s9),
      .ecc_row_s9       (sctl_ecc_row_s8),
      .ecc_dent_s9      (rp_ecc_dent_s9),
      .ecc_syndrome_s9  (sctl_ecc_syndrome_s8),
      .ecc_line_valid_s9(sctl_ecc_line_valid_s8),
      .ecc_tag_s9       (sctl_ecc_tag_s8)
  );

  assign sctl_ecc_bank_s8 = rp_ecc_bank_s9[3:0];

  bslc_sctl_decide_repair #(
      .BANKS     (16),
      .RSETS     (16),
      .ROW_W     (ROW_W),
      .MSHRS     (MSHRS),
      .WBTS      (WBTS),
      .TRACKERS  (16),
      .TRK_W     (4),
      .MNT_BANK_W(4)
  ) u_repair (
      .clk          (clk),
      .rst_n        (rst_n),
      .op_s6        (lk_op_s6),
      .rows_s6      (lk_rows_s6),
      .retired_s7   (rp_retired_s7),
      .repaired_s7  (rp_repaired_s7),
      .limit_s7     (rp_limit_s7),
      .valid_s8     (sctl_valid_s8),
      .act_s8       (sctl_act_s8),
      .retry_slot_s8(sctl_retry_slot_s8),
      .err_s8       (rp_err_s8),
      .upd_s8       (rp_upd_s8),
      .upd_bank_s8  (rp_upd_bank_s8),
      .upd_row_s8   (rp_upd_row_s8),
      .upd_retire_s8(rp_upd_retire_s8)
  );

  // COMMIT RECORD
  // Demands and replays hold an MSHR, a writeback tracker and two queue
  // entries from S0. Destination passes hold the last two. Whatever the
  // commit does not use goes back at S8.
  wire lk_demand = lk_valid_s7 && lk_kind_s7_q[SCTL_KIND_DEMAND];
  wire lk_replay = lk_valid_s7 && lk_kind_s7_q[SCTL_KIND_REPLAY];
  wire lk_held_mshr = lk_demand || lk_replay;
  wire lk_held_data = lk_held_mshr || (lk_valid_s7 && lk_move) ||
      (lk_valid_s7 && lk_mnt && lk_ref[0]);
  wire lk_q1_use = lk_commit && lk_q1_valid;  // a victim read is added at S8
  wire lk_q2_use = lk_commit && lk_q2_valid;
  wire lk_q2_dop = lk_q2_use && lk_q2[SCTL_Q_DOP_BIT];
  wire lk_wbt_use = (lk_q1_use && lk_q1[SCTL_Q_LOCK_BIT]) || (lk_q2_use && lk_q2[SCTL_Q_LOCK_BIT]);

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
      dc_replay_q       <= lk_valid_s7 && lk_ecc_any && !lk_act_squash;
      dc_act_q <= lk_act_squash ? SCTL_ACT_SQUASH : lk_act_retry ? SCTL_ACT_RETRY : SCTL_ACT_COMMIT;
      dc_ev_hit_q       <= lk_valid_s7 && lk_commit && lk_ev_hit;
      dc_ev_miss_q      <= lk_valid_s7 && lk_commit && lk_ev_miss;
      dc_op_we_q        <= (lk_valid_s7 && !lk_ecc_any) ? lk_op_we_final : 16'd0;
      dc_err_q          <= lk_valid_s7 ? rp_pick_s7 : 16'd0;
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
  // error is uncorrectable or the location is retired.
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
    sctl_q1_s8             <= lk_q1_rec;
    sctl_q2_s8             <= lk_q2_rec;
    sctl_retry_slot_s8     <= lk_kind_s7_q[SCTL_KIND_REPLAY] ? lk_ref[4:0] : retry_free_slot;
    sctl_hold_idx_s8       <= lk_hold_idx;
    sctl_hold_gen_s8       <= lk_hold_gen;
    sctl_poison_vec_s8     <= poison_match_s7;
    sctl_cap_vec_s8        <= lk_cap_vec;
    sctl_swap_wr_trk_s8    <= lk_trk_line_holder;
    sctl_mnt_res_kind_s8   <= lk_sub;
    sctl_mnt_res_bank_s8   <= lk_op_s7[SCTL_OP_AUX_LSB+:4];
    sctl_mnt_res_pend_s8   <= mn_pend;
    sctl_mnt_lock_bank_s8  <= mn_lock_bank;
    sctl_mnt_lock_row_s8   <= mn_lock_row;
    sctl_mnt_lock_tag_s8   <= mn_lock_tag;
    for (b = 0; b < 16; b = b + 1) begin
      if (lk_ecc_double[b] || lk_retire[b]) begin
        sctl_tag_entry_s8[TE_W*b+:TE_W] <= {TE_W{1'b0}};
      end else if (lk_ecc_single[b]) begin
        sctl_tag_entry_s8[TE_W*b+:TE_W] <= lk_corr[TE_W*b+:TE_W];
      end else begin
        sctl_tag_entry_s8[TE_W*b+:TE_W] <= lk_bank_entry[TE_W*b+:TE_W];
      end
    end
  end

endmodule
