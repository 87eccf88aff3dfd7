// Decoupled S8 commit record: the registered S7 decision and its late drops.
module bslc_sctl_dec_commit #(
    parameter ROW_W  = 10,
    parameter MSHRS  = 64,
    parameter DENT_W = 14
) (
    input clk,
    input rst_n,

    // S7 op kind
    input lk_valid_s7,
    input lk_demand_s7,
    input lk_replay_s7,
    input lk_pass_s7,
    input lk_data_pass_s7,
    input lk_evict_s7,
    input lk_capture_s7,
    input lk_move_s7,

    // S7 op fields
    input [47:0] lk_req_s7,
    input [ 4:0] lk_wslot_s7,
    input        lk_wfull_s7,
    input [ 5:0] lk_ref_s7,
    input [ 3:0] lk_part_s7,

    // S7 decision
    input        lk_act_retry_s7,
    input        lk_act_squash_s7,
    input [ 4:0] lk_retry_slot_s7,
    input        lk_ev_hit_s7,
    input        lk_ev_miss_s7,

    // holder choice and the candidates it picks from
    input [       6:0] lk_hold_sel_s7,
    input [       4:0] lk_entry_slot_s7,
    input [       1:0] lk_entry_gen_s7,
    input [       5:0] lk_line_holder_s7,
    input [       5:0] lk_loc_holder_s7,
    input [       5:0] lk_wbt_holder_s7,
    input [       1:0] lk_wbt_gen_s7,
    input [       4:0] lk_trk_line_holder_s7,
    input [       4:0] lk_trk_loc_holder_s7,
    input [      10:0] lk_stop_row_s7,
    input [MSHRS*2-1:0] mshr_gen,
    input [     2*24-1:0] trk_gen,

    // write-enable choice and the bank vectors it picks from
    input [ 5:0] lk_we_sel_s7,
    input [23:0] lk_own_vec_s7,
    input [23:0] lk_owner_vec_s7,
    input [23:0] lk_hit_vec_s7,
    input [23:0] lk_mnt_vec_s7,
    input [23:0] lk_move_vec_s7,
    input [23:0] lk_pick_vec_s7,

    // tag entries and their rows
    input [   24*53-1:0] lk_bank_entry_s7,
    input                lk_entry_draw_s7,
    input [24*ROW_W-1:0] lk_bank_rows_s7,
    input [        23:0] lk_alt_vec_s7,
    input [   ROW_W-1:0] lk_alt_row_s7,
    input [    24*5-1:0] lk_owner_s7,

    // tag ECC and retired locations
    input [24*53-1:0] lk_corr_s7,
    input [     23:0] lk_ecc_single_s7,
    input [     23:0] lk_ecc_double_s7,
    input [     23:0] lk_retire_s7,
    input [     23:0] lk_err_pick_s7,  // the one failing entry that is rewritten

    // MSHR, queue and poison
    input              lk_mshr_alloc_s7,
    input              lk_mshr_install_s7,
    input              lk_mshr_evict_s7,
    input [       5:0] lk_mshr_idx_s7,
    input [      13:0] lk_fill_fptr_s7,
    input              lk_q1_valid_s7,
    input [     101:0] lk_q1_s7,
    input              lk_q1_pick_s7,
    input              lk_q1_dirty_s7,
    input              lk_q2_valid_s7,
    input [     101:0] lk_q2_s7,
    input              lk_q2_fill_s7,
    input [      13:0] lk_pick_fptr_s7,
    input [      31:0] lk_pick_tag_s7,
    input [       3:0] lk_pick_part_s7,
    input              lk_pick_dirty_s7,
    input              lk_poison_clear_s7,
    input [       7:0] lk_poison_match_s7,

    // data entries, passes and relocation
    input              lk_hit_check_s7,
    input              lk_draw_use_s7,
    input [DENT_W-1:0] lk_draw_dent_s7,
    input              lk_rp_we_s7,
    input [DENT_W-1:0] lk_rp_waddr_s7,
    input              lk_rp_fill_s7,
    input [      15:0] lk_rp_wdata_s7,
    input              lk_no_fill_s7,
    input              lk_pass_release_s7,
    input              lk_pass_wait_s7,
    input              lk_evict_done_s7,
    input              lk_evict_redraw_s7,
    input              lk_cap_abandon_s7,
    input [      23:0] lk_cap_vec_s7,
    input              lk_move_ok_s7,
    input              lk_move_dirty_s7,
    input              lk_trk_write_s7,

    // data-entry lock of the S8 hit
    input        dlock_hit_s8,
    input [ 2:0] dlock_kind_s8,
    input [10:0] dlock_idx_s8,
    input [ 1:0] dlock_gen_s8,

    // S8 commit record
    output                    draw_take_s8,
    output reg                sctl_valid_s8,
    output reg [        47:0] sctl_req_s8,
    output reg [         4:0] sctl_wslot_s8,
    output reg                sctl_wfull_s8,
    output reg [         5:0] sctl_ref_s8,
    output     [         1:0] sctl_act_s8,
    output                    sctl_ev_hit_s8,
    output                    sctl_ev_miss_s8,
    output     [        23:0] sctl_tag_we_s8,
    output     [   24*53-1:0] sctl_tag_entry_s8,
    output     [24*ROW_W-1:0] sctl_tag_waddr_s8,
    output     [    24*5-1:0] sctl_owner_s8,
    output                    sctl_mshr_alloc_s8,
    output reg [         5:0] sctl_mshr_idx_s8,
    output     [         4:0] sctl_mshr_bank_s8,
    output     [   ROW_W-1:0] sctl_mshr_row_s8,
    output reg                sctl_mshr_install_s8,
    output     [  DENT_W-1:0] sctl_mshr_dent_s8,
    output reg                sctl_mshr_evict_s8,
    output                    sctl_pass_release_s8,
    output                    sctl_pass_again_s8,
    output                    sctl_evict_done_s8,
    output                    sctl_evict_redraw_s8,
    output reg [  DENT_W-1:0] sctl_redraw_dent_s8,
    output                    sctl_q1_valid_s8,
    output     [       101:0] sctl_q1_s8,
    output                    sctl_q2_valid_s8,
    output     [       101:0] sctl_q2_s8,
    output                    sctl_wbt_dlock_s8,
    output     [  DENT_W-1:0] sctl_wbt_dlock_dent_s8,
    output                    sctl_retry_push_s8,
    output                    sctl_retry_new_s8,
    output reg [         4:0] sctl_retry_slot_s8,
    output     [         2:0] sctl_hold_kind_s8,
    output     [        10:0] sctl_hold_idx_s8,
    output     [         1:0] sctl_hold_gen_s8,
    output                    sctl_retry_leave_s8,
    output                    sctl_poison_clear_s8,
    output reg [         7:0] sctl_poison_vec_s8,
    output                    sctl_mshr_ret_s8,
    output                    sctl_wbt_ret_s8,
    output     [         1:0] sctl_dop_ret_s8,
    output                    sctl_retry_ret_s8,
    output                    sctl_cap_commit_s8,
    output                    sctl_cap_abandon_s8,
    output                    sctl_cap_retry_s8,
    output reg [        23:0] sctl_cap_vec_s8,
    output                    sctl_move_commit_s8,
    output                    sctl_move_fail_s8,
    output     [         4:0] sctl_move_bank_s8,
    output     [   ROW_W-1:0] sctl_move_row_s8,
    output reg                sctl_move_dirty_s8,
    output                    sctl_trk_write_s8,
    output     [         4:0] sctl_trk_write_idx_s8,
    output                    sctl_rp_we_s8,
    output     [  DENT_W-1:0] sctl_rp_waddr_s8,
    output     [        15:0] sctl_rp_wdata_s8
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = SCTL_DEC_BANKS;
  localparam WAYS = BSLC_DEC_WAYS;
  localparam TRACKERS = SCTL_DEC_TRACKERS;
  localparam TE_W = BSLC_TE_W_DEC;

  integer             b;
  integer             k;

  // TAG ERRORS
  // An op that read a tag error replays, whatever the error report shows.
  // The repair entries of every failing bank are built from the decoder
  // flags, and only the picked one is written, because its enable is masked
  // at S8. The pick thus stays off the path into the entry registers.
  wire [BANKS-1:0] lk_ecc_err = lk_ecc_single_s7 | lk_ecc_double_s7;
  wire             lk_tag_err = |lk_ecc_err;

  // RESOURCE USE
  // Demands and replays hold an MSHR, a writeback tracker and two queue
  // entries from S0. Destination and evict passes, and maintenance steps
  // that may queue a writeback, hold the last two.
  wire lk_commit = !lk_act_retry_s7 && !lk_act_squash_s7;
  wire lk_held_mshr = lk_demand_s7 || lk_replay_s7;
  wire lk_held_data = lk_held_mshr || lk_move_s7 || lk_evict_s7 || lk_data_pass_s7;
  wire lk_q1_use = lk_commit && lk_q1_valid_s7;
  wire lk_q2_use = lk_commit && lk_q2_valid_s7;

  // PICK POINTER
  // The reverse pointer of the picked location is built from the pick beside
  // the decision, and only an evict pass writes another one.
  function [BSLC_RP_W-1:0] make_rptr_vec;
    input [BANKS-1:0] vec;
    input [ROW_W-1:0] row;
    reg [WAYS-1:0] way_vec;
    integer i;
    begin
      way_vec = vec[WAYS-1:0] | vec[BANKS-1:WAYS];
      make_rptr_vec = {BSLC_RP_W{1'b0}};
      make_rptr_vec[BSLC_RP_VALID_BIT] = 1'b1;
      make_rptr_vec[BSLC_RP_SKEW_BIT] = |vec[BANKS-1:WAYS];
      for (i = 0; i < WAYS; i = i + 1) begin
        make_rptr_vec[BSLC_RP_WAY_LSB+:4] = make_rptr_vec[BSLC_RP_WAY_LSB+:4] |
            ({4{way_vec[i]}} & i[3:0]);
      end
      for (i = 0; i < ROW_W; i = i + 1) begin
        make_rptr_vec[BSLC_RP_ROW_LSB+i] = row[i];
      end
    end
  endfunction

  wire lk_pick_skew = |lk_pick_vec_s7[BANKS-1:WAYS];
  wire [ROW_W-1:0] lk_pick_row = lk_pick_skew ? lk_bank_rows_s7[ROW_W*WAYS+:ROW_W] :
      lk_bank_rows_s7[0+:ROW_W];

  // DECISION REGISTERS
  // The decision and the replay flag are registered apart. An op that read
  // a tag entry with a nonzero syndrome drops its decision at S8, writes the
  // repairs and goes round again, so the replay sees the corrected entries.
  reg dc_replay_q;
  reg [1:0] dc_act_q;
  reg dc_ev_hit_q;
  reg dc_ev_miss_q;
  reg [SCTL_DEC_WSEL_W-1:0] dc_we_sel_q;
  reg dc_we_commit_q;
  reg [BANKS-1:0] dc_err_q;
  reg [BANKS-1:0] dc_alt_q;
  reg dc_mshr_alloc_q;
  reg dc_pass_q;
  reg dc_q1_use_q;
  reg dc_q1_dirty_q;
  reg dc_q1_pick_q;
  reg dc_q2_use_q;
  reg dc_q2_fill_q;
  reg dc_demand_q;
  reg dc_replay_src_q;
  reg dc_retry_q;
  reg dc_commit_q;
  reg [SCTL_DEC_HSEL_W-1:0] dc_hold_sel_q;
  reg dc_poison_clear_q;
  reg dc_held_mshr_q;
  reg dc_held_data_q;
  reg dc_capture_q;
  reg dc_move_q;
  reg dc_move_ok_q;
  reg dc_hit_check_q;
  reg dc_draw_use_q;
  reg dc_rp_we_q;
  reg dc_pass_release_q;
  reg dc_pass_wait_q;
  reg dc_evict_done_q;
  reg dc_evict_redraw_q;
  reg dc_cap_abandon_q;
  reg dc_trk_write_q;
  reg dc_no_fill_q;
  reg dc_entry_draw_q;
  reg dc_rp_fill_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_valid_s8     <= 1'b0;
      dc_replay_q       <= 1'b0;
      dc_act_q          <= SCTL_ACT_COMMIT;
      dc_ev_hit_q       <= 1'b0;
      dc_ev_miss_q      <= 1'b0;
      dc_we_sel_q       <= {SCTL_DEC_WSEL_W{1'b0}};
      dc_we_commit_q    <= 1'b0;
      dc_err_q          <= {BANKS{1'b0}};
      dc_alt_q          <= {BANKS{1'b0}};
      dc_mshr_alloc_q   <= 1'b0;
      dc_pass_q         <= 1'b0;
      dc_q1_use_q       <= 1'b0;
      dc_q1_dirty_q     <= 1'b0;
      dc_q1_pick_q      <= 1'b0;
      dc_q2_use_q       <= 1'b0;
      dc_q2_fill_q      <= 1'b0;
      dc_demand_q       <= 1'b0;
      dc_replay_src_q   <= 1'b0;
      dc_retry_q        <= 1'b0;
      dc_commit_q       <= 1'b0;
      dc_hold_sel_q     <= {SCTL_DEC_HSEL_W{1'b0}};
      dc_poison_clear_q <= 1'b0;
      dc_held_mshr_q    <= 1'b0;
      dc_held_data_q    <= 1'b0;
      dc_capture_q      <= 1'b0;
      dc_move_q         <= 1'b0;
      dc_move_ok_q      <= 1'b0;
      dc_hit_check_q    <= 1'b0;
      dc_draw_use_q     <= 1'b0;
      dc_rp_we_q        <= 1'b0;
      dc_pass_release_q <= 1'b0;
      dc_pass_wait_q    <= 1'b0;
      dc_evict_done_q   <= 1'b0;
      dc_evict_redraw_q <= 1'b0;
      dc_cap_abandon_q  <= 1'b0;
      dc_trk_write_q    <= 1'b0;
      dc_no_fill_q      <= 1'b0;
      dc_entry_draw_q   <= 1'b0;
      dc_rp_fill_q      <= 1'b0;
    end else begin
      sctl_valid_s8 <= lk_valid_s7;
      dc_replay_q <= lk_valid_s7 && lk_tag_err && !lk_act_squash_s7;
      dc_act_q <= lk_act_squash_s7 ? SCTL_ACT_SQUASH :
          lk_act_retry_s7 ? SCTL_ACT_RETRY : SCTL_ACT_COMMIT;
      dc_ev_hit_q <= lk_valid_s7 && lk_commit && lk_ev_hit_s7;
      dc_ev_miss_q <= lk_valid_s7 && lk_commit && lk_ev_miss_s7;
      dc_we_sel_q <= lk_valid_s7 ? lk_we_sel_s7 : {SCTL_DEC_WSEL_W{1'b0}};
      dc_we_commit_q <= lk_valid_s7 && lk_commit;
      dc_err_q <= lk_valid_s7 ? (lk_ecc_err & lk_err_pick_s7) : {BANKS{1'b0}};
      dc_alt_q <= lk_alt_vec_s7;
      dc_mshr_alloc_q <= lk_valid_s7 && lk_commit && lk_mshr_alloc_s7;
      dc_pass_q <= lk_pass_s7;
      dc_q1_use_q <= lk_valid_s7 && lk_q1_use;
      dc_q1_dirty_q <= lk_valid_s7 && lk_commit && lk_q1_dirty_s7;
      dc_q1_pick_q <= lk_q1_pick_s7;
      dc_q2_use_q <= lk_valid_s7 && lk_q2_use;
      dc_q2_fill_q <= lk_q2_fill_s7;
      dc_demand_q <= lk_demand_s7;
      dc_replay_src_q <= lk_replay_s7;
      dc_retry_q <= lk_act_retry_s7;
      dc_commit_q <= lk_commit;
      dc_hold_sel_q <= lk_hold_sel_s7;
      dc_poison_clear_q <= lk_valid_s7 && lk_commit && lk_poison_clear_s7;
      dc_held_mshr_q <= lk_held_mshr;
      dc_held_data_q <= lk_held_data;
      dc_capture_q <= lk_capture_s7;
      dc_move_q <= lk_move_s7;
      dc_move_ok_q <= lk_move_ok_s7;
      dc_hit_check_q <= lk_valid_s7 && lk_commit && lk_hit_check_s7;
      dc_draw_use_q <= lk_valid_s7 && lk_commit && lk_draw_use_s7;
      dc_rp_we_q <= lk_valid_s7 && lk_commit && lk_rp_we_s7;
      dc_pass_release_q <= lk_pass_s7 && lk_pass_release_s7;
      dc_pass_wait_q <= lk_pass_s7 && lk_pass_wait_s7;
      dc_evict_done_q <= lk_evict_s7 && lk_evict_done_s7;
      dc_evict_redraw_q <= lk_evict_s7 && lk_evict_redraw_s7;
      dc_cap_abandon_q <= lk_cap_abandon_s7;
      dc_trk_write_q <= lk_valid_s7 && lk_commit && lk_trk_write_s7;
      dc_no_fill_q <= lk_valid_s7 && lk_no_fill_s7;
      dc_entry_draw_q <= lk_entry_draw_s7;
      dc_rp_fill_q <= lk_rp_fill_s7;
    end
  end

  // A bank with an error gets its corrected entry, or an invalid one when the
  // error is uncorrectable or the location is retired.
  reg [BANKS*ROW_W-1:0] dc_rows_q;
  reg [    BANKS*5-1:0] dc_owner_q;
  reg [      ROW_W-1:0] dc_alt_row_q;
  reg [            3:0] dc_part_q;
  reg [            4:0] dc_entry_slot_q;
  reg [            1:0] dc_entry_gen_q;
  reg [            5:0] dc_line_holder_q;
  reg [            5:0] dc_loc_holder_q;
  reg [            5:0] dc_wbt_holder_q;
  reg [            1:0] dc_wbt_gen_q;
  reg [            4:0] dc_trk_line_holder_q;
  reg [            4:0] dc_trk_loc_holder_q;
  reg [           10:0] dc_stop_row_q;
  reg [      BANKS-1:0] dc_own_vec_q;
  reg [      BANKS-1:0] dc_owner_vec_q;
  reg [      BANKS-1:0] dc_hit_vec_q;
  reg [      BANKS-1:0] dc_mnt_vec_q;
  reg [      BANKS-1:0] dc_move_vec_q;
  reg [      BANKS-1:0] dc_pick_vec_q;
  reg [           13:0] dc_fill_fptr_q;
  reg [           13:0] dc_pick_fptr_q;
  reg [ BSLC_TAG_W-1:0] dc_pick_tag_q;
  reg [BSLC_PART_W-1:0] dc_pick_part_q;
  reg                   dc_pick_dirty_q;
  reg [   SCTL_Q_W-1:0] dc_q1_q;
  reg [     DENT_W-1:0] dc_rp_waddr_q;
  reg [ BANKS*TE_W-1:0] dc_tag_entry_q;
  reg [  BSLC_RP_W-1:0] dc_rp_wdata_q;
  reg [   SCTL_Q_W-1:0] dc_q2_q;

  always @(posedge clk) begin
    sctl_req_s8 <= lk_req_s7;
    sctl_wslot_s8 <= lk_wslot_s7;
    sctl_wfull_s8 <= lk_wfull_s7;
    sctl_ref_s8 <= lk_ref_s7;
    dc_rows_q <= lk_bank_rows_s7;
    dc_owner_q <= lk_owner_s7;
    dc_alt_row_q <= lk_alt_row_s7;
    dc_part_q <= lk_part_s7;
    dc_entry_slot_q <= lk_entry_slot_s7;
    dc_entry_gen_q <= lk_entry_gen_s7;
    dc_line_holder_q <= lk_line_holder_s7;
    dc_loc_holder_q <= lk_loc_holder_s7;
    dc_wbt_holder_q <= lk_wbt_holder_s7;
    dc_wbt_gen_q <= lk_wbt_gen_s7;
    dc_trk_line_holder_q <= lk_trk_line_holder_s7;
    dc_trk_loc_holder_q <= lk_trk_loc_holder_s7;
    dc_stop_row_q <= lk_stop_row_s7;
    dc_own_vec_q <= lk_own_vec_s7;
    dc_owner_vec_q <= lk_owner_vec_s7;
    dc_hit_vec_q <= lk_hit_vec_s7;
    dc_mnt_vec_q <= lk_mnt_vec_s7;
    dc_move_vec_q <= lk_move_vec_s7;
    dc_pick_vec_q <= lk_pick_vec_s7;
    sctl_mshr_idx_s8 <= lk_mshr_idx_s7;
    sctl_mshr_install_s8 <= lk_mshr_install_s7;
    dc_fill_fptr_q <= lk_fill_fptr_s7;
    dc_pick_fptr_q <= lk_pick_fptr_s7;
    dc_pick_tag_q <= lk_pick_tag_s7;
    dc_pick_part_q <= lk_pick_part_s7;
    dc_pick_dirty_q <= lk_pick_dirty_s7;
    sctl_mshr_evict_s8 <= lk_mshr_evict_s7;
    sctl_redraw_dent_s8 <= lk_draw_dent_s7;
    dc_q1_q <= lk_q1_s7;
    dc_q2_q <= lk_q2_s7;
    sctl_retry_slot_s8 <= lk_retry_slot_s7;
    sctl_poison_vec_s8 <= lk_poison_match_s7;
    sctl_cap_vec_s8 <= lk_cap_vec_s7;
    sctl_move_dirty_s8 <= lk_move_dirty_s7;
    dc_rp_waddr_q <= lk_rp_waddr_s7;
    dc_rp_wdata_q <= lk_evict_s7 ? lk_rp_wdata_s7 : make_rptr_vec(lk_pick_vec_s7, lk_pick_row);
    for (b = 0; b < BANKS; b = b + 1) begin
      if (lk_ecc_double_s7[b] || lk_retire_s7[b]) begin
        dc_tag_entry_q[TE_W*b+:TE_W] <= {TE_W{1'b0}};
      end else if (lk_ecc_single_s7[b]) begin
        dc_tag_entry_q[TE_W*b+:TE_W] <= lk_corr_s7[TE_W*b+:TE_W];
      end else begin
        dc_tag_entry_q[TE_W*b+:TE_W] <= lk_bank_entry_s7[TE_W*b+:TE_W];
      end
    end
  end

  // QUEUE ENTRIES
  // The fields that come from the pick are added here, and a victim read is
  // queued here when its entry is dirty.
  reg [SCTL_Q_W-1:0] dc_q1_pick_fields;
  reg [SCTL_Q_W-1:0] dc_q2_fill_fields;
  always @* begin
    dc_q1_pick_fields = {SCTL_Q_W{1'b0}};
    dc_q1_pick_fields[SCTL_Q_LOC_LSB+:14] = dc_pick_fptr_q;
    dc_q1_pick_fields[SCTL_Q_TAG_LSB+:BSLC_TAG_W] = dc_pick_tag_q;
    dc_q1_pick_fields[SCTL_Q_PART_LSB+:BSLC_PART_W] = dc_pick_part_q;
    dc_q2_fill_fields = {SCTL_Q_W{1'b0}};
    dc_q2_fill_fields[SCTL_Q_LOC_LSB+:14] = dc_fill_fptr_q;
  end

  assign sctl_q1_s8 = dc_q1_q | (dc_q1_pick_fields & {SCTL_Q_W{dc_q1_pick_q}});
  assign sctl_q2_s8 = dc_q2_q | (dc_q2_fill_fields & {SCTL_Q_W{dc_q2_fill_q}});
  assign sctl_mshr_dent_s8 = dc_fill_fptr_q[DENT_W-1:0];
  wire dc_q1_use = dc_q1_use_q || (dc_q1_dirty_q && dc_pick_dirty_q);

  // RESOURCES USED
  // Worked out from the registered queue entries, off the decision chain.
  wire dc_wbt_used = (dc_q1_use && sctl_q1_s8[SCTL_Q_LOCK_BIT]) ||
      (dc_q2_use_q && sctl_q2_s8[SCTL_Q_LOCK_BIT]);
  wire [1:0] dc_dop_used = {1'b0, dc_q1_use} +
      {1'b0, dc_q2_use_q && sctl_q2_s8[SCTL_Q_DOP_BIT]};

  // HOLDER
  // The MSHR and tracker generations are read here by the registered index,
  // and they equal what a read at S7 gave. An MSHR seen holding at S6 is not
  // picked as free before S7 shows its release, so it is taken again at the
  // S8 of a later op. A row capture starts only while every tracker is free
  // and takes eight stages, so no tracker seen holding at S6 is taken again
  // by S8.
  localparam TRK_SLOTS = 32;
  wire [2*TRK_SLOTS-1:0] dc_trk_gen_pad = {{(2 * (TRK_SLOTS - TRACKERS)) {1'b0}}, trk_gen};
  wire dc_sel_entry = dc_hold_sel_q[SCTL_DEC_HSEL_ENTRY];
  wire dc_sel_line = dc_hold_sel_q[SCTL_DEC_HSEL_LINE];
  wire dc_sel_wbt = dc_hold_sel_q[SCTL_DEC_HSEL_WBT];
  wire dc_sel_trk_line = dc_hold_sel_q[SCTL_DEC_HSEL_TRK_LINE];
  wire dc_sel_loc = dc_hold_sel_q[SCTL_DEC_HSEL_LOC];
  wire dc_sel_trk_loc = dc_hold_sel_q[SCTL_DEC_HSEL_TRK_LOC];
  wire dc_sel_row = dc_hold_sel_q[SCTL_DEC_HSEL_ROW];
  wire dc_sel_mshr = dc_sel_line || dc_sel_loc;
  wire [5:0] dc_mshr_holder = dc_sel_line ? dc_line_holder_q : dc_loc_holder_q;

  wire [SCTL_HOLD_KIND_W-1:0] dc_hold_kind = ({SCTL_HOLD_KIND_W{dc_sel_entry}} & SCTL_HOLD_ENTRY) |
      ({SCTL_HOLD_KIND_W{dc_sel_mshr}} & SCTL_HOLD_MSHR) |
      ({SCTL_HOLD_KIND_W{dc_sel_wbt}} & SCTL_HOLD_WBT) |
      ({SCTL_HOLD_KIND_W{dc_sel_trk_line}} & SCTL_HOLD_TRK_LINE) |
      ({SCTL_HOLD_KIND_W{dc_sel_trk_loc}} & SCTL_HOLD_TRK_FREE) |
      ({SCTL_HOLD_KIND_W{dc_sel_row}} & SCTL_HOLD_ROW);
  wire [SCTL_HOLD_IDX_W-1:0] dc_hold_idx = ({SCTL_HOLD_IDX_W{dc_sel_entry}} & {6'd0, dc_entry_slot_q}) |
      ({SCTL_HOLD_IDX_W{dc_sel_mshr}} & {5'd0, dc_mshr_holder}) |
      ({SCTL_HOLD_IDX_W{dc_sel_wbt}} & {5'd0, dc_wbt_holder_q}) |
      ({SCTL_HOLD_IDX_W{dc_sel_trk_line}} & {6'd0, dc_trk_line_holder_q}) |
      ({SCTL_HOLD_IDX_W{dc_sel_trk_loc}} & {6'd0, dc_trk_loc_holder_q}) |
      ({SCTL_HOLD_IDX_W{dc_sel_row}} & dc_stop_row_q);
  wire [SCTL_GEN_W-1:0] dc_hold_gen = ({SCTL_GEN_W{dc_sel_entry}} & dc_entry_gen_q) |
      ({SCTL_GEN_W{dc_sel_mshr}} & mshr_gen[2*dc_mshr_holder+:2]) |
      ({SCTL_GEN_W{dc_sel_wbt}} & dc_wbt_gen_q) |
      ({SCTL_GEN_W{dc_sel_trk_line}} & dc_trk_gen_pad[2*dc_trk_line_holder_q+:2]) |
      ({SCTL_GEN_W{dc_sel_trk_loc}} & dc_trk_gen_pad[2*dc_trk_loc_holder_q+:2]);

  // TAG ENTRIES
  // A fill into an invalid tag puts the drawn entry into every bank that
  // read no error. Only the picked bank is written.
  localparam FPTR_W = BSLC_DATA_IDX_W;
  reg [FPTR_W-1:0] dc_draw_fptr;
  always @* begin
    dc_draw_fptr = {FPTR_W{1'b0}};
    for (k = 0; k < DENT_W; k = k + 1) begin
      dc_draw_fptr[k] = sctl_redraw_dent_s8[k];
    end
  end
  genvar e;
  generate
    for (e = 0; e < BANKS; e = e + 1) begin : g_entry
      wire entry_draw = dc_entry_draw_q && !dc_err_q[e];
      assign sctl_tag_entry_s8[TE_W*e+:TE_W] = {
        entry_draw ? dc_draw_fptr : dc_tag_entry_q[TE_W*e+BSLC_TE_FPTR_LSB+:FPTR_W],
        dc_tag_entry_q[TE_W*e+:BSLC_TE_FPTR_LSB]
      };
    end
  endgenerate

  // PICKED LOCATION
  // The bank and row of the pick are built here from the registered vector,
  // off the draw.

  reg [4:0] dc_pick_bank;
  always @* begin
    dc_pick_bank = 5'd0;
    for (k = 0; k < BANKS; k = k + 1) begin
      dc_pick_bank = dc_pick_bank | ({5{dc_pick_vec_q[k]}} & k[4:0]);
    end
  end

  wire dc_pick_skew = |dc_pick_vec_q[BANKS-1:WAYS];
  wire [ROW_W-1:0] dc_pick_row = dc_pick_skew ? dc_rows_q[ROW_W*WAYS+:ROW_W] : dc_rows_q[0+:ROW_W];
  assign sctl_mshr_bank_s8 = dc_pick_bank;
  assign sctl_mshr_row_s8 = dc_pick_row;
  assign sctl_rp_waddr_s8 = dc_rp_waddr_q | (dc_fill_fptr_q[DENT_W-1:0] & {DENT_W{dc_rp_fill_q}});
  assign sctl_rp_wdata_s8 = dc_rp_wdata_q;

  // S8 ACTIONS
  // A hit whose data entry turned out held at S7 is dropped here as a retry
  // with that holder, the same way as a replay after a tag error, and so is
  // an allocating miss that found no candidate.
  wire dc_late = dc_hit_check_q && dlock_hit_s8;
  wire dc_drop = dc_replay_q || dc_late || dc_no_fill_q;
  wire dc_keep = !dc_drop;

  assign sctl_act_s8 = dc_drop ? SCTL_ACT_RETRY : dc_act_q;
  assign sctl_ev_hit_s8 = dc_keep && dc_ev_hit_q;
  assign sctl_ev_miss_s8 = dc_keep && dc_ev_miss_q;
  // The decision registers which bank vector is written, and the vectors are
  // registered beside it, so no enable is built from the tag register
  // through the compare and the decision in one cycle.
  wire [BANKS-1:0] dc_op_we = ({BANKS{dc_we_sel_q[SCTL_DEC_WSEL_OWN]}} & dc_own_vec_q) |
      ({BANKS{dc_we_sel_q[SCTL_DEC_WSEL_OWNER]}} & dc_owner_vec_q) |
      ({BANKS{dc_we_sel_q[SCTL_DEC_WSEL_HIT]}} & dc_hit_vec_q) |
      ({BANKS{dc_we_sel_q[SCTL_DEC_WSEL_MNT]}} & dc_mnt_vec_q) |
      ({BANKS{dc_we_sel_q[SCTL_DEC_WSEL_MOVE]}} & dc_move_vec_q) |
      ({BANKS{dc_we_sel_q[SCTL_DEC_WSEL_PICK]}} & dc_pick_vec_q);
  wire dc_we_keep = dc_we_commit_q && !dc_drop;
  assign sctl_tag_we_s8 = (dc_op_we & {BANKS{dc_we_keep}}) | dc_err_q;
  assign sctl_mshr_alloc_s8 = dc_keep && dc_mshr_alloc_q;
  assign sctl_pass_release_s8 = dc_keep && dc_pass_release_q;
  assign sctl_pass_again_s8 = (dc_replay_q && dc_pass_q) || (dc_keep && dc_pass_wait_q);
  assign sctl_evict_done_s8 = dc_keep && dc_evict_done_q;
  assign sctl_evict_redraw_s8 = dc_keep && dc_evict_redraw_q;
  assign sctl_q1_valid_s8 = dc_keep && dc_q1_use;
  assign sctl_q2_valid_s8 = dc_keep && dc_q2_use_q;
  assign sctl_wbt_dlock_s8 = sctl_q1_valid_s8 && sctl_q1_s8[SCTL_Q_LOCK_BIT];
  assign sctl_wbt_dlock_dent_s8 = sctl_q1_s8[SCTL_Q_LOC_LSB+:DENT_W];
  assign sctl_retry_push_s8 = (dc_demand_q || dc_replay_src_q) && (dc_retry_q || dc_drop);
  assign sctl_retry_new_s8 = dc_demand_q && (dc_retry_q || dc_drop);
  assign sctl_hold_kind_s8    = dc_replay_q ? SCTL_HOLD_NONE : dc_late ? dlock_kind_s8 :
      dc_hold_kind;
  assign sctl_hold_idx_s8 = dc_late ? dlock_idx_s8 : dc_hold_idx;
  assign sctl_hold_gen_s8 = dc_late ? dlock_gen_s8 : dc_hold_gen;
  assign sctl_retry_leave_s8 = dc_keep && dc_replay_src_q && dc_commit_q;
  assign sctl_poison_clear_s8 = dc_keep && dc_poison_clear_q;
  assign sctl_mshr_ret_s8 = dc_held_mshr_q && !(dc_keep && dc_mshr_alloc_q);
  assign sctl_wbt_ret_s8 = dc_held_data_q && !(dc_keep && dc_wbt_used);
  assign sctl_dop_ret_s8 = !dc_held_data_q ? 2'd0 : dc_drop ? 2'd2 : (2'd2 - dc_dop_used);
  assign sctl_retry_ret_s8    = dc_keep &&
      ((dc_demand_q && !dc_retry_q) || (dc_replay_src_q && dc_commit_q));
  assign sctl_cap_commit_s8 = dc_keep && dc_capture_q && !dc_cap_abandon_q;
  assign sctl_cap_abandon_s8 = dc_keep && dc_capture_q && dc_cap_abandon_q;
  assign sctl_cap_retry_s8 = dc_replay_q && dc_capture_q;
  assign sctl_move_commit_s8 = dc_keep && dc_move_q && dc_move_ok_q;
  assign sctl_move_fail_s8 = dc_move_q && (dc_replay_q || !dc_move_ok_q);
  assign sctl_move_bank_s8 = sctl_mshr_bank_s8;
  assign sctl_move_row_s8 = sctl_mshr_row_s8;
  assign sctl_trk_write_s8 = dc_keep && dc_trk_write_q;
  assign sctl_trk_write_idx_s8 = dc_trk_line_holder_q;
  assign sctl_rp_we_s8 = dc_keep && dc_rp_we_q;
  assign draw_take_s8 = dc_keep && dc_draw_use_q;

  // WRITE ROWS AND OWNERS
  // The source bank of a move is written at its captured row, whose owner
  // record is the moving line's. A replay writes only repairs, at the rows
  // that were read.
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_waddr
      wire bank_alt = dc_alt_q[g] && !dc_replay_q;
      assign sctl_tag_waddr_s8[ROW_W*g+:ROW_W] = bank_alt ? dc_alt_row_q :
          dc_rows_q[ROW_W*g+:ROW_W];
      assign sctl_owner_s8[5*g+:5] = bank_alt ? {1'b1, dc_part_q} : dc_owner_q[5*g+:5];
    end
  endgenerate

endmodule
