// Slice-control units that both builds share: issue, tag pipeline, retries, maintenance and data-op queue.
module bslc_sctl_core #(
    parameter BUILD       = 0,
    parameter SLICE       = 0,
    parameter ROWS        = 1024,
    parameter MSHRS       = 64,
    parameter WBTS        = 64,
    parameter RETRY_DEPTH = 32,
    parameter ROW_W       = 10,
    parameter BANKS       = 16,    // tag banks
    parameter BANK_W      = 4,     // bank number
    parameter RSETS       = 16,    // independent rows of an op
    parameter TRACKERS    = 16,
    parameter TRK_W       = 4,
    parameter DENT_W      = 14,
    parameter RPI_W       = 24,
    parameter PRNG_W      = 8
) (
    input clk,
    input rst_n,

    // requests from the crossbar
    input         xsl_req_valid,
    input  [47:0] xsl_req,
    input         xsl_wfull,
    input  [ 4:0] sdat_in_wslot,
    output        sl_req_credit,

    // keys, epoch and initialization
    input              kc_key_valid,
    input              kc_key_slot,
    input  [    127:0] kc_key,
    input              kc_epoch,
    input              kc_trans_active,
    input              blk_init_done,
    output             sl_init_done,
    output             core_epoch,
    output             core_trans,
    output             core_init_busy,
    output [ROW_W-1:0] core_init_row,

    // MSHR, tracker and relocation requests to S0
    input               mshr_pass_req,
    input  [       5:0] mshr_pass_idx,
    input  [      31:0] mshr_pass_line,
    input  [       2:0] mshr_pass_sub,
    input  [DENT_W-1:0] mshr_pass_dent,
    input  [      14:0] mshr_pass_aux,
    input  [      47:0] mshr_pass_reqw,
    input  [       4:0] mshr_pass_wslot,
    input               mshr_pass_wfull,
    input               wbt_pass_req,
    input  [       5:0] wbt_pass_idx,
    input  [      31:0] wbt_pass_line,
    input               reloc_req,
    input               reloc_overdue,
    input               reloc_capture,
    input  [ TRK_W-1:0] reloc_trk,
    input  [      31:0] reloc_tag,
    input  [       3:0] reloc_part,
    input  [ ROW_W-1:0] reloc_row,
    input  [DENT_W-1:0] reloc_dent,
    input  [      14:0] reloc_aux,
    input  [       1:0] mshr_release_count,
    input               sdat_wbt_credit,
    output              take_mshr_pass,
    output              take_wbt_pass,
    output              take_demand,
    output              take_reloc,

    // tag pipeline
    input  [           10:0] reloc_ptr_next,
    input  [      RPI_W-1:0] rptr_i3,
    output [          103:0] op_i1,
    output                   v_i1,
    output                   v_s5,
    output                   v_s6,
    output                   v_s7,
    input                    v_s8,
    output [           31:0] tag_s6,
    output [          103:0] op_s6,
    output [          103:0] op_s7,
    output [RSETS*ROW_W-1:0] rows_s5,
    output [RSETS*ROW_W-1:0] rows_s6,
    output [RSETS*ROW_W-1:0] rows_s7,
    output [RSETS*ROW_W-1:0] rows_s8,
    output [      RSETS-1:0] epoch_s7,
    output [      RSETS-1:0] fixed_s7,
    output [      RPI_W-1:0] rptr_s7,

    // partition caps at S6
    input  [16*15-1:0] occ,
    input  [16*15-1:0] cfg_part_cap_slice,
    output             over_cap_s7,

    // S8 commit record
    input [ 47:0] req_s8,
    input [  4:0] wslot_s8,
    input         wfull_s8,
    input [  4:0] ref_s8,           // retry slot of a replay
    input [  1:0] act_s8,
    input         mshr_ret_s8,
    input         wbt_ret_s8,
    input [  1:0] dop_ret_s8,
    input         retry_ret_s8,
    input         q1_valid_s8,
    input [101:0] q1_s8,
    input         q2_valid_s8,
    input [101:0] q2_s8,
    input         retry_push_s8,
    input         retry_new_s8,
    input [  4:0] retry_slot_s8,
    input [  2:0] hold_kind_s8,
    input [ 10:0] hold_idx_s8,
    input [  1:0] hold_gen_s8,
    input         retry_leave_s8,
    input         poison_clear_s8,
    input [  7:0] poison_vec_s8,

    // lock holders for retry readiness
    input [     MSHRS-1:0] mshr_valid,
    input [   MSHRS*2-1:0] mshr_gen,
    input [      WBTS-1:0] sdat_wbt_valid,
    input [    WBTS*2-1:0] wbt_gen,
    input [  TRACKERS-1:0] trk_busy,
    input [  TRACKERS-1:0] trk_line_lock,
    input [2*TRACKERS-1:0] trk_gen,
    input [          10:0] reloc_ptr,

    // S7 lock and match results
    output              retry_match_s7,
    output [       4:0] retry_match_slot_s7,
    output [       1:0] retry_match_gen_s7,
    output              retry_behind_waiting_s7,
    output [       4:0] retry_free_slot,
    output              dopq_lock_s7,
    output [       7:0] poison_match_s7,
    output [PRNG_W-1:0] prng_bits,

    // poison reports from the data side
    input        sdat_poison_add,
    input [31:0] sdat_poison_tag,

    // maintenance
    input               mnt_valid,
    input  [       1:0] mnt_op,
    input  [       1:0] mnt_scope,
    input  [       3:0] mnt_part,
    input  [      33:0] mnt_lo,
    input  [      33:0] mnt_hi,
    output              sl_mnt_done,
    input               mnt_res_valid_s8,
    input               mnt_res_again_s8,
    input  [       2:0] mnt_res_kind_s8,
    input  [BANK_W-1:0] mnt_res_bank_s8,
    input  [ BANKS-1:0] mnt_res_pend_s8,
    input               mnt_res_wb_s8,
    input               mnt_res_lock_s8,
    input  [BANK_W-1:0] mnt_lock_bank_s8,
    input  [ ROW_W-1:0] mnt_lock_row_s8,
    input  [      31:0] mnt_lock_tag_s8,
    input               sdat_mnt_wb_done,
    input               sdat_mnt_wb_keep,
    input  [      31:0] sdat_mnt_wb_tag,
    input               sdat_mnt_wb_drop,
    input  [ ROW_W-1:0] reloc_probe_row,
    input               reloc_paused,
    output              mnt_reloc_pause,
    output              mnt_row_busy,
    output [ BANKS-1:0] mnt_loc_lock_s7,
    output [       1:0] mnt_cur_op,
    output [       1:0] mnt_cur_scope,
    output [       3:0] mnt_cur_part,
    output [      33:0] mnt_cur_lo,
    output [      33:0] mnt_cur_hi,

    // data-op commit and fetch channels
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

    // array errors at S8 and the lost-data flag
    input               ecc_valid_s8,
    input               ecc_uncorr_s8,
    input  [       1:0] ecc_array_s8,
    input  [BANK_W-1:0] ecc_bank_s8,
    input  [ ROW_W-1:0] ecc_row_s8,
    input  [DENT_W-1:0] ecc_dent_s8,
    input  [       6:0] ecc_syndrome_s8,
    input               ecc_line_valid_s8,
    input  [      31:0] ecc_tag_s8,
    input               rec_err_valid,
    input  [       4:0] rec_err_bank,
    input  [ ROW_W-1:0] rec_err_row,
    input               cfg_loss_clear,
    output              loss,
    output              sl_loss,

    // events
    input         ev_hit_s8,
    input         ev_miss_s8,
    output        sctl_ev_hit_valid,
    output [ 3:0] sctl_ev_hit_part,
    output        sctl_ev_miss_valid,
    output [ 3:0] sctl_ev_miss_part,
    output        sctl_ev_tecc_valid,
    output        sctl_ev_tecc_uncorr,
    output [ 1:0] sctl_ev_tecc_array,
    output [15:0] sctl_ev_tecc_loc,
    output        sctl_ev_tecc_line_valid,
    output [33:0] sctl_ev_tecc_line,
    output [ 7:0] sctl_ev_tecc_syndrome,
    output        sctl_ev_poison_ovf
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_axi.vh"
  `include "bslc_cfg.vh"
  `include "bslc_idf.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROWS_W = RSETS * ROW_W;
  localparam WAYS = BANKS / RSETS;  // banks that share the row of one set
  localparam [31:0] LAST_ROW_WORD = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_WORD[ROW_W-1:0];

  integer b;

  // KEY SLOTS
  reg [127:0] sctl_key_a_q;
  reg [127:0] sctl_key_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_key_a_q <= 128'd0;
      sctl_key_b_q <= 128'd0;
    end else if (kc_key_valid) begin
      if (kc_key_slot) begin
        sctl_key_b_q <= kc_key;
      end else begin
        sctl_key_a_q <= kc_key;
      end
    end
  end

  // EPOCH VIEW
  // The epoch and the transition flag are taken one cycle late, so their
  // port delay never meets the I3 compares or the S7 decision. Nothing moves
  // at the flip, because every tracker is free and the pointer has passed the
  // last row, so the slice may see it a cycle after key control.
  reg sctl_epoch_q;
  reg sctl_trans_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_epoch_q <= 1'b0;
      sctl_trans_q <= 1'b0;
    end else begin
      sctl_epoch_q <= kc_epoch;
      sctl_trans_q <= kc_trans_active;
    end
  end

  assign core_epoch = sctl_epoch_q;
  assign core_trans = sctl_trans_q;

  // TAG CLEAR AFTER RESET
  // The decoupled reverse pointers are not cleared. The sequential draw hands
  // out every data entry once, writing its pointer, before any evict pass
  // reads one.
  reg [ROW_W-1:0] sctl_init_row_q;
  reg             sctl_init_busy_q;
  reg             sctl_init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_init_row_q  <= {ROW_W{1'b0}};
      sctl_init_busy_q <= 1'b1;
      sctl_init_done_q <= 1'b0;
    end else if (sctl_init_busy_q) begin
      sctl_init_row_q <= sctl_init_row_q + 1'b1;
      if (sctl_init_row_q == LAST_ROW) begin
        sctl_init_busy_q <= 1'b0;
        sctl_init_done_q <= 1'b1;
      end
    end
  end

  assign sl_init_done   = sctl_init_done_q;
  assign core_init_busy = sctl_init_busy_q;
  assign core_init_row  = sctl_init_row_q;

  // Status kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          5:0] retry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUE
  // Any pass, kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 sctl_take_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 sctl_take_mnt;
  wire                 sctl_take_replay;
  wire                 sctl_take_any;
  wire [SCTL_OP_W-1:0] sctl_op_s0;
  wire [         31:0] sctl_tag_s0;
  wire                 mnt_req;
  wire [          2:0] mnt_kind;
  wire [         31:0] mnt_tag;
  wire [    ROW_W-1:0] mnt_row;
  wire [   BANK_W-1:0] mnt_bank;
  wire                 mnt_data;
  wire                 retry_sel_valid;
  wire [          4:0] retry_sel_slot;
  wire [         47:0] retry_sel_req;
  wire [          4:0] retry_sel_wslot;
  wire                 retry_sel_wfull;

  wire                 sctl_v_i2;
  wire                 sctl_v_i3;
  wire [          2:0] sctl_s4_count;
  wire [          4:0] sctl_dopq_count;
  // S4 state kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 sctl_v_s4;
  wire                 sctl_s4_go;
  wire [SCTL_OP_W-1:0] sctl_op_s4;
  wire [SCTL_OP_W-1:0] sctl_op_s5;
  wire [   ROWS_W-1:0] sctl_rows_s4;
  wire                 sctl_raw_stall;
  /* verilator lint_on UNUSEDSIGNAL */

  bslc_sctl_issue #(
      .BUILD      (BUILD),
      .MSHRS      (MSHRS),
      .WBTS       (WBTS),
      .RETRY_DEPTH(RETRY_DEPTH),
      .ROW_W      (ROW_W),
      .DENT_W     (DENT_W),
      .TRK_W      (TRK_W),
      .MNT_BANK_W (BANK_W)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .xsl_req_valid     (xsl_req_valid),
      .xsl_req           (xsl_req),
      .xsl_wfull         (xsl_wfull),
      .sdat_in_wslot     (sdat_in_wslot),
      .sl_req_credit     (sl_req_credit),
      .run_enable        (sctl_init_done_q && blk_init_done),
      .v_i1              (v_i1),
      .v_i2              (sctl_v_i2),
      .v_i3              (sctl_v_i3),
      .s4_count          (sctl_s4_count),
      .v_s5              (v_s5),
      .v_s6              (v_s6),
      .v_s7              (v_s7),
      .v_s8              (v_s8),
      .dopq_count        (sctl_dopq_count),
      .mshr_pass_req     (mshr_pass_req),
      .mshr_pass_idx     (mshr_pass_idx),
      .mshr_pass_line    (mshr_pass_line),
      .mshr_pass_sub     (mshr_pass_sub),
      .mshr_pass_dent    (mshr_pass_dent),
      .mshr_pass_aux     (mshr_pass_aux),
      .mshr_pass_reqw    (mshr_pass_reqw),
      .mshr_pass_wslot   (mshr_pass_wslot),
      .mshr_pass_wfull   (mshr_pass_wfull),
      .retry_sel_valid   (retry_sel_valid),
      .retry_sel_slot    (retry_sel_slot),
      .retry_sel_req     (retry_sel_req),
      .retry_sel_wslot   (retry_sel_wslot),
      .retry_sel_wfull   (retry_sel_wfull),
      .reloc_req         (reloc_req),
      .reloc_overdue     (reloc_overdue),
      .reloc_capture     (reloc_capture),
      .reloc_trk         (reloc_trk),
      .reloc_tag         (reloc_tag),
      .reloc_part        (reloc_part),
      .reloc_row         (reloc_row),
      .reloc_dent        (reloc_dent),
      .reloc_aux         (reloc_aux),
      .wbt_pass_req      (wbt_pass_req),
      .wbt_pass_idx      (wbt_pass_idx),
      .wbt_pass_line     (wbt_pass_line),
      .mnt_req           (mnt_req),
      .mnt_kind          (mnt_kind),
      .mnt_tag           (mnt_tag),
      .mnt_row           (mnt_row),
      .mnt_bank          (mnt_bank),
      .mnt_data          (mnt_data),
      .mshr_ret_s8       (mshr_ret_s8),
      .wbt_ret_s8        (wbt_ret_s8),
      .dop_ret_s8        (dop_ret_s8),
      .retry_ret_s8      (retry_ret_s8),
      .mshr_release_count(mshr_release_count),
      .sdat_wbt_credit   (sdat_wbt_credit),
      .sdat_dop_credit   (sdat_dop_credit),
      .take_pass         (sctl_take_pass),
      .take_mshr_pass    (take_mshr_pass),
      .take_wbt_pass     (take_wbt_pass),
      .take_mnt          (sctl_take_mnt),
      .take_replay       (sctl_take_replay),
      .take_demand       (take_demand),
      .take_reloc        (take_reloc),
      .take_any          (sctl_take_any),
      .op_s0             (sctl_op_s0),
      .tag_s0            (sctl_tag_s0)
  );

  // PIPELINE
  // Only the line and partition of the S6 op feed the lock compares.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCTL_OP_W-1:0] sctl_op_s6;
  assign op_s6 = sctl_op_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  bslc_sctl_pipe #(
      .BUILD(BUILD),
      .ROW_W(ROW_W),
      .RSETS(RSETS),
      .RPI_W(RPI_W)
  ) u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .take_any       (sctl_take_any),
      .op_s0          (sctl_op_s0),
      .tag_s0         (sctl_tag_s0),
      .key_a          (sctl_key_a_q),
      .key_b          (sctl_key_b_q),
      .kc_epoch       (sctl_epoch_q),
      .kc_trans_active(sctl_trans_q),
      .reloc_ptr_next (reloc_ptr_next),
      .op_i1          (op_i1),
      .rptr_i3        (rptr_i3),
      .v_i1           (v_i1),
      .v_i2           (sctl_v_i2),
      .v_i3           (sctl_v_i3),
      .s4_count       (sctl_s4_count),
      .v_s4           (sctl_v_s4),
      .s4_go          (sctl_s4_go),
      .v_s5           (v_s5),
      .v_s6           (v_s6),
      .v_s7           (v_s7),
      .op_s4          (sctl_op_s4),
      .op_s5          (sctl_op_s5),
      .op_s6          (sctl_op_s6),
      .op_s7          (op_s7),
      .rows_s4        (sctl_rows_s4),
      .rows_s5        (rows_s5),
      .rows_s6        (rows_s6),
      .rows_s7        (rows_s7),
      .rows_s8        (rows_s8),
      .epoch_s7       (epoch_s7),
      .fixed_s7       (fixed_s7),
      .rptr_s7        (rptr_s7),
      .raw_stall      (sctl_raw_stall)
  );

  assign tag_s6 = sctl_op_s6[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire [3:0] sctl_part_s6 = sctl_op_s6[SCTL_OP_REQ_LSB+BSLC_REQ_PART_LSB+:BSLC_PART_W];

  // S6 CAP CHECK
  reg sctl_over_cap_s7_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_over_cap_s7_q <= 1'b0;
    end else begin
      sctl_over_cap_s7_q <= occ[BSLC_OCC_W*sctl_part_s6+:BSLC_OCC_W] >=
          cfg_part_cap_slice[BSLC_OCC_W*sctl_part_s6+:BSLC_OCC_W];
    end
  end

  assign over_cap_s7 = sctl_over_cap_s7_q;

  // RETRY FIFO
  bslc_sctl_retry #(
      .DEPTH   (RETRY_DEPTH),
      .MSHRS   (MSHRS),
      .WBTS    (WBTS),
      .TRACKERS(TRACKERS)
  ) u_retry (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .retry_push             (retry_push_s8),
      .retry_push_new         (retry_new_s8),
      .retry_push_slot        (retry_slot_s8),
      .retry_push_req         (req_s8),
      .retry_push_wslot       (wslot_s8),
      .retry_push_wfull       (wfull_s8),
      .retry_push_hold_kind   (hold_kind_s8),
      .retry_push_hold_idx    (hold_idx_s8),
      .retry_push_hold_gen    (hold_gen_s8),
      .retry_squash           (v_s8 && (act_s8 == SCTL_ACT_SQUASH)),
      .retry_squash_slot      (ref_s8),
      .retry_leave            (retry_leave_s8),
      .retry_leave_slot       (ref_s8),
      .retry_sel_valid        (retry_sel_valid),
      .retry_sel_slot         (retry_sel_slot),
      .retry_sel_req          (retry_sel_req),
      .retry_sel_wslot        (retry_sel_wslot),
      .retry_sel_wfull        (retry_sel_wfull),
      .retry_sel_take         (sctl_take_replay),
      .mshr_valid             (mshr_valid),
      .mshr_gen               (mshr_gen),
      .wbt_valid              (sdat_wbt_valid),
      .wbt_gen                (wbt_gen),
      .trk_busy               (trk_busy),
      .trk_line_lock          (trk_line_lock),
      .trk_gen                (trk_gen),
      .kc_trans_active        (sctl_trans_q),
      .reloc_ptr              (reloc_ptr),
      .retry_cmp_tag_s6       (tag_s6),
      .retry_match_s7         (retry_match_s7),
      .retry_match_slot_s7    (retry_match_slot_s7),
      .retry_match_gen_s7     (retry_match_gen_s7),
      .retry_s7_slot          (op_s7[SCTL_OP_REF_LSB+:5]),
      .retry_s7_behind_waiting(retry_behind_waiting_s7),
      // Only a new entry takes its slot at S8. Other ops carry an unused pick,
      // and excluding it leaves the S7 demand no slot when all but one are held.
      .retry_pick_excl_valid  (retry_new_s8),
      .retry_pick_excl_slot   (retry_slot_s8),
      .retry_free_slot        (retry_free_slot),
      .retry_count            (retry_count)
  );

  // POISONED LINES
  wire [     7:0] poison_valid;
  wire [8*32-1:0] poison_tags;
  wire [     7:0] poison_added;
  wire [     7:0] poison_hit;
  wire            mnt_poison_sweep;
  wire [     7:0] mnt_poison_sweep_vec;

  bslc_sctl_poison #(
      .LINES(BSLC_POISON_LINES)
  ) u_poison (
      .clk(clk),
      .rst_n(rst_n),
      .sdat_poison_add(sdat_poison_add),
      .sdat_poison_tag(sdat_poison_tag),
      .poison_cmp_tag_s6(tag_s6),
      .poison_match_s7(poison_match_s7),
      .poison_clear(poison_clear_s8 || mnt_poison_sweep),
      .poison_clear_vec ((poison_clear_s8 ? poison_vec_s8 : 8'd0) |
                         (mnt_poison_sweep ? mnt_poison_sweep_vec : 8'd0)),
      .poison_overflow(sctl_ev_poison_ovf),
      .poison_valid(poison_valid),
      .poison_tags(poison_tags),
      .poison_added(poison_added),
      .poison_hit(poison_hit)
  );

  // The draw follows the current key, so it takes the new key at the flip.
  bslc_sctl_prng #(
      .BITS(PRNG_W)
  ) u_prng (
      .clk      (clk),
      .rst_n    (rst_n),
      .prng_key (sctl_epoch_q ? sctl_key_b_q : sctl_key_a_q),
      .prng_run (blk_init_done),
      .prng_bits(prng_bits)
  );

  // MAINTENANCE
  // A clean lock names a bank and a row, and each bank is compared at the
  // row that its set read.
  reg [BANKS*ROW_W-1:0] mnt_cmp_rows_s6;
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      mnt_cmp_rows_s6[ROW_W*b+:ROW_W] = rows_s6[ROW_W*(b/WAYS)+:ROW_W];
    end
  end

  bslc_sctl_mnt #(
      .SLICE (SLICE),
      .ROWS  (ROWS),
      .ROW_W (ROW_W),
      .BANKS (BANKS),
      .BANK_W(BANK_W),
      .WBTS  (WBTS)
  ) u_mnt (
      .clk             (clk),
      .rst_n           (rst_n),
      .mnt_valid       (mnt_valid),
      .mnt_op          (mnt_op),
      .mnt_scope       (mnt_scope),
      .mnt_part        (mnt_part),
      .mnt_lo          (mnt_lo),
      .mnt_hi          (mnt_hi),
      .mnt_req         (mnt_req),
      .mnt_kind        (mnt_kind),
      .mnt_tag         (mnt_tag),
      .mnt_row         (mnt_row),
      .mnt_bank        (mnt_bank),
      .mnt_data        (mnt_data),
      .mnt_take        (sctl_take_mnt),
      .res_valid       (mnt_res_valid_s8),
      .res_again       (mnt_res_again_s8),
      .res_kind        (mnt_res_kind_s8),
      .res_tag         (req_s8[BSLC_REQ_TAG_LSB+:BSLC_TAG_W]),
      .res_bank        (mnt_res_bank_s8),
      .res_pend        (mnt_res_pend_s8),
      .res_wb          (mnt_res_wb_s8),
      .res_lock        (mnt_res_lock_s8),
      .res_lock_bank   (mnt_lock_bank_s8),
      .res_lock_row    (mnt_lock_row_s8),
      .res_lock_tag    (mnt_lock_tag_s8),
      .wb_done         (sdat_mnt_wb_done),
      .wb_keep         (sdat_mnt_wb_keep),
      .wb_tag          (sdat_mnt_wb_tag),
      .wb_drop         (sdat_mnt_wb_drop),
      .wbt_busy        (sdat_wbt_valid),
      .mnt_reloc_pause (mnt_reloc_pause),
      .reloc_paused    (reloc_paused),
      .cur_op          (mnt_cur_op),
      .cur_scope       (mnt_cur_scope),
      .cur_part        (mnt_cur_part),
      .cur_lo          (mnt_cur_lo),
      .cur_hi          (mnt_cur_hi),
      .cmp_rows_s6     (mnt_cmp_rows_s6),
      .mnt_loc_lock_s7 (mnt_loc_lock_s7),
      .probe_row       (reloc_probe_row),
      .mnt_row_busy    (mnt_row_busy),
      .poison_valid    (poison_valid),
      .poison_tag      (poison_tags),
      .poison_added    (poison_added),
      .poison_hit      (poison_hit),
      .poison_sweep    (mnt_poison_sweep),
      .poison_sweep_vec(mnt_poison_sweep_vec),
      .sl_mnt_done     (sl_mnt_done)
  );

  // S8 DATA-OP QUEUE
  wire                dopq_out_valid;
  wire [SCTL_Q_W-1:0] dopq_out;

  bslc_sctl_dopq u_dopq (
      .clk             (clk),
      .rst_n           (rst_n),
      .dopq_push_first (q1_valid_s8),
      .dopq_first      (q1_s8),
      .dopq_push_second(q2_valid_s8),
      .dopq_second     (q2_s8),
      .dopq_out_valid  (dopq_out_valid),
      .dopq_out        (dopq_out),
      .dopq_count      (sctl_dopq_count),
      .dopq_cmp_tag_s6 (tag_s6),
      .dopq_lock_s7    (dopq_lock_s7)
  );

  assign sctl_dop_valid     = dopq_out_valid && dopq_out[SCTL_Q_DOP_BIT];
  assign sctl_dop_kind      = dopq_out[SCTL_Q_KIND_LSB+:SCTL_Q_KIND_W];
  assign sctl_dop_loc       = dopq_out[SCTL_Q_LOC_LSB+:14];
  assign sctl_dop_loc2      = dopq_out[SCTL_Q_LOC2_LSB+:14];
  assign sctl_dop_trk       = dopq_out[SCTL_Q_TRK_LSB+:4];
  assign sctl_dop_wslot     = dopq_out[SCTL_Q_WSLOT_LSB+:5];
  assign sctl_dop_port      = dopq_out[SCTL_Q_PORT_LSB+:2];
  assign sctl_dop_token     = dopq_out[SCTL_Q_TOKEN_LSB+:7];
  assign sctl_dop_mshr      = dopq_out[SCTL_Q_MSHR_LSB+:6];
  assign sctl_dop_tag       = dopq_out[SCTL_Q_TAG_LSB+:32];
  assign sctl_dop_dirty     = dopq_out[SCTL_Q_DIRTY_BIT];
  assign sctl_dop_part      = dopq_out[SCTL_Q_PART_LSB+:4];
  assign sctl_dop_resp      = dopq_out[SCTL_Q_RESP_LSB+:2];
  assign sctl_dop_write     = dopq_out[SCTL_Q_WRITE_BIT];
  assign sctl_fetch_valid   = dopq_out_valid && dopq_out[SCTL_Q_FETCH_BIT];
  assign sctl_fetch_mshr    = dopq_out[SCTL_Q_MSHR_LSB+:6];
  assign sctl_fetch_tag     = dopq_out[SCTL_Q_TAG_LSB+:32];
  assign sctl_fetch_loc     = dopq_out[SCTL_Q_LOC_LSB+:14];
  assign sctl_fetch_install = dopq_out[SCTL_Q_INSTALL_BIT];
  assign sctl_fetch_fwd     = dopq_out[SCTL_Q_FWD_BIT];
  assign sctl_fetch_port    = dopq_out[SCTL_Q_PORT_LSB+:2];
  assign sctl_fetch_token   = dopq_out[SCTL_Q_TOKEN_LSB+:7];
  assign sctl_fetch_merge   = dopq_out[SCTL_Q_MERGE_BIT];
  assign sctl_fetch_part    = dopq_out[SCTL_Q_PART_LSB+:4];

  // LOST DIRTY DATA
  // Only a tag error loses data. An uncorrectable reverse pointer leaves its
  // entry to an owner that still holds the data, so it sets no loss. A new
  // loss wins over a clear in the same cycle, so no event is missed.
  reg  sctl_loss_q;
  wire sctl_tag_loss_s8 = ecc_valid_s8 && ecc_uncorr_s8 && (ecc_array_s8 == BSLC_ARR_TAG);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_loss_q <= 1'b0;
    end else if (sctl_ev_poison_ovf || sctl_tag_loss_s8) begin
      sctl_loss_q <= 1'b1;
    end else if (cfg_loss_clear) begin
      sctl_loss_q <= 1'b0;
    end
  end

  assign loss    = sctl_loss_q;
  assign sl_loss = sctl_loss_q;

  // EVENTS
  // The line address of a tag error is rebuilt from the tag and this slice's
  // number, which folds back into the two lowest bits.
  reg [1:0] sctl_ecc_la_low;
  always @* begin
    sctl_ecc_la_low = SLICE[1:0];
    for (b = 0; b < 16; b = b + 1) begin
      sctl_ecc_la_low = sctl_ecc_la_low ^ ecc_tag_s8[2*b+:2];
    end
  end

  // The bank sits right above the row, and the register block moves it to
  // its field.
  wire [15:0] sctl_ecc_tag_loc = {{(16 - BANK_W - ROW_W) {1'b0}}, ecc_bank_s8, ecc_row_s8};
  wire [15:0] sctl_ecc_rptr_loc = {{(16 - DENT_W) {1'b0}}, ecc_dent_s8};
  wire [15:0] sctl_rec_loc = {{(11 - ROW_W) {1'b0}}, rec_err_bank, rec_err_row};

  // A tag or pointer error wins over an owner-record error of the same op,
  // whose record is then read and reported again by a later op.
  wire sctl_rec_report = rec_err_valid && !ecc_valid_s8;

  assign sctl_ev_hit_valid = ev_hit_s8;
  assign sctl_ev_hit_part = req_s8[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  assign sctl_ev_miss_valid = ev_miss_s8;
  assign sctl_ev_miss_part = req_s8[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  assign sctl_ev_tecc_valid = ecc_valid_s8 || rec_err_valid;
  assign sctl_ev_tecc_uncorr = ecc_valid_s8 && ecc_uncorr_s8;
  assign sctl_ev_tecc_array = sctl_rec_report ? BSLC_ARR_OWNER : ecc_array_s8;
  assign sctl_ev_tecc_loc        = sctl_rec_report ? sctl_rec_loc :
      (ecc_array_s8 == BSLC_ARR_RPTR) ? sctl_ecc_rptr_loc : sctl_ecc_tag_loc;
  assign sctl_ev_tecc_line_valid = !sctl_rec_report && ecc_line_valid_s8;
  assign sctl_ev_tecc_line = {ecc_tag_s8, sctl_ecc_la_low};
  assign sctl_ev_tecc_syndrome = sctl_rec_report ? 8'd0 : {1'b0, ecc_syndrome_s8};

endmodule
