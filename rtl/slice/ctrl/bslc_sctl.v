// Slice control for the skewed build: 16 way banks, lock holders, relocation and the decision around the shared units.
module bslc_sctl #(
    // The decoupled build has a control of its own, so BUILD is only checked here.
    parameter BUILD       = 0,
    parameter SLICE       = 0,
    parameter ROWS        = 1024,
    parameter MSHRS       = 64,
    parameter WBTS        = 64,
    parameter RETRY_DEPTH = 32
) (
    input clk,
    input rst_n,

    // requests from the crossbar
    input         xsl_req_valid,
    input  [47:0] xsl_req,
    input         xsl_wfull,
    input  [ 4:0] sdat_in_wslot,
    output        sl_req_credit,

    // keys and initialization
    input          kc_key_valid,
    input          kc_key_slot,
    input  [127:0] kc_key,
    input          kc_epoch,
    input          kc_trans_active,
    input          blk_init_done,
    output         sl_init_done,

    // relocation status
    output        sl_reloc_done,
    output [10:0] sl_reloc_ptr,
    output        sl_reloc_busy,
    output        sl_loss,

    // configuration
    input [     15:0] cfg_reloc_period,
    input [16*15-1:0] cfg_part_cap_slice,
    input             cfg_loss_clear,

    // data-op commit channel
    output        sctl_dop_valid,
    output [ 3:0] sctl_dop_kind,
    output [13:0] sctl_dop_loc,
    output [13:0] sctl_dop_loc2,
    output [ 3:0] sctl_dop_trk,
    output [ 4:0] sctl_dop_wslot,
    output [ 1:0] sctl_dop_port,
    output [ 6:0] sctl_dop_token,
    output [ 5:0] sctl_dop_mshr,
    output [31:0] sctl_dop_tag,
    output        sctl_dop_dirty,
    output [ 3:0] sctl_dop_part,
    output [ 1:0] sctl_dop_resp,
    output        sctl_dop_write,
    input         sdat_dop_credit,

    // fetch channel
    output        sctl_fetch_valid,
    output [ 5:0] sctl_fetch_mshr,
    output [31:0] sctl_fetch_tag,
    output [13:0] sctl_fetch_loc,
    output        sctl_fetch_install,
    output        sctl_fetch_fwd,
    output [ 1:0] sctl_fetch_port,
    output [ 6:0] sctl_fetch_token,
    output        sctl_fetch_merge,
    output [ 3:0] sctl_fetch_part,

    // fill completion, trackers and poison from the data side
    input               sdat_mshr_done,
    input [        5:0] sdat_mshr_done_idx,
    input [        1:0] sdat_mshr_done_resp,
    input               sdat_wbt_credit,
    input [   WBTS-1:0] sdat_wbt_valid,
    input [WBTS*32-1:0] sdat_wbt_tag,
    // Victim reads lock no data entry in this build.
    /* verilator lint_off UNUSEDSIGNAL */
    input               sdat_victim_retire,
    /* verilator lint_on UNUSEDSIGNAL */
    input               sdat_poison_add,
    input [       31:0] sdat_poison_tag,
    input               sdat_reloc_done,
    input [        3:0] sdat_reloc_done_idx,

    // failed cleans and maintenance writebacks
    input  [WBTS-1:0] sdat_wbt_redirty,
    output            sctl_wbt_release,
    output [     5:0] sctl_wbt_release_idx,
    input             sdat_mnt_wb_done,
    input             sdat_mnt_wb_keep,
    input  [    31:0] sdat_mnt_wb_tag,
    input             sdat_mnt_wb_drop,

    // maintenance
    input         mnt_valid,
    input  [ 1:0] mnt_op,
    input  [ 1:0] mnt_scope,
    input  [ 3:0] mnt_part,
    input  [33:0] mnt_lo,
    input  [33:0] mnt_hi,
    output        sl_mnt_done,

    // events
    output             sctl_ev_hit_valid,
    output [      3:0] sctl_ev_hit_part,
    output             sctl_ev_miss_valid,
    output [      3:0] sctl_ev_miss_part,
    output [16*15-1:0] occ,
    output             sctl_ev_tecc_valid,
    output             sctl_ev_tecc_uncorr,
    output [      1:0] sctl_ev_tecc_array,
    output [     15:0] sctl_ev_tecc_loc,
    output             sctl_ev_tecc_line_valid,
    output [     33:0] sctl_ev_tecc_line,
    output [      7:0] sctl_ev_tecc_syndrome,
    output             sctl_ev_poison_ovf
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_axi.vh"
  `include "bslc_cfg.vh"
  `include "bslc_idf.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROW_W = $clog2(ROWS);
  localparam ROWS_W = 16 * ROW_W;
  localparam ST_W = BSLC_TE_W_SKEW + BSLC_TE_CHECK_W;

  // BUILD CHECK
  // The file list chooses this control, and BUILD must agree with it, since
  // the register block reports BUILD and the data side is built by it. A
  // mismatch instantiates a module that no file list holds, so that lint,
  // elaboration and synthesis stop at it.
  generate
    if (BUILD != BSLC_BUILD_SKEWED) begin : g_build_mismatch
      bslc_build_does_not_match_file_list u_build_mismatch ();
    end
  endgenerate

  // SHARED UNITS
  wire                 sctl_epoch;
  wire                 sctl_trans;
  wire                 sctl_init_busy;
  wire [    ROW_W-1:0] sctl_init_row;
  wire                 sctl_loss;
  wire                 sctl_over_cap_s7;

  // Status kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 mshr_free_any;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                 sctl_take_demand;
  wire                 sctl_take_reloc;
  wire                 sctl_take_mshr_pass;
  wire                 sctl_take_wbt_pass;
  wire                 sctl_v_s5;
  // S6 valid kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 sctl_v_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 sctl_v_s7;
  wire                 sctl_v_s8;

  wire                 mshr_pass_req;
  wire [          5:0] mshr_pass_idx;
  wire [         31:0] mshr_pass_line;
  wire                 reloc_req;
  wire                 reloc_overdue;
  wire                 reloc_capture;
  wire [          3:0] reloc_trk;
  wire [         31:0] reloc_tag;
  wire [          3:0] reloc_part;
  wire [    ROW_W-1:0] reloc_row;
  wire                 wbt_pass_req;
  wire [          5:0] wbt_pass_idx;
  wire [         31:0] wbt_pass_line;

  wire                 sctl_mshr_ret_s8;
  wire                 sctl_wbt_ret_s8;
  wire [          1:0] sctl_dop_ret_s8;
  wire                 sctl_retry_ret_s8;
  wire [          1:0] mshr_release_count;

  // PIPELINE
  wire [         31:0] sctl_tag_s6;
  wire [SCTL_OP_W-1:0] sctl_op_s7;
  wire [SCTL_OP_W-1:0] sctl_op_s6;
  wire [   ROWS_W-1:0] sctl_rows_s5;
  wire [   ROWS_W-1:0] sctl_rows_s6;
  wire [   ROWS_W-1:0] sctl_rows_s7;
  wire [   ROWS_W-1:0] sctl_rows_s8;
  wire [         15:0] sctl_epoch_s7;
  wire [         15:0] sctl_fixed_s7;
  wire [ SCTL_PTR_W-1:0] reloc_ptr;
  wire [ SCTL_PTR_W-1:0] reloc_ptr_next;

  // The reverse-pointer ports of the pipeline serve the decoupled build only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 sctl_v_i1;
  wire [SCTL_OP_W-1:0] sctl_op_i1;
  wire [SCTL_RPI_W-1:0] sctl_rptr_s7;
  /* verilator lint_on UNUSEDSIGNAL */

  // TAG BANKS
  // The owner records beside the banks, the valid bit and partition of the
  // last write to each location, are kept with the occupancy counters, so
  // that occupancy stays exact when a stored entry is later found
  // uncorrectable.
  wire [          16*ST_W-1:0] sctl_rdata_s7;
  wire [  16*SCTL_OWNER_W-1:0] sctl_owner_s7;
  wire [  16*SCTL_OWNER_W-1:0] sctl_tag_owner_s7;
  wire [                 15:0] sctl_tag_we_s8;
  wire [16*BSLC_TE_W_SKEW-1:0] sctl_tag_entry_s8;
  wire [  16*SCTL_OWNER_W-1:0] sctl_owner_s8;
  wire [  16*SCTL_OWNER_W-1:0] sctl_owner_new_s8;

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_bank
      wire [ BSLC_TE_W_SKEW-1:0] bank_entry = sctl_tag_entry_s8[BSLC_TE_W_SKEW*g+:BSLC_TE_W_SKEW];
      wire [BSLC_TE_CHECK_W-1:0] bank_check;
      wire [  SCTL_OWNER_W-1:0] bank_owner = {
        bank_entry[BSLC_TE_VALID_BIT], bank_entry[BSLC_TE_PART_LSB+:BSLC_PART_W]
      };

      assign sctl_owner_new_s8[SCTL_OWNER_W*g+:SCTL_OWNER_W] = bank_owner;
      assign sctl_tag_owner_s7[SCTL_OWNER_W*g+:SCTL_OWNER_W] = {
        sctl_rdata_s7[ST_W*g+BSLC_TE_VALID_BIT], sctl_rdata_s7[ST_W*g+BSLC_TE_PART_LSB+:BSLC_PART_W]
      };

      bslc_secded_enc #(
          .DATA_W (BSLC_TE_W_SKEW),
          .CHECK_W(BSLC_TE_CHECK_W)
      ) u_tag_enc (
          .data (bank_entry),
          .check(bank_check)
      );

      // The all-zero word is a valid codeword of an invalid entry.
      wire bank_we = sctl_init_busy || sctl_tag_we_s8[g];
      wire [ROW_W-1:0] bank_waddr = sctl_init_busy ? sctl_init_row :
          sctl_rows_s8[ROW_W*g+:ROW_W];
      wire [ST_W-1:0] bank_wdata = sctl_init_busy ? {ST_W{1'b0}} : {bank_check, bank_entry};

      bslc_ram_1r1w #(
          .WIDTH(ST_W),
          .DEPTH(ROWS)
      ) u_tag_ram (
          .clk  (clk),
          .we   (bank_we),
          .waddr(bank_waddr),
          .wdata(bank_wdata),
          .re   (sctl_v_s5),
          .raddr(sctl_rows_s5[ROW_W*g+:ROW_W]),
          .rdata(sctl_rdata_s7[ST_W*g+:ST_W])
      );
    end
  endgenerate

  // LOCK HOLDERS
  wire [  MSHRS-1:0] mshr_line_match_s7;
  wire [  MSHRS-1:0] mshr_loc_match_s7;
  wire [       15:0] mshr_loc_lock_s7;
  wire [        5:0] mshr_free_idx;
  wire [  MSHRS-1:0] mshr_valid;
  wire [MSHRS*2-1:0] mshr_gen;
  wire [   WBTS-1:0] wbt_match_s7;
  wire [ WBTS*2-1:0] wbt_gen;
  wire               retry_match_s7;
  wire [        4:0] retry_match_slot_s7;
  wire [        1:0] retry_match_gen_s7;
  wire               retry_behind_waiting_s7;
  wire [        4:0] retry_free_slot;
  wire               dopq_lock_s7;
  wire [        7:0] poison_match_s7;
  wire [        7:0] prng_bits;
  wire [  ROW_W-1:0] reloc_probe_row;
  wire               mshr_row_busy;
  wire [       15:0] trk_line_match_s7;
  wire [       15:0] trk_loc_match_s7;
  wire [       15:0] trk_loc_lock_s7;
  wire [       15:0] stop_vec_s7;
  wire [       10:0] stop_row_s7;
  wire [       15:0] trk_dirty;
  wire [  ROW_W-1:0] reloc_cap_row;
  wire [       15:0] trk_busy;
  wire [       15:0] trk_line_lock;
  wire [       31:0] trk_gen;

  // COMMIT RECORD
  wire [       47:0] sctl_req_s8;
  wire [        4:0] sctl_wslot_s8;
  wire               sctl_wfull_s8;
  wire [        5:0] sctl_ref_s8;
  wire [        1:0] sctl_act_s8;
  wire               sctl_ev_hit_s8;
  wire               sctl_ev_miss_s8;
  wire               sctl_mshr_alloc_s8;
  wire [        5:0] sctl_mshr_idx_s8;
  wire [        3:0] sctl_mshr_way_s8;
  wire [  ROW_W-1:0] sctl_mshr_row_s8;
  wire               sctl_mshr_install_s8;
  // Pass outcomes of every kind, kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               sctl_pass_release_s8;
  wire               sctl_pass_again_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               sctl_q1_valid_s8;
  wire [SCTL_Q_W-1:0] sctl_q1_s8;
  wire               sctl_q2_valid_s8;
  wire [SCTL_Q_W-1:0] sctl_q2_s8;
  wire               sctl_retry_push_s8;
  wire               sctl_retry_new_s8;
  wire [        4:0] sctl_retry_slot_s8;
  wire [        2:0] sctl_hold_kind_s8;
  wire [       10:0] sctl_hold_idx_s8;
  wire [        1:0] sctl_hold_gen_s8;
  wire               sctl_retry_leave_s8;
  wire               sctl_poison_clear_s8;
  wire [        7:0] sctl_poison_vec_s8;
  wire               sctl_ecc_valid_s8;
  wire               sctl_ecc_uncorr_s8;
  wire [        3:0] sctl_ecc_bank_s8;
  wire [  ROW_W-1:0] sctl_ecc_row_s8;
  wire [        6:0] sctl_ecc_syndrome_s8;
  wire               sctl_ecc_line_valid_s8;
  wire [       31:0] sctl_ecc_tag_s8;
  wire               sctl_cap_commit_s8;
  wire [       15:0] sctl_cap_vec_s8;
  wire               sctl_move_commit_s8;
  wire               sctl_move_fail_s8;
  wire               sctl_swap_wr_s8;
  wire [        3:0] sctl_swap_wr_trk_s8;
  wire               sctl_cap_retry_s8;
  wire               sctl_inval_release_s8;
  wire               sctl_inval_again_s8;
  wire               sctl_mnt_res_valid_s8;
  wire               sctl_mnt_res_again_s8;
  wire [        2:0] sctl_mnt_res_kind_s8;
  wire [        3:0] sctl_mnt_res_bank_s8;
  wire [       15:0] sctl_mnt_res_pend_s8;
  wire               sctl_mnt_res_wb_s8;
  wire               sctl_mnt_res_lock_s8;
  wire [        3:0] sctl_mnt_lock_bank_s8;
  wire [  ROW_W-1:0] sctl_mnt_lock_row_s8;
  wire [       31:0] sctl_mnt_lock_tag_s8;
  wire               sctl_wbt_release_s8;
  wire               sctl_wbt_again_s8;

  // MAINTENANCE STATE FOR THE LOCKS AND THE DECISION
  wire [       15:0] mnt_loc_lock_s7;
  wire               mnt_row_busy;
  wire               mnt_reloc_pause;
  wire               reloc_paused;
  wire [        1:0] mnt_cur_op;
  wire [        1:0] mnt_cur_scope;
  wire [        3:0] mnt_cur_part;
  wire [       33:0] mnt_cur_lo;
  wire [       33:0] mnt_cur_hi;

  // The data-entry ports of the MSHRs and trackers serve the decoupled build.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          85:0] sctl_dent_unused;
  wire [     MSHRS-1:0] sctl_mshr_dent_lock_unused;
  wire [     MSHRS-1:0] sctl_mshr_evict_unused;
  wire [  MSHRS*14-1:0] sctl_mshr_dent_unused;
  wire [      WBTS-1:0] sctl_wbt_dent_lock_unused;
  wire [   WBTS*14-1:0] sctl_wbt_dent_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // Only an allocating S8 op keeps its pick from the S7 op. A pass or a
  // relocation op holds no MSHR credit, and its pick can be the one MSHR
  // left for the miss behind it.
  bslc_sctl_mshr #(
      .MSHRS(MSHRS),
      .ROW_W(ROW_W)
  ) u_mshr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mshr_alloc_valid    (sctl_mshr_alloc_s8),
      .mshr_alloc_idx      (sctl_mshr_idx_s8),
      .mshr_alloc_line     (sctl_req_s8[BSLC_REQ_TAG_LSB+:BSLC_TAG_W]),
      .mshr_alloc_way      (sctl_mshr_way_s8),
      .mshr_alloc_row      (sctl_mshr_row_s8),
      .mshr_alloc_install  (sctl_mshr_install_s8),
      .mshr_pass_release   (sctl_inval_release_s8),
      .mshr_pass_idx_s8    (sctl_ref_s8),
      .mshr_pass_again     (sctl_inval_again_s8),
      .mshr_alloc_bank     (5'd0),
      .mshr_alloc_dent     (14'd0),
      .mshr_alloc_evict    (1'b0),
      .mshr_alloc_op       (54'd0),
      .mshr_evict_done     (1'b0),
      .mshr_evict_redraw   (1'b0),
      .mshr_redraw_dent    (14'd0),
      .sdat_mshr_done      (sdat_mshr_done),
      .sdat_mshr_done_idx  (sdat_mshr_done_idx),
      .sdat_mshr_done_resp (sdat_mshr_done_resp),
      .mshr_pass_req       (mshr_pass_req),
      .mshr_pass_idx       (mshr_pass_idx),
      .mshr_pass_line      (mshr_pass_line),
      .mshr_pass_take      (sctl_take_mshr_pass),
      .mshr_pass_sub       (sctl_dent_unused[2:0]),
      .mshr_pass_dent      (sctl_dent_unused[16:3]),
      .mshr_pass_aux       (sctl_dent_unused[31:17]),
      .mshr_pass_reqw      (sctl_dent_unused[79:32]),
      .mshr_pass_wslot     (sctl_dent_unused[84:80]),
      .mshr_pass_wfull     (sctl_dent_unused[85]),
      .mshr_cmp_tag_s6     (sctl_tag_s6),
      .mshr_cmp_rows_s6    (sctl_rows_s6),
      .mshr_line_match_s7  (mshr_line_match_s7),
      .mshr_loc_match_s7   (mshr_loc_match_s7),
      .mshr_loc_lock_s7    (mshr_loc_lock_s7),
      .mshr_pick_excl_valid(sctl_mshr_alloc_s8),
      .mshr_pick_excl_idx  (sctl_mshr_idx_s8),
      .mshr_free_any       (mshr_free_any),
      .mshr_free_idx       (mshr_free_idx),
      .mshr_probe_row      (reloc_probe_row),
      .mshr_row_busy       (mshr_row_busy),
      .mshr_valid          (mshr_valid),
      .mshr_gen            (mshr_gen),
      .mshr_release_count  (mshr_release_count),
      .mshr_dent_lock      (sctl_mshr_dent_lock_unused),
      .mshr_evict_pending  (sctl_mshr_evict_unused),
      .mshr_dent           (sctl_mshr_dent_unused)
  );

  bslc_sctl_wbt #(
      .WBTS(WBTS)
  ) u_wbt (
      .clk           (clk),
      .rst_n         (rst_n),
      .sdat_wbt_valid(sdat_wbt_valid),
      .sdat_wbt_tag  (sdat_wbt_tag),
      .wbt_cmp_tag_s6(sctl_tag_s6),
      .wbt_match_s7  (wbt_match_s7),
      .wbt_gen       (wbt_gen),
      .sdat_wbt_redirty(sdat_wbt_redirty),
      .wbt_pass_req  (wbt_pass_req),
      .wbt_pass_idx  (wbt_pass_idx),
      .wbt_pass_line (wbt_pass_line),
      .wbt_pass_take (sctl_take_wbt_pass),
      .wbt_pass_again(sctl_wbt_again_s8),
      .wbt_pass_idx_s8(sctl_ref_s8),
      .wbt_dlock_set  (1'b0),
      .wbt_dlock_dent (14'd0),
      .wbt_dlock_issue(1'b0),
      .wbt_dent_lock  (sctl_wbt_dent_lock_unused),
      .wbt_dent       (sctl_wbt_dent_unused)
  );

  assign sctl_wbt_release     = sctl_wbt_release_s8;
  assign sctl_wbt_release_idx = sctl_ref_s8;
  // RELOCATION
  bslc_sctl_reloc #(
      .ROWS (ROWS),
      .ROW_W(ROW_W)
  ) u_reloc (
      .clk                (clk),
      .rst_n              (rst_n),
      .kc_trans_active    (sctl_trans),
      .kc_trans_now       (kc_trans_active),
      .cfg_reloc_period   (cfg_reloc_period),
      .take_demand        (sctl_take_demand),
      .mnt_reloc_pause    (mnt_reloc_pause),
      .reloc_paused       (reloc_paused),
      .reloc_req          (reloc_req),
      .reloc_overdue      (reloc_overdue),
      .reloc_capture      (reloc_capture),
      .reloc_trk          (reloc_trk),
      .reloc_tag          (reloc_tag),
      .reloc_part         (reloc_part),
      .reloc_row          (reloc_row),
      .reloc_take         (sctl_take_reloc),
      .reloc_probe_row    (reloc_probe_row),
      .mshr_row_busy      (mshr_row_busy || mnt_row_busy),
      .cap_commit_s8      (sctl_cap_commit_s8),
      .cap_retry_s8       (sctl_cap_retry_s8),
      .cap_vec_s8         (sctl_cap_vec_s8),
      .cap_entry_s8       (sctl_tag_entry_s8),
      .move_commit_s8     (sctl_move_commit_s8),
      .move_fail_s8       (sctl_move_fail_s8),
      .move_trk_s8        (sctl_ref_s8[3:0]),
      .move_bank_s8       (sctl_mshr_way_s8),
      .move_row_s8        (sctl_mshr_row_s8),
      .swap_wr_s8         (sctl_swap_wr_s8),
      .swap_wr_trk_s8     (sctl_swap_wr_trk_s8),
      .sdat_reloc_done    (sdat_reloc_done),
      .sdat_reloc_done_idx(sdat_reloc_done_idx),
      .cmp_tag_s6         (sctl_tag_s6),
      .cmp_rows_s6        (sctl_rows_s6),
      .trk_line_match_s7  (trk_line_match_s7),
      .trk_loc_match_s7   (trk_loc_match_s7),
      .trk_loc_lock_s7    (trk_loc_lock_s7),
      .stop_vec_s7        (stop_vec_s7),
      .stop_row_s7        (stop_row_s7),
      .trk_dirty          (trk_dirty),
      .cap_row            (reloc_cap_row),
      .trk_busy           (trk_busy),
      .trk_line_lock      (trk_line_lock),
      .trk_gen            (trk_gen),
      .reloc_ptr          (reloc_ptr),
      .reloc_ptr_next     (reloc_ptr_next),
      .sl_reloc_done      (sl_reloc_done),
      .sl_reloc_busy      (sl_reloc_busy)
  );

  assign sl_reloc_ptr = reloc_ptr;

  // S7 DECISION AND S8 RECORD
  bslc_sctl_decide #(
      .SLICE(SLICE),
      .ROW_W(ROW_W),
      .MSHRS(MSHRS),
      .WBTS (WBTS)
  ) u_decide (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lk_valid_s7            (sctl_v_s7),
      .lk_op_s7               (sctl_op_s7),
      .lk_op_s6               (sctl_op_s6),
      .lk_rows_s7             (sctl_rows_s7),
      .lk_rows_s6             (sctl_rows_s6),
      .lk_epoch_s7            (sctl_epoch_s7),
      .lk_fixed_s7            (sctl_fixed_s7),
      .lk_owner_s7            (sctl_owner_s7),
      .kc_epoch               (sctl_epoch),
      .loss                   (sctl_loss),
      .lk_rdata_s7            (sctl_rdata_s7),
      .mshr_loc_lock_s7       (mshr_loc_lock_s7),
      .trk_loc_lock_s7        (trk_loc_lock_s7),
      .mnt_loc_lock_s7        (mnt_loc_lock_s7),
      .stop_vec_s7            (stop_vec_s7),
      .over_cap_s7            (sctl_over_cap_s7),
      .prng_bits              (prng_bits),
      .mshr_line_match_s7     (mshr_line_match_s7),
      .mshr_loc_match_s7      (mshr_loc_match_s7),
      .mshr_gen               (mshr_gen),
      .mshr_free_idx          (mshr_free_idx),
      .wbt_match_s7           (wbt_match_s7),
      .wbt_gen                (wbt_gen),
      .retry_match_s7         (retry_match_s7),
      .retry_match_slot_s7    (retry_match_slot_s7),
      .retry_match_gen_s7     (retry_match_gen_s7),
      .retry_behind_waiting_s7(retry_behind_waiting_s7),
      .retry_free_slot        (retry_free_slot),
      .dopq_lock_s7           (dopq_lock_s7),
      .poison_match_s7        (poison_match_s7),
      .trk_line_match_s7      (trk_line_match_s7),
      .trk_loc_match_s7       (trk_loc_match_s7),
      .trk_gen                (trk_gen),
      .trk_dirty              (trk_dirty),
      .cap_row                (reloc_cap_row),
      .stop_row_s7            (stop_row_s7),
      .mnt_cur_op             (mnt_cur_op),
      .mnt_cur_scope          (mnt_cur_scope),
      .mnt_cur_part           (mnt_cur_part),
      .mnt_cur_lo             (mnt_cur_lo),
      .mnt_cur_hi             (mnt_cur_hi),
      .sctl_valid_s8          (sctl_v_s8),
      .sctl_req_s8            (sctl_req_s8),
      .sctl_wslot_s8          (sctl_wslot_s8),
      .sctl_wfull_s8          (sctl_wfull_s8),
      .sctl_ref_s8            (sctl_ref_s8),
      .sctl_act_s8            (sctl_act_s8),
      .sctl_ev_hit_s8         (sctl_ev_hit_s8),
      .sctl_ev_miss_s8        (sctl_ev_miss_s8),
      .sctl_tag_we_s8         (sctl_tag_we_s8),
      .sctl_tag_entry_s8      (sctl_tag_entry_s8),
      .sctl_owner_s8          (sctl_owner_s8),
      .sctl_mshr_alloc_s8     (sctl_mshr_alloc_s8),
      .sctl_mshr_idx_s8       (sctl_mshr_idx_s8),
      .sctl_mshr_way_s8       (sctl_mshr_way_s8),
      .sctl_mshr_row_s8       (sctl_mshr_row_s8),
      .sctl_mshr_install_s8   (sctl_mshr_install_s8),
      .sctl_pass_release_s8   (sctl_pass_release_s8),
      .sctl_q1_valid_s8       (sctl_q1_valid_s8),
      .sctl_q1_s8             (sctl_q1_s8),
      .sctl_q2_valid_s8       (sctl_q2_valid_s8),
      .sctl_q2_s8             (sctl_q2_s8),
      .sctl_retry_push_s8     (sctl_retry_push_s8),
      .sctl_retry_new_s8      (sctl_retry_new_s8),
      .sctl_retry_slot_s8     (sctl_retry_slot_s8),
      .sctl_hold_kind_s8      (sctl_hold_kind_s8),
      .sctl_hold_idx_s8       (sctl_hold_idx_s8),
      .sctl_hold_gen_s8       (sctl_hold_gen_s8),
      .sctl_retry_leave_s8    (sctl_retry_leave_s8),
      .sctl_poison_clear_s8   (sctl_poison_clear_s8),
      .sctl_poison_vec_s8     (sctl_poison_vec_s8),
      .sctl_ecc_valid_s8      (sctl_ecc_valid_s8),
      .sctl_ecc_uncorr_s8     (sctl_ecc_uncorr_s8),
      .sctl_ecc_bank_s8       (sctl_ecc_bank_s8),
      .sctl_ecc_row_s8        (sctl_ecc_row_s8),
      .sctl_ecc_syndrome_s8   (sctl_ecc_syndrome_s8),
      .sctl_ecc_line_valid_s8 (sctl_ecc_line_valid_s8),
      .sctl_ecc_tag_s8        (sctl_ecc_tag_s8),
      .sctl_mshr_ret_s8       (sctl_mshr_ret_s8),
      .sctl_wbt_ret_s8        (sctl_wbt_ret_s8),
      .sctl_dop_ret_s8        (sctl_dop_ret_s8),
      .sctl_retry_ret_s8      (sctl_retry_ret_s8),
      .sctl_cap_commit_s8     (sctl_cap_commit_s8),
      .sctl_cap_vec_s8        (sctl_cap_vec_s8),
      .sctl_move_commit_s8    (sctl_move_commit_s8),
      .sctl_move_fail_s8      (sctl_move_fail_s8),
      .sctl_swap_wr_s8        (sctl_swap_wr_s8),
      .sctl_swap_wr_trk_s8    (sctl_swap_wr_trk_s8),
      .sctl_pass_again_s8     (sctl_pass_again_s8),
      .sctl_cap_retry_s8      (sctl_cap_retry_s8),
      .sctl_inval_release_s8  (sctl_inval_release_s8),
      .sctl_inval_again_s8    (sctl_inval_again_s8),
      .sctl_mnt_res_valid_s8  (sctl_mnt_res_valid_s8),
      .sctl_mnt_res_again_s8  (sctl_mnt_res_again_s8),
      .sctl_mnt_res_kind_s8   (sctl_mnt_res_kind_s8),
      .sctl_mnt_res_bank_s8   (sctl_mnt_res_bank_s8),
      .sctl_mnt_res_pend_s8   (sctl_mnt_res_pend_s8),
      .sctl_mnt_res_wb_s8     (sctl_mnt_res_wb_s8),
      .sctl_mnt_res_lock_s8   (sctl_mnt_res_lock_s8),
      .sctl_mnt_lock_bank_s8  (sctl_mnt_lock_bank_s8),
      .sctl_mnt_lock_row_s8   (sctl_mnt_lock_row_s8),
      .sctl_mnt_lock_tag_s8   (sctl_mnt_lock_tag_s8),
      .sctl_wbt_release_s8    (sctl_wbt_release_s8),
      .sctl_wbt_again_s8      (sctl_wbt_again_s8)
  );

  // OWNER RECORDS AND OCCUPANCY
  wire             sctl_rec_err_valid;
  wire [      4:0] sctl_rec_err_bank;
  wire [ROW_W-1:0] sctl_rec_err_row;

  bslc_sctl_occ #(
      .BANKS(16),
      .ROWS (ROWS),
      .ROW_W(ROW_W)
  ) u_occ (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_busy    (sctl_init_busy),
      .init_row     (sctl_init_row),
      .rec_re_s5    (sctl_v_s5),
      .rec_rows_s5  (sctl_rows_s5),
      .rec_valid_s7 (sctl_v_s7),
      .rec_rows_s7  (sctl_rows_s7),
      .tag_owner_s7 (sctl_tag_owner_s7),
      .rec_owner_s7 (sctl_owner_s7),
      .occ_we       (sctl_tag_we_s8),
      .occ_waddr    (sctl_rows_s8),
      .occ_old      (sctl_owner_s8),
      .occ_new      (sctl_owner_new_s8),
      .rec_rows_s8  (sctl_rows_s8),
      .tag_err_s8   (sctl_ecc_valid_s8),
      .rec_err_valid(sctl_rec_err_valid),
      .rec_err_bank (sctl_rec_err_bank),
      .rec_err_row  (sctl_rec_err_row),
      .occ          (occ)
  );

  // SHARED UNITS
  bslc_sctl_core #(
      .BUILD      (BSLC_BUILD_SKEWED),
      .SLICE      (SLICE),
      .ROWS       (ROWS),
      .MSHRS      (MSHRS),
      .WBTS       (WBTS),
      .RETRY_DEPTH(RETRY_DEPTH),
      .ROW_W      (ROW_W),
      .BANKS      (16),
      .BANK_W     (4),
      .RSETS      (16),
      .TRACKERS   (16),
      .TRK_W      (4),
      .DENT_W     (14),
      .RPI_W      (SCTL_RPI_W),
      .PRNG_W     (8)
  ) u_core (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .xsl_req_valid          (xsl_req_valid),
      .xsl_req                (xsl_req),
      .xsl_wfull              (xsl_wfull),
      .sdat_in_wslot          (sdat_in_wslot),
      .sl_req_credit          (sl_req_credit),
      .kc_key_valid           (kc_key_valid),
      .kc_key_slot            (kc_key_slot),
      .kc_key                 (kc_key),
      .kc_epoch               (kc_epoch),
      .kc_trans_active        (kc_trans_active),
      .blk_init_done          (blk_init_done),
      .sl_init_done           (sl_init_done),
      .core_epoch             (sctl_epoch),
      .core_trans             (sctl_trans),
      .core_init_busy         (sctl_init_busy),
      .core_init_row          (sctl_init_row),
      .mshr_pass_req          (mshr_pass_req),
      .mshr_pass_idx          (mshr_pass_idx),
      .mshr_pass_line         (mshr_pass_line),
      .mshr_pass_sub          (SCTL_PASS_INVAL),
      .mshr_pass_dent         (14'd0),
      .mshr_pass_aux          (15'd0),
      .mshr_pass_reqw         (48'd0),
      .mshr_pass_wslot        (5'd0),
      .mshr_pass_wfull        (1'b0),
      .wbt_pass_req           (wbt_pass_req),
      .wbt_pass_idx           (wbt_pass_idx),
      .wbt_pass_line          (wbt_pass_line),
      .reloc_req              (reloc_req),
      .reloc_overdue          (reloc_overdue),
      .reloc_capture          (reloc_capture),
      .reloc_trk              (reloc_trk),
      .reloc_tag              (reloc_tag),
      .reloc_part             (reloc_part),
      .reloc_row              (reloc_row),
      .reloc_dent             (14'd0),
      .reloc_aux              (15'd0),
      .mshr_release_count     (mshr_release_count),
      .sdat_wbt_credit        (sdat_wbt_credit),
      .take_mshr_pass         (sctl_take_mshr_pass),
      .take_wbt_pass          (sctl_take_wbt_pass),
      .take_demand            (sctl_take_demand),
      .take_reloc             (sctl_take_reloc),
      .reloc_ptr_next         (reloc_ptr_next),
      .rptr_i3                ({SCTL_RPI_W{1'b0}}),
      .op_i1                  (sctl_op_i1),
      .v_i1                   (sctl_v_i1),
      .v_s5                   (sctl_v_s5),
      .v_s6                   (sctl_v_s6),
      .v_s7                   (sctl_v_s7),
      .v_s8                   (sctl_v_s8),
      .tag_s6                 (sctl_tag_s6),
      .op_s6                  (sctl_op_s6),
      .op_s7                  (sctl_op_s7),
      .rows_s5                (sctl_rows_s5),
      .rows_s6                (sctl_rows_s6),
      .rows_s7                (sctl_rows_s7),
      .rows_s8                (sctl_rows_s8),
      .epoch_s7               (sctl_epoch_s7),
      .fixed_s7               (sctl_fixed_s7),
      .rptr_s7                (sctl_rptr_s7),
      .occ                    (occ),
      .cfg_part_cap_slice     (cfg_part_cap_slice),
      .over_cap_s7            (sctl_over_cap_s7),
      .req_s8                 (sctl_req_s8),
      .wslot_s8               (sctl_wslot_s8),
      .wfull_s8               (sctl_wfull_s8),
      .ref_s8                 (sctl_ref_s8[4:0]),
      .act_s8                 (sctl_act_s8),
      .mshr_ret_s8            (sctl_mshr_ret_s8),
      .wbt_ret_s8             (sctl_wbt_ret_s8),
      .dop_ret_s8             (sctl_dop_ret_s8),
      .retry_ret_s8           (sctl_retry_ret_s8),
      .q1_valid_s8            (sctl_q1_valid_s8),
      .q1_s8                  (sctl_q1_s8),
      .q2_valid_s8            (sctl_q2_valid_s8),
      .q2_s8                  (sctl_q2_s8),
      .retry_push_s8          (sctl_retry_push_s8),
      .retry_new_s8           (sctl_retry_new_s8),
      .retry_slot_s8          (sctl_retry_slot_s8),
      .hold_kind_s8           (sctl_hold_kind_s8),
      .hold_idx_s8            (sctl_hold_idx_s8),
      .hold_gen_s8            (sctl_hold_gen_s8),
      .retry_leave_s8         (sctl_retry_leave_s8),
      .poison_clear_s8        (sctl_poison_clear_s8),
      .poison_vec_s8          (sctl_poison_vec_s8),
      .mshr_valid             (mshr_valid),
      .mshr_gen               (mshr_gen),
      .sdat_wbt_valid         (sdat_wbt_valid),
      .wbt_gen                (wbt_gen),
      .trk_busy               (trk_busy),
      .trk_line_lock          (trk_line_lock),
      .trk_gen                (trk_gen),
      .reloc_ptr              (reloc_ptr),
      .retry_match_s7         (retry_match_s7),
      .retry_match_slot_s7    (retry_match_slot_s7),
      .retry_match_gen_s7     (retry_match_gen_s7),
      .retry_behind_waiting_s7(retry_behind_waiting_s7),
      .retry_free_slot        (retry_free_slot),
      .dopq_lock_s7           (dopq_lock_s7),
      .poison_match_s7        (poison_match_s7),
      .prng_bits              (prng_bits),
      .sdat_poison_add        (sdat_poison_add),
      .sdat_poison_tag        (sdat_poison_tag),
      .mnt_valid              (mnt_valid),
      .mnt_op                 (mnt_op),
      .mnt_scope              (mnt_scope),
      .mnt_part               (mnt_part),
      .mnt_lo                 (mnt_lo),
      .mnt_hi                 (mnt_hi),
      .sl_mnt_done            (sl_mnt_done),
      .mnt_res_valid_s8       (sctl_mnt_res_valid_s8),
      .mnt_res_again_s8       (sctl_mnt_res_again_s8),
      .mnt_res_kind_s8        (sctl_mnt_res_kind_s8),
      .mnt_res_bank_s8        (sctl_mnt_res_bank_s8),
      .mnt_res_pend_s8        (sctl_mnt_res_pend_s8),
      .mnt_res_wb_s8          (sctl_mnt_res_wb_s8),
      .mnt_res_lock_s8        (sctl_mnt_res_lock_s8),
      .mnt_lock_bank_s8       (sctl_mnt_lock_bank_s8),
      .mnt_lock_row_s8        (sctl_mnt_lock_row_s8),
      .mnt_lock_tag_s8        (sctl_mnt_lock_tag_s8),
      .sdat_mnt_wb_done       (sdat_mnt_wb_done),
      .sdat_mnt_wb_keep       (sdat_mnt_wb_keep),
      .sdat_mnt_wb_tag        (sdat_mnt_wb_tag),
      .sdat_mnt_wb_drop       (sdat_mnt_wb_drop),
      .reloc_probe_row        (reloc_probe_row),
      .reloc_paused           (reloc_paused),
      .mnt_reloc_pause        (mnt_reloc_pause),
      .mnt_row_busy           (mnt_row_busy),
      .mnt_loc_lock_s7        (mnt_loc_lock_s7),
      .mnt_cur_op             (mnt_cur_op),
      .mnt_cur_scope          (mnt_cur_scope),
      .mnt_cur_part           (mnt_cur_part),
      .mnt_cur_lo             (mnt_cur_lo),
      .mnt_cur_hi             (mnt_cur_hi),
      .sctl_dop_valid         (sctl_dop_valid),
      .sctl_dop_kind          (sctl_dop_kind),
      .sctl_dop_loc           (sctl_dop_loc),
      .sctl_dop_loc2          (sctl_dop_loc2),
      .sctl_dop_trk           (sctl_dop_trk),
      .sctl_dop_wslot         (sctl_dop_wslot),
      .sctl_dop_port          (sctl_dop_port),
      .sctl_dop_token         (sctl_dop_token),
      .sctl_dop_mshr          (sctl_dop_mshr),
      .sctl_dop_tag           (sctl_dop_tag),
      .sctl_dop_dirty         (sctl_dop_dirty),
      .sctl_dop_part          (sctl_dop_part),
      .sctl_dop_resp          (sctl_dop_resp),
      .sctl_dop_write         (sctl_dop_write),
      .sdat_dop_credit        (sdat_dop_credit),
      .sctl_fetch_valid       (sctl_fetch_valid),
      .sctl_fetch_mshr        (sctl_fetch_mshr),
      .sctl_fetch_tag         (sctl_fetch_tag),
      .sctl_fetch_loc         (sctl_fetch_loc),
      .sctl_fetch_install     (sctl_fetch_install),
      .sctl_fetch_fwd         (sctl_fetch_fwd),
      .sctl_fetch_port        (sctl_fetch_port),
      .sctl_fetch_token       (sctl_fetch_token),
      .sctl_fetch_merge       (sctl_fetch_merge),
      .sctl_fetch_part        (sctl_fetch_part),
      .ecc_valid_s8           (sctl_ecc_valid_s8),
      .ecc_uncorr_s8          (sctl_ecc_uncorr_s8),
      .ecc_array_s8           (BSLC_ARR_TAG),
      .ecc_bank_s8            (sctl_ecc_bank_s8),
      .ecc_row_s8             (sctl_ecc_row_s8),
      .ecc_dent_s8            (14'd0),
      .ecc_syndrome_s8        (sctl_ecc_syndrome_s8),
      .ecc_line_valid_s8      (sctl_ecc_line_valid_s8),
      .ecc_tag_s8             (sctl_ecc_tag_s8),
      .rec_err_valid          (sctl_rec_err_valid),
      .rec_err_bank           (sctl_rec_err_bank),
      .rec_err_row            (sctl_rec_err_row),
      .cfg_loss_clear         (cfg_loss_clear),
      .loss                   (sctl_loss),
      .sl_loss                (sl_loss),
      .ev_hit_s8              (sctl_ev_hit_s8),
      .ev_miss_s8             (sctl_ev_miss_s8),
      .sctl_ev_hit_valid      (sctl_ev_hit_valid),
      .sctl_ev_hit_part       (sctl_ev_hit_part),
      .sctl_ev_miss_valid     (sctl_ev_miss_valid),
      .sctl_ev_miss_part      (sctl_ev_miss_part),
      .sctl_ev_tecc_valid     (sctl_ev_tecc_valid),
      .sctl_ev_tecc_uncorr    (sctl_ev_tecc_uncorr),
      .sctl_ev_tecc_array     (sctl_ev_tecc_array),
      .sctl_ev_tecc_loc       (sctl_ev_tecc_loc),
      .sctl_ev_tecc_line_valid(sctl_ev_tecc_line_valid),
      .sctl_ev_tecc_line      (sctl_ev_tecc_line),
      .sctl_ev_tecc_syndrome  (sctl_ev_tecc_syndrome),
      .sctl_ev_poison_ovf     (sctl_ev_poison_ovf)
  );

endmodule
