// Decoupled lock resolution and S7 decision, registered as the S8 commit record.
module bslc_sctl_dec_decide #(
    parameter SLICE  = 0,
    parameter ROW_W  = 10,
    parameter MSHRS  = 64,
    parameter WBTS   = 64,
    parameter DENT_W = 14
) (
    input clk,
    input rst_n,

    // S7 op
    input               lk_valid_s7,
    input [      103:0] lk_op_s7,
    input [2*ROW_W-1:0] lk_rows_s7,
    input [2*ROW_W-1:0] lk_rows_s6,  // for the repair table
    input [      103:0] lk_op_s6,
    input [        1:0] lk_epoch_s7,
    input [   24*5-1:0] lk_owner_s7,
    input [       23:0] lk_rptr_s7,
    input               kc_epoch,
    input               loss,

    // tag entries, stopped row and random bits
    input [24*60-1:0] lk_rdata_s7,
    input [     23:0] trk_loc_lock_s7,
    input [     23:0] stop_vec_s7,
    input             over_cap_s7,
    input [      8:0] prng_bits,

    // registered lock results
    input [    MSHRS-1:0] mshr_line_match_s7,
    input [    MSHRS-1:0] mshr_loc_match_s7,
    input [         23:0] mshr_loc_lock_s7,
    input [  MSHRS*2-1:0] mshr_gen,
    input [          5:0] mshr_free_idx,
    input [     WBTS-1:0] wbt_match_s7,
    input [   WBTS*2-1:0] wbt_gen,
    input                 retry_match_s7,
    input [          4:0] retry_match_slot_s7,
    input [          1:0] retry_match_gen_s7,
    input                 retry_behind_waiting_s7,
    input [          4:0] retry_free_slot,
    input                 dopq_lock_s7,
    input [          7:0] poison_match_s7,
    input [         23:0] trk_line_match_s7,
    input [         23:0] trk_loc_match_s7,
    input [         47:0] trk_gen,
    input [         23:0] trk_dirty,
    input [24*DENT_W-1:0] trk_dent,
    input [         10:0] stop_row_s7,

    // maintenance clean locks and operation fields
    input [23:0] mnt_loc_lock_s7,
    input [ 1:0] mnt_cur_op,
    input [ 1:0] mnt_cur_scope,
    input [ 3:0] mnt_cur_part,
    input [33:0] mnt_cur_lo,
    input [33:0] mnt_cur_hi,

    // data entries: the draw, the held entries of the S7 tags, the hit check
    input               draw_valid_s7,
    input  [DENT_W-1:0] draw_dent_s7,
    input               draw_seq_s7,
    output              draw_take_s8,
    input  [      23:0] dent_held_s7,
    output              lk_hit_valid_s7,
    output [DENT_W-1:0] lk_hit_dent_s7,
    input               dlock_hit_s8,
    input  [       2:0] dlock_kind_s8,
    input  [      10:0] dlock_idx_s8,
    input  [       1:0] dlock_gen_s8,

    // entries a capture at S7 would take, for the abandon check of relocation
    output        lk_cap_s7,
    output [23:0] lk_cap_vec_s7,

    // S8 commit record
    output                sctl_valid_s8,
    output [        47:0] sctl_req_s8,
    output [         4:0] sctl_wslot_s8,
    output                sctl_wfull_s8,
    output [         5:0] sctl_ref_s8,
    output [         1:0] sctl_act_s8,
    output                sctl_ev_hit_s8,
    output                sctl_ev_miss_s8,
    output [        23:0] sctl_tag_we_s8,
    output [   24*53-1:0] sctl_tag_entry_s8,
    output [24*ROW_W-1:0] sctl_tag_waddr_s8,
    output [    24*5-1:0] sctl_owner_s8,
    output                sctl_mshr_alloc_s8,
    output [         5:0] sctl_mshr_idx_s8,
    output [         4:0] sctl_mshr_bank_s8,
    output [   ROW_W-1:0] sctl_mshr_row_s8,
    output                sctl_mshr_install_s8,
    output [  DENT_W-1:0] sctl_mshr_dent_s8,
    output                sctl_mshr_evict_s8,
    output                sctl_pass_release_s8,
    output                sctl_pass_again_s8,
    output                sctl_evict_done_s8,
    output                sctl_evict_redraw_s8,
    output [  DENT_W-1:0] sctl_redraw_dent_s8,
    output                sctl_q1_valid_s8,
    output [       101:0] sctl_q1_s8,
    output                sctl_q2_valid_s8,
    output [       101:0] sctl_q2_s8,
    output                sctl_wbt_dlock_s8,
    output [  DENT_W-1:0] sctl_wbt_dlock_dent_s8,
    output                sctl_retry_push_s8,
    output                sctl_retry_new_s8,
    output [         4:0] sctl_retry_slot_s8,
    output [         2:0] sctl_hold_kind_s8,
    output [        10:0] sctl_hold_idx_s8,
    output [         1:0] sctl_hold_gen_s8,
    output                sctl_retry_leave_s8,
    output                sctl_poison_clear_s8,
    output [         7:0] sctl_poison_vec_s8,
    // tag-side error report, a cycle behind the rest of the record
    output                sctl_ecc_valid_s8,
    output                sctl_ecc_uncorr_s8,
    output [         1:0] sctl_ecc_array_s8,
    output [         4:0] sctl_ecc_bank_s8,
    output [   ROW_W-1:0] sctl_ecc_row_s8,
    output [  DENT_W-1:0] sctl_ecc_dent_s8,
    output [         6:0] sctl_ecc_syndrome_s8,
    output                sctl_ecc_line_valid_s8,
    output [        31:0] sctl_ecc_tag_s8,
    output                sctl_mshr_ret_s8,
    output                sctl_wbt_ret_s8,
    output [         1:0] sctl_dop_ret_s8,
    output                sctl_retry_ret_s8,
    output                sctl_cap_commit_s8,
    output                sctl_cap_abandon_s8,
    output                sctl_cap_retry_s8,
    output [        23:0] sctl_cap_vec_s8,
    output                sctl_move_commit_s8,
    output                sctl_move_fail_s8,
    output [         4:0] sctl_move_bank_s8,
    output [   ROW_W-1:0] sctl_move_row_s8,
    output                sctl_move_dirty_s8,
    output                sctl_trk_write_s8,
    output [         4:0] sctl_trk_write_idx_s8,
    output                sctl_rp_we_s8,
    output [  DENT_W-1:0] sctl_rp_waddr_s8,
    output [        15:0] sctl_rp_wdata_s8,

    // maintenance and redirty results
    output                sctl_mnt_res_valid_s8,
    output                sctl_mnt_res_again_s8,
    output [         2:0] sctl_mnt_res_kind_s8,
    output [         4:0] sctl_mnt_res_bank_s8,
    output [        23:0] sctl_mnt_res_pend_s8,
    output                sctl_mnt_res_wb_s8,
    output                sctl_mnt_res_lock_s8,
    output [         4:0] sctl_mnt_lock_bank_s8,
    output [   ROW_W-1:0] sctl_mnt_lock_row_s8,
    output [        31:0] sctl_mnt_lock_tag_s8,
    output                sctl_wbt_release_s8,
    output                sctl_wbt_again_s8
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_axi.vh"
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = SCTL_DEC_BANKS;
  localparam TRACKERS = SCTL_DEC_TRACKERS;
  localparam TE_W = BSLC_TE_W_DEC;
  localparam FPTR_W = BSLC_DATA_IDX_W;

  integer m;

  // OP FIELDS
  wire [1:0] lk_src = lk_op_s7[SCTL_OP_SRC_LSB+:2];
  wire [47:0] lk_req = lk_op_s7[SCTL_OP_REQ_LSB+:BSLC_REQ_W];
  wire [4:0] lk_wslot = lk_op_s7[SCTL_OP_WSLOT_LSB+:5];
  wire lk_wfull = lk_op_s7[SCTL_OP_WFULL_BIT];
  wire [5:0] lk_ref = lk_op_s7[SCTL_OP_REF_LSB+:SCTL_OP_REF_W];
  wire [2:0] lk_sub = lk_op_s7[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire [ROW_W-1:0] lk_cap_row = lk_op_s7[SCTL_OP_ROW_LSB+:ROW_W];
  wire [FPTR_W-1:0] lk_op_dent = lk_op_s7[SCTL_OP_DENT_LSB+:SCTL_OP_DENT_W];
  wire [SCTL_OP_AUX_W-1:0] lk_aux = lk_op_s7[SCTL_OP_AUX_LSB+:SCTL_OP_AUX_W];
  wire lk_write = (lk_req[BSLC_REQ_OP_LSB+:BSLC_REQ_OP_W] == BSLC_OP_WRITE);
  wire lk_alloc = lk_req[BSLC_REQ_ALLOC_BIT];
  wire [3:0] lk_part = lk_req[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  wire [1:0] lk_port = lk_req[BSLC_REQ_PORT_LSB+:BSLC_PORT_W];
  wire [6:0] lk_token = lk_req[BSLC_REQ_TOKEN_LSB+:BSLC_TOKEN_W];
  wire [31:0] lk_tag = lk_req[BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire lk_pass = (lk_src == SCTL_SRC_PASS);
  wire lk_inval = lk_pass && (lk_sub == SCTL_PASS_INVAL);
  wire lk_evict = lk_pass && (lk_sub == SCTL_PASS_EVICT);
  wire lk_mshr_pass = lk_inval || lk_evict;
  wire lk_mnt = lk_pass && !lk_mshr_pass && (lk_sub != SCTL_PASS_REDIRTY);
  wire lk_reloc = (lk_src == SCTL_SRC_RELOC);
  wire lk_capture = lk_reloc && lk_op_s7[SCTL_OP_CAPTURE_BIT];
  wire lk_move = lk_reloc && !lk_op_s7[SCTL_OP_CAPTURE_BIT];
  wire [4:0] lk_trk = lk_ref[SCTL_DEC_TRK_W-1:0];

  // The source bank of a move is decoded from the S6 op, so that the pools
  // and write enables of a destination pass start from a register.
  wire [4:0] lk_trk_s6 = lk_op_s6[SCTL_OP_REF_LSB+:SCTL_DEC_TRK_W];
  reg [BANKS-1:0] lk_trk_vec;
  always @(posedge clk) begin
    lk_trk_vec <= {{(BANKS - 1) {1'b0}}, 1'b1} << lk_trk_s6;
  end

  // TAG CHECK
  wire [BANKS-1:0] rp_retired_s7;
  wire [BANKS-1:0] rp_repaired_s7;
  wire [BANKS*TE_W-1:0] lk_ent;
  wire [BANKS*TE_W-1:0] lk_corr;
  wire [BANKS-1:0] lk_ecc_single;
  wire [BANKS-1:0] lk_ecc_double;
  wire [BANKS*7-1:0] lk_syndrome;
  wire [BANKS*ROW_W-1:0] lk_bank_rows;
  wire [BANKS-1:0] lk_hit_vec;
  wire lk_hit;
  wire [TE_W-1:0] lk_hit_ent;
  wire lk_fill_any;
  wire lk_use_own;
  wire lk_vic_any;
  wire lk_vic_held;
  wire [BANKS-1:0] lk_vic_vec;
  wire lk_any_unlocked;
  wire [BANKS-1:0] lk_pick_vec;
  wire [TE_W-1:0] lk_pick_ent;
  wire lk_pick_dirty;
  wire lk_rp_single;
  wire lk_rp_double;
  wire [5:0] lk_rp_syndrome;
  wire [BANKS-1:0] lk_owner_vec;
  wire lk_owner_dirty;
  wire [BANKS-1:0] lk_own_vec;
  wire lk_own_ok;
  wire [BSLC_TE_FPTR_LSB-1:0] lk_own_fields;
  wire [BANKS-1:0] lk_cap_vec;

  // A clean lock keeps its location from every fill and move, as an MSHR
  // lock does, but a hit on it goes ahead.
  bslc_sctl_dec_lookup #(
      .ROW_W(ROW_W)
  ) u_lookup (
      .lk_op_s7        (lk_op_s7),
      .lk_rows_s7      (lk_rows_s7),
      .lk_epoch_s7     (lk_epoch_s7),
      .lk_rdata_s7     (lk_rdata_s7),
      .lk_rptr_s7      (lk_rptr_s7),
      .kc_epoch        (kc_epoch),
      .mshr_loc_lock_s7(mshr_loc_lock_s7 | mnt_loc_lock_s7),
      .trk_loc_lock_s7 (trk_loc_lock_s7),
      .stop_vec_s7     (stop_vec_s7),
      .dent_held_s7    (dent_held_s7),
      .retired_s7      (rp_retired_s7),
      .trk_vec_s7      (lk_trk_vec),
      .over_cap_s7     (over_cap_s7),
      .prng_bits       (prng_bits),
      .lk_ent          (lk_ent),
      .lk_corr         (lk_corr),
      .lk_ecc_single   (lk_ecc_single),
      .lk_ecc_double   (lk_ecc_double),
      .lk_syndrome     (lk_syndrome),
      .lk_bank_rows    (lk_bank_rows),
      .lk_hit_vec      (lk_hit_vec),
      .lk_hit          (lk_hit),
      .lk_hit_ent      (lk_hit_ent),
      .lk_fill_any     (lk_fill_any),
      .lk_use_own      (lk_use_own),
      .lk_vic_any      (lk_vic_any),
      .lk_vic_vec      (lk_vic_vec),
      .lk_vic_held     (lk_vic_held),
      .lk_any_unlocked (lk_any_unlocked),
      .lk_pick_vec     (lk_pick_vec),
      .lk_pick_ent     (lk_pick_ent),
      .lk_pick_dirty   (lk_pick_dirty),
      .lk_rp_single    (lk_rp_single),
      .lk_rp_double    (lk_rp_double),
      .lk_rp_syndrome  (lk_rp_syndrome),
      .lk_owner_vec    (lk_owner_vec),
      .lk_owner_dirty  (lk_owner_dirty),
      .lk_own_vec      (lk_own_vec),
      .lk_own_ok       (lk_own_ok),
      .lk_own_fields   (lk_own_fields),
      .lk_cap_vec      (lk_cap_vec)
  );

  // HOLDERS
  reg [5:0] lk_line_holder;
  reg [5:0] lk_loc_holder;
  reg [5:0] lk_wbt_holder;
  reg [4:0] lk_trk_line_holder;
  reg [4:0] lk_trk_loc_holder;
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
    lk_trk_line_holder = 5'd0;
    lk_trk_loc_holder  = 5'd0;
    for (m = TRACKERS - 1; m >= 0; m = m - 1) begin
      if (trk_line_match_s7[m]) begin
        lk_trk_line_holder = m[4:0];
      end
      if (trk_loc_match_s7[m]) begin
        lk_trk_loc_holder = m[4:0];
      end
    end
  end

  // A writeback tracker can be freed and taken again within two cycles, so
  // its generation is read here and registered. The commit record reads the
  // other holders' generations at S8.
  wire [1:0] lk_wbt_gen = wbt_gen[2*lk_wbt_holder+:2];

  wire lk_line_locked = |mshr_line_match_s7;
  wire lk_wbt_locked = |wbt_match_s7;
  wire lk_trk_locked = |trk_line_match_s7;
  wire lk_hit_mshr_locked = |(lk_hit_vec & mshr_loc_lock_s7);
  wire lk_hit_trk_locked = |(lk_hit_vec & trk_loc_lock_s7);
  wire lk_poisoned = |poison_match_s7;

  // MAINTENANCE AND REDIRTY PASSES
  wire                mn_again;
  wire [   BANKS-1:0] mn_we;
  wire [BANKS*TE_W-1:0] mn_entry;
  wire                mn_q1_valid;
  wire [SCTL_Q_W-1:0] mn_q1;
  wire                mn_poison_clear;

  bslc_sctl_dec_decide_mnt #(
      .SLICE(SLICE),
      .ROW_W(ROW_W)
  ) u_decide_mnt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lk_valid_s7          (lk_valid_s7),
      .lk_op_s7             (lk_op_s7),
      .lk_ent               (lk_ent),
      .lk_hit               (lk_hit),
      .lk_hit_vec           (lk_hit_vec),
      .lk_hit_ent           (lk_hit_ent),
      .lk_bank_rows         (lk_bank_rows),
      .lk_tag_err           (|(lk_ecc_single | lk_ecc_double)),
      .line_locked          (lk_line_locked),
      .wbt_locked           (lk_wbt_locked),
      .trk_locked           (lk_trk_locked),
      .dopq_locked          (dopq_lock_s7),
      .hit_loc_locked       (lk_hit_mshr_locked || lk_hit_trk_locked),
      .mshr_loc_lock_s7     (mshr_loc_lock_s7),
      .trk_loc_lock_s7      (trk_loc_lock_s7),
      .dent_held_s7         (dent_held_s7),
      .stop_vec_s7          (stop_vec_s7),
      .cur_op               (mnt_cur_op),
      .cur_scope            (mnt_cur_scope),
      .cur_part             (mnt_cur_part),
      .cur_lo               (mnt_cur_lo),
      .cur_hi               (mnt_cur_hi),
      .mn_again             (mn_again),
      .mn_we                (mn_we),
      .mn_entry             (mn_entry),
      .mn_q1_valid          (mn_q1_valid),
      .mn_q1                (mn_q1),
      .mn_poison_clear      (mn_poison_clear),
      .sctl_mnt_res_valid_s8(sctl_mnt_res_valid_s8),
      .sctl_mnt_res_again_s8(sctl_mnt_res_again_s8),
      .sctl_mnt_res_kind_s8 (sctl_mnt_res_kind_s8),
      .sctl_mnt_res_bank_s8 (sctl_mnt_res_bank_s8),
      .sctl_mnt_res_pend_s8 (sctl_mnt_res_pend_s8),
      .sctl_mnt_res_wb_s8   (sctl_mnt_res_wb_s8),
      .sctl_mnt_res_lock_s8 (sctl_mnt_res_lock_s8),
      .sctl_mnt_lock_bank_s8(sctl_mnt_lock_bank_s8),
      .sctl_mnt_lock_row_s8 (sctl_mnt_lock_row_s8),
      .sctl_mnt_lock_tag_s8 (sctl_mnt_lock_tag_s8),
      .sctl_wbt_release_s8  (sctl_wbt_release_s8),
      .sctl_wbt_again_s8    (sctl_wbt_again_s8)
  );

  // DECISION CHAIN
  wire lk_act_retry;
  wire lk_act_squash;
  wire [SCTL_DEC_HSEL_W-1:0] lk_hold_sel;
  wire lk_ev_hit;
  wire lk_ev_miss;
  wire [SCTL_DEC_WSEL_W-1:0] lk_we_sel;
  wire lk_mshr_alloc;
  wire lk_mshr_install;
  wire lk_mshr_evict;
  wire lk_q1_valid;
  wire lk_q1_pick;
  wire lk_q1_dirty;
  wire lk_q2_fill;
  // The queue entries reach the record through the fields with the request
  // slot, port and token.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCTL_Q_W-1:0] lk_q1;
  wire [SCTL_Q_W-1:0] lk_q2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire lk_q2_valid;
  wire lk_poison_clear;
  wire lk_hit_check;
  wire lk_draw_use;
  wire lk_rp_we;
  wire lk_rp_fill;
  wire lk_no_fill;
  // A build with fewer data entries uses the low bits of the address.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FPTR_W-1:0] lk_rp_waddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BSLC_RP_W-1:0] lk_rp_wdata;
  wire lk_pass_release;
  wire lk_pass_wait;
  wire lk_evict_done;
  wire lk_evict_redraw;
  wire lk_cap_abandon;
  wire lk_move_ok;
  wire lk_trk_write;
  wire [BANKS*TE_W-1:0] lk_bank_entry;
  wire lk_entry_draw;
  wire [BANKS-1:0] lk_alt_vec;
  wire [SCTL_Q_W-1:0] lk_q1_rec;
  wire [SCTL_Q_W-1:0] lk_q2_rec;
  wire lk_move_dirty;
  wire [FPTR_W-1:0] lk_fill_fptr;
  wire [DENT_W-1:0] lk_hit_dent;

  bslc_sctl_dec_decide_chain #(
      .ROW_W (ROW_W),
      .DENT_W(DENT_W)
  ) u_chain (
      .lk_src                 (lk_src),
      .lk_wslot               (lk_wslot),
      .lk_wfull               (lk_wfull),
      .lk_ref                 (lk_ref),
      .lk_op_dent             (lk_op_dent),
      .lk_aux                 (lk_aux),
      .lk_write               (lk_write),
      .lk_alloc               (lk_alloc),
      .lk_part                (lk_part),
      .lk_port                (lk_port),
      .lk_token               (lk_token),
      .lk_tag                 (lk_tag),
      .lk_pass                (lk_pass),
      .lk_inval               (lk_inval),
      .lk_evict               (lk_evict),
      .lk_capture             (lk_capture),
      .lk_move                (lk_move),
      .lk_trk                 (lk_trk),
      .lk_trk_vec             (lk_trk_vec),
      .lk_epoch_s7            (lk_epoch_s7),
      .loss                   (loss),
      .lk_ent                 (lk_ent),
      .lk_hit                 (lk_hit),
      .lk_hit_ent             (lk_hit_ent),
      .lk_fill_any            (lk_fill_any),
      .lk_use_own             (lk_use_own),
      .lk_vic_any             (lk_vic_any),
      .lk_vic_held            (lk_vic_held),
      .lk_any_unlocked        (lk_any_unlocked),
      .lk_pick_ent            (lk_pick_ent),
      .lk_rp_double           (lk_rp_double),
      .lk_owner_vec           (lk_owner_vec),
      .lk_owner_dirty         (lk_owner_dirty),
      .lk_own_ok              (lk_own_ok),
      .lk_own_fields          (lk_own_fields),
      .lk_cap_vec             (lk_cap_vec),
      .lk_trk_line_holder     (lk_trk_line_holder),
      .lk_line_locked         (lk_line_locked),
      .lk_wbt_locked          (lk_wbt_locked),
      .lk_trk_locked          (lk_trk_locked),
      .lk_hit_mshr_locked     (lk_hit_mshr_locked),
      .lk_hit_trk_locked      (lk_hit_trk_locked),
      .lk_poisoned            (lk_poisoned),
      .mshr_loc_lock_s7       (mshr_loc_lock_s7),
      .mnt_loc_lock_s7        (mnt_loc_lock_s7),
      .trk_loc_match_s7       (trk_loc_match_s7),
      .dent_held_s7           (dent_held_s7),
      .dopq_lock_s7           (dopq_lock_s7),
      .retry_match_s7         (retry_match_s7),
      .retry_behind_waiting_s7(retry_behind_waiting_s7),
      .mshr_free_idx          (mshr_free_idx),
      .trk_dirty              (trk_dirty),
      .trk_dent               (trk_dent),
      .draw_valid_s7          (draw_valid_s7),
      .draw_dent_s7           (draw_dent_s7),
      .draw_seq_s7            (draw_seq_s7),
      .mn_again               (mn_again),
      .mn_entry               (mn_entry),
      .mn_q1_valid            (mn_q1_valid),
      .mn_q1                  (mn_q1),
      .mn_poison_clear        (mn_poison_clear),
      .lk_act_retry           (lk_act_retry),
      .lk_act_squash          (lk_act_squash),
      .lk_hold_sel            (lk_hold_sel),
      .lk_ev_hit              (lk_ev_hit),
      .lk_ev_miss             (lk_ev_miss),
      .lk_we_sel              (lk_we_sel),
      .lk_mshr_alloc          (lk_mshr_alloc),
      .lk_mshr_install        (lk_mshr_install),
      .lk_mshr_evict          (lk_mshr_evict),
      .lk_q1_valid            (lk_q1_valid),
      .lk_q1_pick             (lk_q1_pick),
      .lk_q1_dirty            (lk_q1_dirty),
      .lk_q1                  (lk_q1),
      .lk_q2_valid            (lk_q2_valid),
      .lk_q2                  (lk_q2),
      .lk_q2_fill             (lk_q2_fill),
      .lk_poison_clear        (lk_poison_clear),
      .lk_hit_check           (lk_hit_check),
      .lk_draw_use            (lk_draw_use),
      .lk_rp_we               (lk_rp_we),
      .lk_rp_waddr            (lk_rp_waddr),
      .lk_rp_fill             (lk_rp_fill),
      .lk_rp_wdata            (lk_rp_wdata),
      .lk_pass_release        (lk_pass_release),
      .lk_pass_wait           (lk_pass_wait),
      .lk_evict_done          (lk_evict_done),
      .lk_evict_redraw        (lk_evict_redraw),
      .lk_cap_abandon         (lk_cap_abandon),
      .lk_move_ok             (lk_move_ok),
      .lk_trk_write           (lk_trk_write),
      .lk_no_fill             (lk_no_fill),
      .lk_bank_entry          (lk_bank_entry),
      .lk_entry_draw          (lk_entry_draw),
      .lk_alt_vec             (lk_alt_vec),
      .lk_q1_rec              (lk_q1_rec),
      .lk_q2_rec              (lk_q2_rec),
      .lk_move_dirty          (lk_move_dirty),
      .lk_fill_fptr           (lk_fill_fptr),
      .lk_hit_dent            (lk_hit_dent)
  );

  // ERROR REPORT AND REPAIR TABLE
  // An error read again at a repaired location retires it, and its entry is
  // invalidated like an uncorrectable one. A location held by a relocation
  // tracker waits for the move, which clears it.
  wire [BANKS-1:0] lk_ecc_err = lk_ecc_single | lk_ecc_double;
  wire             rp_limit_s7;
  wire [BANKS-1:0] rp_pick_s7;
  wire [BANKS-1:0] lk_retire = lk_ecc_err & (rp_repaired_s7 | {BANKS{rp_limit_s7}}) &
      ~trk_loc_lock_s7;

  wire [BANKS-1:0] rp_err_s8;
  wire             rp_upd_s8;
  wire [      4:0] rp_upd_bank_s8;
  wire [ROW_W-1:0] rp_upd_row_s8;
  wire             rp_upd_retire_s8;

  bslc_sctl_decide_ecc #(
      .BANKS (BANKS),
      .RSETS (2),
      .ROW_W (ROW_W),
      .DENT_W(DENT_W),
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
      .lk_rp_single_s7  (lk_rp_single),
      .lk_rp_double_s7  (lk_rp_double),
      .lk_rp_syndrome_s7(lk_rp_syndrome),
      .lk_dent_s7       (lk_op_dent[DENT_W-1:0]),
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
      .ecc_array_s9     (sctl_ecc_array_s8),
      .ecc_bank_s9      (sctl_ecc_bank_s8),
      .ecc_row_s9       (sctl_ecc_row_s8),
      .ecc_dent_s9      (sctl_ecc_dent_s8),
      .ecc_syndrome_s9  (sctl_ecc_syndrome_s8),
      .ecc_line_valid_s9(sctl_ecc_line_valid_s8),
      .ecc_tag_s9       (sctl_ecc_tag_s8)
  );

  bslc_sctl_decide_repair #(
      .BANKS     (BANKS),
      .RSETS     (2),
      .ROW_W     (ROW_W),
      .MSHRS     (MSHRS),
      .WBTS      (WBTS),
      .TRACKERS  (TRACKERS),
      .TRK_W     (SCTL_DEC_TRK_W),
      .MNT_BANK_W(SCTL_DEC_BANK_W)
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

  // An op whose stored words may show a false hit, because it read an error
  // or a retired location. Only the slice-control checker reads it.
  /* verilator lint_off UNUSEDSIGNAL */
  reg dc_tag_suspect_q;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_tag_suspect_q <= 1'b0;
    end else begin
      dc_tag_suspect_q <= lk_valid_s7 && (|lk_ecc_err || |rp_retired_s7);
    end
  end

  // HIT AND CAPTURE CHECKS
  assign lk_cap_s7       = lk_valid_s7 && lk_capture;
  assign lk_cap_vec_s7   = lk_cap_vec;
  assign lk_hit_valid_s7 = lk_valid_s7 && lk_hit;
  assign lk_hit_dent_s7  = lk_hit_dent;

  // COMMIT RECORD
  wire lk_demand = lk_valid_s7 && (lk_src == SCTL_SRC_DEMAND);
  wire lk_replay = lk_valid_s7 && (lk_src == SCTL_SRC_REPLAY);

  bslc_sctl_dec_commit #(
      .ROW_W (ROW_W),
      .MSHRS (MSHRS),
      .DENT_W(DENT_W)
  ) u_commit (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lk_valid_s7           (lk_valid_s7),
      .lk_demand_s7          (lk_demand),
      .lk_replay_s7          (lk_replay),
      .lk_pass_s7            (lk_valid_s7 && lk_mshr_pass),
      .lk_data_pass_s7       (lk_valid_s7 && lk_mnt && lk_ref[0]),
      .lk_evict_s7           (lk_valid_s7 && lk_evict),
      .lk_capture_s7         (lk_valid_s7 && lk_capture),
      .lk_move_s7            (lk_valid_s7 && lk_move),
      .lk_req_s7             (lk_req),
      .lk_wslot_s7           (lk_wslot),
      .lk_wfull_s7           (lk_wfull),
      .lk_ref_s7             (lk_ref),
      .lk_part_s7            (lk_part),
      .lk_act_retry_s7       (lk_act_retry),
      .lk_act_squash_s7      (lk_act_squash),
      .lk_hold_sel_s7        (lk_hold_sel),
      .lk_entry_slot_s7      (retry_match_slot_s7),
      .lk_entry_gen_s7       (retry_match_gen_s7),
      .lk_line_holder_s7     (lk_line_holder),
      .lk_loc_holder_s7      (lk_loc_holder),
      .lk_wbt_holder_s7      (lk_wbt_holder),
      .lk_wbt_gen_s7         (lk_wbt_gen),
      .lk_trk_line_holder_s7 (lk_trk_line_holder),
      .lk_trk_loc_holder_s7  (lk_trk_loc_holder),
      .lk_stop_row_s7        (stop_row_s7),
      .mshr_gen              (mshr_gen),
      .trk_gen               (trk_gen),
      .lk_retry_slot_s7      ((lk_src == SCTL_SRC_REPLAY) ? lk_ref[4:0] : retry_free_slot),
      .lk_ev_hit_s7          (lk_ev_hit),
      .lk_ev_miss_s7         (lk_ev_miss),
      .lk_we_sel_s7          (lk_we_sel),
      .lk_own_vec_s7         (lk_own_vec),
      .lk_owner_vec_s7       (lk_owner_vec),
      .lk_hit_vec_s7         (lk_hit_vec),
      .lk_mnt_vec_s7         (mn_we),
      .lk_move_vec_s7        (lk_vic_vec | lk_trk_vec),
      .lk_pick_vec_s7        (lk_pick_vec),
      .lk_bank_entry_s7      (lk_bank_entry),
      .lk_entry_draw_s7      (lk_entry_draw),
      .lk_bank_rows_s7       (lk_bank_rows),
      .lk_alt_vec_s7         (lk_alt_vec),
      .lk_alt_row_s7         (lk_cap_row),
      .lk_owner_s7           (lk_owner_s7),
      .lk_corr_s7            (lk_corr),
      .lk_ecc_single_s7      (lk_ecc_single),
      .lk_ecc_double_s7      (lk_ecc_double),
      .lk_retire_s7          (lk_retire),
      .lk_err_pick_s7        (rp_pick_s7),
      .lk_mshr_alloc_s7      (lk_mshr_alloc),
      .lk_mshr_install_s7    (lk_mshr_install),
      .lk_mshr_evict_s7      (lk_mshr_evict),
      .lk_mshr_idx_s7        (mshr_free_idx),
      .lk_fill_fptr_s7       (lk_fill_fptr),
      .lk_q1_valid_s7        (lk_q1_valid),
      .lk_q1_pick_s7         (lk_q1_pick),
      .lk_q1_dirty_s7        (lk_q1_dirty),
      .lk_q2_fill_s7         (lk_q2_fill),
      .lk_pick_fptr_s7       (lk_pick_ent[BSLC_TE_FPTR_LSB+:FPTR_W]),
      .lk_pick_tag_s7        (lk_pick_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W]),
      .lk_pick_part_s7       (lk_pick_ent[BSLC_TE_PART_LSB+:BSLC_PART_W]),
      .lk_pick_dirty_s7      (lk_pick_dirty),
      .lk_q1_s7              (lk_q1_rec),
      .lk_q2_valid_s7        (lk_q2_valid),
      .lk_q2_s7              (lk_q2_rec),
      .lk_poison_clear_s7    (lk_poison_clear),
      .lk_poison_match_s7    (poison_match_s7),
      .lk_hit_check_s7       (lk_hit_check),
      .lk_draw_use_s7        (lk_draw_use),
      .lk_draw_dent_s7       (draw_dent_s7),
      .lk_rp_we_s7           (lk_rp_we),
      .lk_rp_waddr_s7        (lk_rp_waddr[DENT_W-1:0]),
      .lk_rp_fill_s7         (lk_rp_fill),
      .lk_rp_wdata_s7        (lk_rp_wdata),
      .lk_no_fill_s7         (lk_no_fill),
      .lk_pass_release_s7    (lk_pass_release),
      .lk_pass_wait_s7       (lk_pass_wait),
      .lk_evict_done_s7      (lk_evict_done),
      .lk_evict_redraw_s7    (lk_evict_redraw),
      .lk_cap_abandon_s7     (lk_cap_abandon),
      .lk_cap_vec_s7         (lk_cap_vec),
      .lk_move_ok_s7         (lk_move_ok),
      .lk_move_dirty_s7      (lk_move_dirty),
      .lk_trk_write_s7       (lk_trk_write),
      .dlock_hit_s8          (dlock_hit_s8),
      .dlock_kind_s8         (dlock_kind_s8),
      .dlock_idx_s8          (dlock_idx_s8),
      .dlock_gen_s8          (dlock_gen_s8),
      .draw_take_s8          (draw_take_s8),
      .sctl_valid_s8         (sctl_valid_s8),
      .sctl_req_s8           (sctl_req_s8),
      .sctl_wslot_s8         (sctl_wslot_s8),
      .sctl_wfull_s8         (sctl_wfull_s8),
      .sctl_ref_s8           (sctl_ref_s8),
      .sctl_act_s8           (sctl_act_s8),
      .sctl_ev_hit_s8        (sctl_ev_hit_s8),
      .sctl_ev_miss_s8       (sctl_ev_miss_s8),
      .sctl_tag_we_s8        (sctl_tag_we_s8),
      .sctl_tag_entry_s8     (sctl_tag_entry_s8),
      .sctl_tag_waddr_s8     (sctl_tag_waddr_s8),
      .sctl_owner_s8         (sctl_owner_s8),
      .sctl_mshr_alloc_s8    (sctl_mshr_alloc_s8),
      .sctl_mshr_idx_s8      (sctl_mshr_idx_s8),
      .sctl_mshr_bank_s8     (sctl_mshr_bank_s8),
      .sctl_mshr_row_s8      (sctl_mshr_row_s8),
      .sctl_mshr_install_s8  (sctl_mshr_install_s8),
      .sctl_mshr_dent_s8     (sctl_mshr_dent_s8),
      .sctl_mshr_evict_s8    (sctl_mshr_evict_s8),
      .sctl_pass_release_s8  (sctl_pass_release_s8),
      .sctl_pass_again_s8    (sctl_pass_again_s8),
      .sctl_evict_done_s8    (sctl_evict_done_s8),
      .sctl_evict_redraw_s8  (sctl_evict_redraw_s8),
      .sctl_redraw_dent_s8   (sctl_redraw_dent_s8),
      .sctl_q1_valid_s8      (sctl_q1_valid_s8),
      .sctl_q1_s8            (sctl_q1_s8),
      .sctl_q2_valid_s8      (sctl_q2_valid_s8),
      .sctl_q2_s8            (sctl_q2_s8),
      .sctl_wbt_dlock_s8     (sctl_wbt_dlock_s8),
      .sctl_wbt_dlock_dent_s8(sctl_wbt_dlock_dent_s8),
      .sctl_retry_push_s8    (sctl_retry_push_s8),
      .sctl_retry_new_s8     (sctl_retry_new_s8),
      .sctl_retry_slot_s8    (sctl_retry_slot_s8),
      .sctl_hold_kind_s8     (sctl_hold_kind_s8),
      .sctl_hold_idx_s8      (sctl_hold_idx_s8),
      .sctl_hold_gen_s8      (sctl_hold_gen_s8),
      .sctl_retry_leave_s8   (sctl_retry_leave_s8),
      .sctl_poison_clear_s8  (sctl_poison_clear_s8),
      .sctl_poison_vec_s8    (sctl_poison_vec_s8),
      .sctl_mshr_ret_s8      (sctl_mshr_ret_s8),
      .sctl_wbt_ret_s8       (sctl_wbt_ret_s8),
      .sctl_dop_ret_s8       (sctl_dop_ret_s8),
      .sctl_retry_ret_s8     (sctl_retry_ret_s8),
      .sctl_cap_commit_s8    (sctl_cap_commit_s8),
      .sctl_cap_abandon_s8   (sctl_cap_abandon_s8),
      .sctl_cap_retry_s8     (sctl_cap_retry_s8),
      .sctl_cap_vec_s8       (sctl_cap_vec_s8),
      .sctl_move_commit_s8   (sctl_move_commit_s8),
      .sctl_move_fail_s8     (sctl_move_fail_s8),
      .sctl_move_bank_s8     (sctl_move_bank_s8),
      .sctl_move_row_s8      (sctl_move_row_s8),
      .sctl_move_dirty_s8    (sctl_move_dirty_s8),
      .sctl_trk_write_s8     (sctl_trk_write_s8),
      .sctl_trk_write_idx_s8 (sctl_trk_write_idx_s8),
      .sctl_rp_we_s8         (sctl_rp_we_s8),
      .sctl_rp_waddr_s8      (sctl_rp_waddr_s8),
      .sctl_rp_wdata_s8      (sctl_rp_wdata_s8)
  );

endmodule
