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
  localparam WAYS = BSLC_DEC_WAYS;
  localparam TRACKERS = SCTL_DEC_TRACKERS;
  localparam TE_W = BSLC_TE_W_DEC;
  localparam FPTR_W = BSLC_DATA_IDX_W;

  integer b;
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

  // TAG CHECK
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
  wire [4:0] lk_pick_bank;
  wire [ROW_W-1:0] lk_pick_row;
  // The valid, dirty and epoch bits of the picked entry arrive apart.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TE_W-1:0] lk_pick_ent;
  /* verilator lint_on UNUSEDSIGNAL */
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
      .lk_pick_bank    (lk_pick_bank),
      .lk_pick_row     (lk_pick_row),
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

  // While lost dirty data is flagged, a miss other than a full-line write
  // answers with an error, because memory may hold a stale copy of the line.
  wire lk_err_miss = !(lk_write && lk_wfull) && (lk_poisoned || (loss && !lk_hit));

  // A fill takes an invalid tag and a drawn entry, or a victim and its
  // entry. An over-cap partition with a candidate of its own takes the
  // victim path.
  wire lk_fill_inv = lk_fill_any && !lk_use_own;
  wire lk_has_fill = lk_fill_inv ? draw_valid_s7 : (lk_vic_any && !lk_vic_held);

  // A capture whose row holds a tag that an MSHR is about to evict through
  // its data entry is abandoned, because the move would leave that tag
  // pointing at the entry after the fill has replaced it.
  wire lk_cap_held = |(lk_cap_vec & dent_held_s7);

  // FIELD BUILDERS
  function [TE_W-1:0] make_entry;
    input valid;
    input dirty;
    input epoch;
    input [3:0] part;
    input [31:0] tag;
    input [FPTR_W-1:0] fptr;
    begin
      make_entry = {fptr, valid, dirty, epoch, part, tag};
    end
  endfunction

  function [FPTR_W-1:0] dent_field;
    input [DENT_W-1:0] dent;
    integer i;
    begin
      dent_field = {FPTR_W{1'b0}};
      for (i = 0; i < DENT_W; i = i + 1) begin
        dent_field[i] = dent[i];
      end
    end
  endfunction

  function [BSLC_RP_W-1:0] make_rptr;
    input [4:0] bank;
    input [ROW_W-1:0] row;
    integer i;
    begin
      make_rptr = {BSLC_RP_W{1'b0}};
      make_rptr[BSLC_RP_VALID_BIT] = 1'b1;
      make_rptr[BSLC_RP_SKEW_BIT] = (bank >= WAYS);
      make_rptr[BSLC_RP_WAY_LSB+:4] = (bank >= WAYS) ? (bank[3:0] - 4'd12) : bank[3:0];
      for (i = 0; i < ROW_W; i = i + 1) begin
        make_rptr[BSLC_RP_ROW_LSB+i] = row[i];
      end
    end
  endfunction

  function [SCTL_Q_W-1:0] make_q;
    input dop;
    input [3:0] kind;
    input [FPTR_W-1:0] loc;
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

  // TRACKER TABLES
  // Padded to the 32 values of a tracker number, so no select runs past the
  // end of a table.
  localparam TRK_SLOTS = 32;
  wire [TRK_SLOTS*DENT_W-1:0] trk_dent_pad = {{((TRK_SLOTS - TRACKERS) * DENT_W) {1'b0}}, trk_dent};
  wire [2*TRK_SLOTS-1:0] trk_gen_pad = {{(2 * (TRK_SLOTS - TRACKERS)) {1'b0}}, trk_gen};
  wire [TRK_SLOTS-1:0] trk_dirty_pad = {{(TRK_SLOTS - TRACKERS) {1'b0}}, trk_dirty};

  // DATA ENTRIES
  wire [FPTR_W-1:0] lk_hit_fptr = lk_hit_ent[BSLC_TE_FPTR_LSB+:FPTR_W];
  wire [FPTR_W-1:0] lk_pick_fptr = lk_pick_ent[BSLC_TE_FPTR_LSB+:FPTR_W];
  wire [FPTR_W-1:0] lk_draw_fptr = dent_field(draw_dent_s7);
  wire [FPTR_W-1:0] lk_trk_fptr = dent_field(trk_dent_pad[DENT_W*lk_trk+:DENT_W]);
  wire [FPTR_W-1:0] lk_motion_fptr = dent_field(trk_dent_pad[DENT_W*lk_trk_line_holder+:DENT_W]);
  wire [FPTR_W-1:0] lk_fill_fptr = lk_fill_inv ? lk_draw_fptr : lk_pick_fptr;
  wire [FPTR_W-1:0] lk_evict_dent = lk_rp_double ? lk_draw_fptr : lk_op_dent;
  wire [TE_W-1:0] lk_dirty_bit = {{(TE_W - 1) {1'b0}}, 1'b1} << BSLC_TE_DIRTY_BIT;
  wire [4:0] lk_own_bank = lk_aux[SCTL_AUX_SKEW_BIT] ?
      (5'd12 + {1'b0, lk_aux[SCTL_AUX_WAY_LSB+:4]}) : {1'b0, lk_aux[SCTL_AUX_WAY_LSB+:4]};
  wire [ROW_W-1:0] lk_own_row = lk_aux[SCTL_AUX_ROW_LSB+:ROW_W];

  // DECISION
  reg lk_act_retry;
  reg lk_act_squash;
  reg [SCTL_HOLD_KIND_W-1:0] lk_hold_kind;
  reg [SCTL_HOLD_IDX_W-1:0] lk_hold_idx;
  reg [1:0] lk_hold_gen;
  reg lk_ev_hit;
  reg lk_ev_miss;
  reg [BANKS-1:0] lk_op_we;
  reg lk_mshr_alloc;
  reg lk_mshr_install;
  reg lk_mshr_evict;
  reg lk_q1_valid;
  reg [SCTL_Q_W-1:0] lk_q1;
  reg lk_q2_valid;
  reg [SCTL_Q_W-1:0] lk_q2;
  reg lk_poison_clear;
  reg lk_hit_check;
  reg lk_draw_use;
  reg lk_rp_we;
  // A build with fewer data entries uses the low bits of the address.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [FPTR_W-1:0] lk_rp_waddr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [BSLC_RP_W-1:0] lk_rp_wdata;
  reg lk_pass_release;
  reg lk_pass_wait;
  reg lk_evict_done;
  reg lk_evict_redraw;
  reg lk_cap_abandon;
  reg lk_move_ok;
  reg lk_trk_write;
  reg lk_fill_reach;

  always @* begin
    lk_fill_reach   = 1'b0;
    lk_act_retry    = 1'b0;
    lk_act_squash   = 1'b0;
    lk_hold_kind    = SCTL_HOLD_NONE;
    lk_hold_idx     = {SCTL_HOLD_IDX_W{1'b0}};
    lk_hold_gen     = 2'd0;
    lk_ev_hit       = 1'b0;
    lk_ev_miss      = 1'b0;
    lk_op_we        = {BANKS{1'b0}};
    lk_mshr_alloc   = 1'b0;
    lk_mshr_install = 1'b0;
    lk_mshr_evict   = 1'b0;
    lk_q1_valid     = 1'b0;
    lk_q1           = {SCTL_Q_W{1'b0}};
    lk_q2_valid     = 1'b0;
    lk_q2           = {SCTL_Q_W{1'b0}};
    lk_poison_clear = 1'b0;
    lk_hit_check    = 1'b0;
    lk_draw_use     = 1'b0;
    lk_rp_we        = 1'b0;
    lk_rp_waddr     = lk_pick_fptr;
    lk_rp_wdata     = make_rptr(lk_pick_bank, lk_pick_row);
    lk_pass_release = 1'b0;
    lk_pass_wait    = 1'b0;
    lk_evict_done   = 1'b0;
    lk_evict_redraw = 1'b0;
    lk_cap_abandon  = 1'b0;
    lk_move_ok      = 1'b0;
    lk_trk_write    = 1'b0;

    if (lk_evict) begin
      // EVICT PASS
      // After an uncorrectable pointer the entry stays with its unknown owner
      // and the own tag takes a new draw. An entry handed out in order has no
      // owner, so the pass then commits at once at the new entry. A random one
      // gets a pass of its own, and without a ready entry the pass goes again.
      // An own tag lost to a tag error is not written back, and the fill then
      // lands in an entry without an owner. A clean holds its line in place
      // until its B, so that a failed one can mark it dirty again, and a pass
      // whose owner is clean-locked waits for the clean.
      if ((lk_rp_double && !draw_valid_s7) || |(lk_owner_vec & mnt_loc_lock_s7)) begin
        lk_pass_wait = 1'b1;
      end else begin
        if (lk_rp_double) begin
          lk_op_we        = lk_own_ok ? lk_own_vec : {BANKS{1'b0}};
          lk_draw_use     = 1'b1;
          lk_evict_redraw = 1'b1;
        end else begin
          lk_op_we = lk_owner_vec;
          if (lk_owner_dirty) begin
            lk_q1_valid = 1'b1;
            lk_q1 = make_q(
              1'b1,
              SCTL_DOP_VICTIM_RD,
              lk_op_dent,
              6'd0,
              lk_pick_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W],
              1'b1,
              lk_pick_ent[BSLC_TE_PART_LSB+:BSLC_PART_W],
              Q_LOCK
            );
          end
        end
        if (!lk_rp_double || draw_seq_s7) begin
          lk_evict_done = 1'b1;
          lk_rp_we      = 1'b1;
          lk_rp_waddr   = lk_evict_dent;
          lk_rp_wdata   = make_rptr(lk_own_bank, lk_own_row);
          lk_q2_valid   = 1'b1;
          if (!lk_write) begin
            lk_q2 = make_q(1'b0, SCTL_DOP_RD_HIT, lk_evict_dent, lk_ref, lk_tag, 1'b0, lk_part,
                           Q_READ_FILL);
          end else if (!lk_wfull) begin
            lk_q2 = make_q(1'b0, SCTL_DOP_MSHR_LOAD, lk_evict_dent, lk_ref, lk_tag, 1'b0, lk_part,
                           Q_MERGE_FILL);
          end else begin
            // A full-line write has nothing to fetch, so its MSHR is freed
            // here and the line hits behind the queued write.
            lk_pass_release = 1'b1;
            lk_q2 =
                make_q(1'b1, SCTL_DOP_WR_FULL, lk_evict_dent, 6'd0, lk_tag, 1'b0, lk_part, Q_PLAIN);
          end
        end
      end
    end else if (lk_inval) begin
      // FAILED-FILL INVALIDATE
      // The data entry keeps its reverse pointer and is reclaimed by the
      // owner check when it is next drawn.
      lk_pass_release = 1'b1;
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
      lk_cap_abandon = lk_cap_held;
    end else if (lk_move) begin
      // DESTINATION PASS
      // The destination takes the tag with its data entry and the source is
      // cleared in the same commit. No data moves.
      if (lk_vic_any) begin
        lk_move_ok  = 1'b1;
        lk_op_we    = lk_vic_vec | ({{(BANKS - 1) {1'b0}}, 1'b1} << lk_trk);
        lk_rp_we    = 1'b1;
        lk_rp_waddr = lk_trk_fptr;
        if (lk_pick_dirty) begin
          lk_q1_valid = 1'b1;
          lk_q1 = make_q(
            1'b1,
            SCTL_DOP_VICTIM_RD,
            lk_pick_fptr,
            6'd0,
            lk_pick_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W],
            1'b1,
            lk_pick_ent[BSLC_TE_PART_LSB+:BSLC_PART_W],
            Q_LOCK
          );
        end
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
      // The write goes in place to the line's data entry, and the tracker
      // carries the dirty state to the destination tag.
      lk_ev_hit = 1'b1;
      lk_trk_write = 1'b1;
      lk_q2_valid = 1'b1;
      lk_q2 = make_q(
        1'b1,
        lk_wfull ? SCTL_DOP_WR_FULL : SCTL_DOP_WR_MERGE,
        lk_motion_fptr,
        6'd0,
        lk_tag,
        1'b1,
        lk_part,
        Q_PLAIN
      );
    end else if (lk_trk_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_TRK_LINE;
      lk_hold_idx  = {6'd0, lk_trk_line_holder};
      lk_hold_gen  = trk_gen_pad[2*lk_trk_line_holder+:2];
    end else if (lk_hit && lk_hit_mshr_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_MSHR;
      lk_hold_idx  = {5'd0, lk_loc_holder};
      lk_hold_gen  = mshr_gen[2*lk_loc_holder+:2];
    end else if (lk_hit && lk_hit_trk_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_TRK_FREE;
      lk_hold_idx  = {6'd0, lk_trk_loc_holder};
      lk_hold_gen  = trk_gen_pad[2*lk_trk_loc_holder+:2];
    end else if (lk_err_miss) begin
      // POISONED LINE OR LOST DATA
      lk_ev_miss = 1'b1;
      lk_q2_valid = 1'b1;
      lk_q2 = make_q(1'b1, SCTL_DOP_RD_ERR, {FPTR_W{1'b0}}, 6'd0, lk_tag, 1'b0, lk_part, Q_PLAIN);
      lk_q2[SCTL_Q_RESP_LSB+:2] = BSLC_RESP_SLVERR;
      lk_q2[SCTL_Q_WRITE_BIT] = lk_write;
    end else if (lk_hit) begin
      // HIT
      // The data-entry locks of the hit are compared at S7 and applied at S8.
      lk_ev_hit       = 1'b1;
      lk_hit_check    = 1'b1;
      lk_q2_valid     = 1'b1;
      lk_poison_clear = lk_poisoned;
      if (lk_write) begin
        lk_op_we = lk_hit_vec;
        lk_q2 = make_q(
          1'b1,
          lk_wfull ? SCTL_DOP_WR_FULL : SCTL_DOP_WR_MERGE,
          lk_hit_fptr,
          6'd0,
          lk_tag,
          lk_hit_ent[BSLC_TE_DIRTY_BIT],
          lk_part,
          Q_PLAIN
        );
      end else begin
        lk_q2 = make_q(
          1'b1,
          SCTL_DOP_RD_HIT,
          lk_hit_fptr,
          6'd0,
          lk_tag,
          lk_hit_ent[BSLC_TE_DIRTY_BIT],
          lk_part,
          Q_PLAIN
        );
      end
    end else if (lk_alloc) begin
      // ALLOCATING MISS
      lk_fill_reach   = 1'b1;
      lk_ev_miss      = 1'b1;
      lk_poison_clear = lk_poisoned;
      lk_mshr_install = 1'b1;
      lk_op_we        = lk_pick_vec;
      lk_rp_waddr     = lk_fill_fptr;
      lk_draw_use     = lk_fill_inv;
      if (!lk_fill_inv && lk_pick_dirty) begin
        lk_q1_valid = 1'b1;
        lk_q1 = make_q(
          1'b1,
          SCTL_DOP_VICTIM_RD,
          lk_pick_fptr,
          6'd0,
          lk_pick_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W],
          1'b1,
          lk_pick_ent[BSLC_TE_PART_LSB+:BSLC_PART_W],
          Q_LOCK
        );
      end
      if (lk_fill_inv && !draw_seq_s7) begin
        // A random draw waits for the evict pass before its fetch, its
        // full-line write and the reverse pointer of the new owner.
        lk_mshr_alloc = 1'b1;
        lk_mshr_evict = 1'b1;
        if (lk_write && !lk_wfull) begin
          lk_q2_valid = 1'b1;
          lk_q2 = make_q(1'b1, SCTL_DOP_MSHR_LOAD, lk_fill_fptr, mshr_free_idx, lk_tag, 1'b0,
                         lk_part, Q_PLAIN);
        end
      end else begin
        lk_rp_we    = 1'b1;
        lk_q2_valid = 1'b1;
        if (!lk_write) begin
          lk_mshr_alloc = 1'b1;
          lk_q2 = make_q(1'b0, SCTL_DOP_RD_HIT, lk_fill_fptr, mshr_free_idx, lk_tag, 1'b0, lk_part,
                         Q_READ_FILL);
        end else if (!lk_wfull) begin
          lk_mshr_alloc = 1'b1;
          lk_q2 = make_q(
            1'b1,
            SCTL_DOP_MSHR_LOAD,
            lk_fill_fptr,
            mshr_free_idx,
            lk_tag,
            1'b0,
            lk_part,
            Q_MERGE_FILL
          );
        end else begin
          lk_q2 = make_q(1'b1, SCTL_DOP_WR_FULL, lk_fill_fptr, 6'd0, lk_tag, 1'b0, lk_part, Q_PLAIN);
        end
      end
    end else begin
      // NON-ALLOCATING MISS
      lk_ev_miss      = 1'b1;
      lk_q2_valid     = 1'b1;
      lk_poison_clear = lk_poisoned;
      if (!lk_write) begin
        lk_mshr_alloc = 1'b1;
        lk_q2 = make_q(1'b0, SCTL_DOP_RD_HIT, {FPTR_W{1'b0}}, mshr_free_idx, lk_tag, 1'b0, lk_part,
                       Q_READ_AROUND);
      end else begin
        lk_q2 =
            make_q(1'b1, SCTL_DOP_WR_AROUND, {FPTR_W{1'b0}}, 6'd0, lk_tag, 1'b0, lk_part, Q_LOCK);
      end
    end

    // NO CANDIDATE
    // Tested after the chain and not in it, because the victim draw arrives
    // last. An allocating miss without a candidate drops what the chain
    // built. An invalid tag without a ready draw, or a victim whose entry is
    // held, replays at once and draws again. Otherwise the op waits for a
    // holder of a candidate, or for the stopped row.
    if (lk_fill_reach && !lk_has_fill) begin
      lk_ev_miss      = 1'b0;
      lk_poison_clear = 1'b0;
      lk_mshr_install = 1'b0;
      lk_op_we        = {BANKS{1'b0}};
      lk_rp_waddr     = lk_pick_fptr;
      lk_draw_use     = 1'b0;
      lk_q1_valid     = 1'b0;
      lk_q1           = {SCTL_Q_W{1'b0}};
      lk_mshr_alloc   = 1'b0;
      lk_mshr_evict   = 1'b0;
      lk_q2_valid     = 1'b0;
      lk_q2           = {SCTL_Q_W{1'b0}};
      lk_rp_we        = 1'b0;
      lk_act_retry    = 1'b1;
      if (lk_fill_inv || lk_vic_any) begin
        lk_hold_kind = SCTL_HOLD_NONE;
      end else if (mshr_loc_lock_s7 != {BANKS{1'b0}}) begin
        lk_hold_kind = SCTL_HOLD_MSHR;
        lk_hold_idx  = {5'd0, lk_loc_holder};
        lk_hold_gen  = mshr_gen[2*lk_loc_holder+:2];
      end else if (trk_loc_match_s7 != {TRACKERS{1'b0}}) begin
        lk_hold_kind = SCTL_HOLD_TRK_FREE;
        lk_hold_idx  = {6'd0, lk_trk_loc_holder};
        lk_hold_gen  = trk_gen_pad[2*lk_trk_loc_holder+:2];
      end else if (lk_any_unlocked) begin
        lk_hold_kind = SCTL_HOLD_ROW;
        lk_hold_idx  = stop_row_s7;
      end
    end
  end

  // BANK ENTRIES
  // Each bank gets the entry the op would write there, worked out without
  // the picks where it can be, so mostly the write enables wait for them.
  // Banks that are not written keep the stored entry, which a capture takes.
  // A fill into a victim takes the victim's own data entry, so each bank
  // uses its stored pointer. Only the picked bank is written, and the
  // pointer picked across the banks stays off this path.
  reg [BANKS*TE_W-1:0] lk_bank_entry;
  reg [   BANKS-1:0] lk_bank_epoch;
  reg [  FPTR_W-1:0] lk_bank_fill_fptr;
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      lk_bank_epoch[b] = (b < WAYS) ? lk_epoch_s7[0] : lk_epoch_s7[1];
      lk_bank_fill_fptr = lk_fill_inv ? lk_draw_fptr :
          lk_ent[TE_W*b+BSLC_TE_FPTR_LSB+:FPTR_W];
      if (lk_evict) begin
        lk_bank_entry[TE_W*b+:TE_W] = lk_rp_double ? {lk_draw_fptr, lk_own_fields} : {TE_W{1'b0}};
      end else if (lk_inval || (lk_move && (b[4:0] == lk_trk))) begin
        lk_bank_entry[TE_W*b+:TE_W] = {TE_W{1'b0}};
      end else if (lk_pass) begin
        lk_bank_entry[TE_W*b+:TE_W] = mn_entry[TE_W*b+:TE_W];
      end else if (lk_move) begin
        lk_bank_entry[TE_W*b+:TE_W] =
            make_entry(1'b1, trk_dirty_pad[lk_trk], lk_bank_epoch[b], lk_part, lk_tag, lk_trk_fptr);
      end else if (lk_capture) begin
        // A capture carries tag zero, which can match a stored line, so it
        // is tested ahead of the hit to keep the dirty bits it hands over.
        lk_bank_entry[TE_W*b+:TE_W] = lk_ent[TE_W*b+:TE_W];
      end else if (lk_hit) begin
        lk_bank_entry[TE_W*b+:TE_W] = lk_ent[TE_W*b+:TE_W] | lk_dirty_bit;
      end else begin
        lk_bank_entry[TE_W*b+:TE_W] =
            make_entry(1'b1, lk_write, lk_bank_epoch[b], lk_part, lk_tag, lk_bank_fill_fptr);
      end
    end
  end

  // The source of a move is written at its captured row, off the read rows.
  wire [BANKS-1:0] lk_alt_vec = lk_move ? ({{(BANKS - 1) {1'b0}}, 1'b1} << lk_trk) : {BANKS{1'b0}};

  // HIT AND CAPTURE CHECKS
  assign lk_cap_s7       = lk_valid_s7 && lk_capture;
  assign lk_cap_vec_s7   = lk_cap_vec;
  assign lk_hit_valid_s7 = lk_valid_s7 && lk_hit;
  assign lk_hit_dent_s7  = lk_hit_fptr[DENT_W-1:0];

  // COMMIT RECORD
  wire lk_demand = lk_valid_s7 && (lk_src == SCTL_SRC_DEMAND);
  wire lk_replay = lk_valid_s7 && (lk_src == SCTL_SRC_REPLAY);

  bslc_sctl_dec_commit #(
      .ROW_W (ROW_W),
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
      .lk_hold_kind_s7       (lk_hold_kind),
      .lk_hold_idx_s7        (lk_hold_idx),
      .lk_hold_gen_s7        (lk_hold_gen),
      .lk_retry_slot_s7      ((lk_src == SCTL_SRC_REPLAY) ? lk_ref[4:0] : retry_free_slot),
      .lk_ev_hit_s7          (lk_ev_hit),
      .lk_ev_miss_s7         (lk_ev_miss),
      .lk_op_we_s7           (lk_op_we),
      .lk_bank_entry_s7      (lk_bank_entry),
      .lk_bank_rows_s7       (lk_bank_rows),
      .lk_alt_vec_s7         (lk_alt_vec),
      .lk_alt_row_s7         (lk_cap_row),
      .lk_owner_s7           (lk_owner_s7),
      .lk_corr_s7            (lk_corr),
      .lk_ecc_single_s7      (lk_ecc_single),
      .lk_ecc_double_s7      (lk_ecc_double),
      .lk_syndrome_s7        (lk_syndrome),
      .lk_rp_single_s7       (lk_rp_single),
      .lk_rp_double_s7       (lk_rp_double),
      .lk_rp_syndrome_s7     (lk_rp_syndrome),
      .lk_op_dent_s7         (lk_op_dent[DENT_W-1:0]),
      .lk_mshr_alloc_s7      (lk_mshr_alloc),
      .lk_mshr_install_s7    (lk_mshr_install),
      .lk_mshr_evict_s7      (lk_mshr_evict),
      .lk_mshr_idx_s7        (mshr_free_idx),
      .lk_pick_bank_s7       (lk_pick_bank),
      .lk_pick_row_s7        (lk_pick_row),
      .lk_fill_dent_s7       (lk_fill_fptr[DENT_W-1:0]),
      .lk_q1_valid_s7        (lk_q1_valid),
      .lk_q1_s7              (lk_q1 | lk_q_base),
      .lk_q2_valid_s7        (lk_q2_valid),
      .lk_q2_s7              (lk_q2 | lk_q_base),
      .lk_poison_clear_s7    (lk_poison_clear),
      .lk_poison_match_s7    (poison_match_s7),
      .lk_hit_check_s7       (lk_hit_check),
      .lk_draw_use_s7        (lk_draw_use),
      .lk_draw_dent_s7       (draw_dent_s7),
      .lk_rp_we_s7           (lk_rp_we),
      .lk_rp_waddr_s7        (lk_rp_waddr[DENT_W-1:0]),
      .lk_rp_wdata_s7        (lk_rp_wdata),
      .lk_pass_release_s7    (lk_pass_release),
      .lk_pass_wait_s7       (lk_pass_wait),
      .lk_evict_done_s7      (lk_evict_done),
      .lk_evict_redraw_s7    (lk_evict_redraw),
      .lk_cap_abandon_s7     (lk_cap_abandon),
      .lk_cap_vec_s7         (lk_cap_vec),
      .lk_move_ok_s7         (lk_move_ok),
      .lk_move_dirty_s7      (trk_dirty_pad[lk_trk]),
      .lk_trk_write_s7       (lk_trk_write),
      .lk_trk_write_idx_s7   (lk_trk_line_holder),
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
      .sctl_ecc_valid_s8     (sctl_ecc_valid_s8),
      .sctl_ecc_uncorr_s8    (sctl_ecc_uncorr_s8),
      .sctl_ecc_array_s8     (sctl_ecc_array_s8),
      .sctl_ecc_bank_s8      (sctl_ecc_bank_s8),
      .sctl_ecc_row_s8       (sctl_ecc_row_s8),
      .sctl_ecc_dent_s8      (sctl_ecc_dent_s8),
      .sctl_ecc_syndrome_s8  (sctl_ecc_syndrome_s8),
      .sctl_ecc_line_valid_s8(sctl_ecc_line_valid_s8),
      .sctl_ecc_tag_s8       (sctl_ecc_tag_s8),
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
