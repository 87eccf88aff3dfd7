// Slice control for the decoupled build: two-skew tag store, reverse pointers and global eviction.
module bslc_sctl_dec #(
    // The port list matches bslc_sctl, and BUILD is always the decoupled build here.
    /* verilator lint_off UNUSEDPARAM */
    parameter BUILD       = 1,
    /* verilator lint_on UNUSEDPARAM */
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
    input               sdat_victim_retire,
    input               sdat_poison_add,
    input [       31:0] sdat_poison_tag,
    // This build moves no data, so the data side never reports a move done.
    /* verilator lint_off UNUSEDSIGNAL */
    input               sdat_reloc_done,
    input [        3:0] sdat_reloc_done_idx,
    /* verilator lint_on UNUSEDSIGNAL */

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
  localparam ENTRIES = 16 * ROWS;
  localparam DENT_W = $clog2(ENTRIES);
  localparam BANKS = SCTL_DEC_BANKS;
  localparam WAYS = BSLC_DEC_WAYS;
  localparam TRACKERS = SCTL_DEC_TRACKERS;
  localparam ROWS_W = BSLC_DEC_SKEWS * ROW_W;
  localparam TE_W = BSLC_TE_W_DEC;
  localparam ST_W = TE_W + BSLC_TE_CHECK_W;
  localparam RP_ST_W = BSLC_RP_W + BSLC_RP_CHECK_W;
  localparam RPI_W = SCTL_RPI_W;
  localparam OWN_W = SCTL_OWNER_W;
  localparam PRNG_W = 9 + DENT_W;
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
  // The epoch and the transition flag are taken one cycle late, as in the
  // skewed build, so their port delay never meets the I3 compares or the S7
  // decision.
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

  // TAG CLEAR AFTER RESET
  // The reverse pointers are not cleared. The sequential draw hands out every
  // data entry once, writing its pointer, before any evict pass reads one.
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

  assign sl_init_done = sctl_init_done_q;

  reg sctl_loss_q;

  // Status kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       mshr_free_any;
  wire [5:0] retry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUE
  // Any pass, kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 sctl_take_pass;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 sctl_take_mshr_pass;
  wire                 sctl_take_wbt_pass;
  wire                 sctl_take_mnt;
  wire                 wbt_pass_req;
  wire [          5:0] wbt_pass_idx;
  wire [         31:0] wbt_pass_line;
  wire                 mnt_req;
  wire [          2:0] mnt_kind;
  wire [         31:0] mnt_tag;
  wire [    ROW_W-1:0] mnt_row;
  wire [SCTL_DEC_BANK_W-1:0] mnt_bank;
  wire                 mnt_data;
  wire                 sctl_take_replay;
  wire                 sctl_take_demand;
  wire                 sctl_take_reloc;
  wire                 sctl_take_any;
  wire [SCTL_OP_W-1:0] sctl_op_s0;
  wire [         31:0] sctl_tag_s0;

  wire                 sctl_v_i1;
  wire                 sctl_v_i2;
  wire                 sctl_v_i3;
  wire [          2:0] sctl_s4_count;
  // S4 state kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 sctl_v_s4;
  wire                 sctl_s4_go;
  wire [SCTL_OP_W-1:0] sctl_op_s4;
  wire [SCTL_OP_W-1:0] sctl_op_s5;
  wire [   ROWS_W-1:0] sctl_rows_s4;
  wire                 sctl_raw_stall;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 sctl_v_s5;
  wire                 sctl_v_s6;
  wire                 sctl_v_s7;
  wire                 sctl_v_s8;
  wire [          4:0] sctl_dopq_count;

  wire                 mshr_pass_req;
  wire [          5:0] mshr_pass_idx;
  wire [         31:0] mshr_pass_line;
  wire [          2:0] mshr_pass_sub;
  wire [   DENT_W-1:0] mshr_pass_dent;
  wire [         14:0] mshr_pass_aux;
  wire [         47:0] mshr_pass_reqw;
  wire [          4:0] mshr_pass_wslot;
  wire                 mshr_pass_wfull;
  wire                 retry_sel_valid;
  wire [          4:0] retry_sel_slot;
  wire [         47:0] retry_sel_req;
  wire [          4:0] retry_sel_wslot;
  wire                 retry_sel_wfull;
  wire                 reloc_req;
  wire                 reloc_overdue;
  wire                 reloc_capture;
  wire [          4:0] reloc_trk;
  wire [         31:0] reloc_tag;
  wire [          3:0] reloc_part;
  wire [    ROW_W-1:0] reloc_row;
  wire [   DENT_W-1:0] reloc_dent;
  wire [         14:0] reloc_aux;

  wire                 sctl_mshr_ret_s8;
  wire                 sctl_wbt_ret_s8;
  wire [          1:0] sctl_dop_ret_s8;
  wire                 sctl_retry_ret_s8;
  wire [          1:0] mshr_release_count;

  bslc_sctl_issue #(
      .BUILD      (BSLC_BUILD_DECOUPLED),
      .MSHRS      (MSHRS),
      .WBTS       (WBTS),
      .RETRY_DEPTH(RETRY_DEPTH),
      .ROW_W      (ROW_W),
      .DENT_W     (DENT_W)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .xsl_req_valid     (xsl_req_valid),
      .xsl_req           (xsl_req),
      .xsl_wfull         (xsl_wfull),
      .sdat_in_wslot     (sdat_in_wslot),
      .sl_req_credit     (sl_req_credit),
      .run_enable        (sctl_init_done_q && blk_init_done),
      .v_i1              (sctl_v_i1),
      .v_i2              (sctl_v_i2),
      .v_i3              (sctl_v_i3),
      .s4_count          (sctl_s4_count),
      .v_s5              (sctl_v_s5),
      .v_s6              (sctl_v_s6),
      .v_s7              (sctl_v_s7),
      .v_s8              (sctl_v_s8),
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
      .mshr_ret_s8       (sctl_mshr_ret_s8),
      .wbt_ret_s8        (sctl_wbt_ret_s8),
      .dop_ret_s8        (sctl_dop_ret_s8),
      .retry_ret_s8      (sctl_retry_ret_s8),
      .mshr_release_count(mshr_release_count),
      .sdat_wbt_credit   (sdat_wbt_credit),
      .sdat_dop_credit   (sdat_dop_credit),
      .take_pass         (sctl_take_pass),
      .take_mshr_pass    (sctl_take_mshr_pass),
      .take_wbt_pass     (sctl_take_wbt_pass),
      .take_mnt          (sctl_take_mnt),
      .take_replay       (sctl_take_replay),
      .take_demand       (sctl_take_demand),
      .take_reloc        (sctl_take_reloc),
      .take_any          (sctl_take_any),
      .op_s0             (sctl_op_s0),
      .tag_s0            (sctl_tag_s0)
  );

  // PIPELINE
  // Only the line and partition of the S6 op feed the lock compares.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCTL_OP_W-1:0] sctl_op_s6;
  wire [SCTL_OP_W-1:0] sctl_op_i1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SCTL_OP_W-1:0] sctl_op_s7;
  wire [   ROWS_W-1:0] sctl_rows_s5;
  wire [   ROWS_W-1:0] sctl_rows_s6;
  wire [   ROWS_W-1:0] sctl_rows_s7;
  // Writes take their rows from the commit record, not from S8.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   ROWS_W-1:0] sctl_rows_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [          1:0] sctl_epoch_s7;
  // The lookup tells an evict pass by its op, so the fixed rows are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          1:0] sctl_fixed_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    RPI_W-1:0] sctl_rptr_i3;
  wire [    RPI_W-1:0] sctl_rptr_s7;
  wire [SCTL_PTR_W-1:0] reloc_ptr;
  wire [SCTL_PTR_W-1:0] reloc_ptr_next;

  bslc_sctl_pipe #(
      .BUILD(BSLC_BUILD_DECOUPLED),
      .ROW_W(ROW_W)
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
      .op_i1          (sctl_op_i1),
      .rptr_i3        (sctl_rptr_i3),
      .v_i1           (sctl_v_i1),
      .v_i2           (sctl_v_i2),
      .v_i3           (sctl_v_i3),
      .s4_count       (sctl_s4_count),
      .v_s4           (sctl_v_s4),
      .s4_go          (sctl_s4_go),
      .v_s5           (sctl_v_s5),
      .v_s6           (sctl_v_s6),
      .v_s7           (sctl_v_s7),
      .op_s4          (sctl_op_s4),
      .op_s5          (sctl_op_s5),
      .op_s6          (sctl_op_s6),
      .op_s7          (sctl_op_s7),
      .rows_s4        (sctl_rows_s4),
      .rows_s5        (sctl_rows_s5),
      .rows_s6        (sctl_rows_s6),
      .rows_s7        (sctl_rows_s7),
      .rows_s8        (sctl_rows_s8),
      .epoch_s7       (sctl_epoch_s7),
      .fixed_s7       (sctl_fixed_s7),
      .rptr_s7        (sctl_rptr_s7),
      .raw_stall      (sctl_raw_stall)
  );

  wire [31:0] sctl_tag_s6 = sctl_op_s6[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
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

  // REVERSE POINTERS
  wire                sctl_rp_we_s8;
  wire [  DENT_W-1:0] sctl_rp_waddr_s8;
  wire [BSLC_RP_W-1:0] sctl_rp_wdata_s8;
  wire                rptr_ram_re;
  wire [  DENT_W-1:0] rptr_ram_raddr;
  wire [ RP_ST_W-1:0] rptr_ram_rdata;
  wire                rptr_ram_we;
  wire [  DENT_W-1:0] rptr_ram_waddr;
  wire [ RP_ST_W-1:0] rptr_ram_wdata;

  wire sctl_evict_i1 = sctl_v_i1 && (sctl_op_i1[SCTL_OP_SRC_LSB+:2] == SCTL_SRC_PASS) &&
      (sctl_op_i1[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W] == SCTL_PASS_EVICT);

  bslc_sctl_rptr #(
      .DENT_W(DENT_W),
      .RPI_W (RPI_W)
  ) u_rptr (
      .clk           (clk),
      .rst_n         (rst_n),
      .rp_rd_valid_i1(sctl_evict_i1),
      .rp_rd_dent_i1 (sctl_op_i1[SCTL_OP_DENT_LSB+:DENT_W]),
      .rp_ram_re     (rptr_ram_re),
      .rp_ram_raddr  (rptr_ram_raddr),
      .rp_ram_rdata  (rptr_ram_rdata),
      .rptr_i3       (sctl_rptr_i3),
      .rp_we_s8      (sctl_rp_we_s8),
      .rp_waddr_s8   (sctl_rp_waddr_s8),
      .rp_wdata_s8   (sctl_rp_wdata_s8),
      .rp_ram_we     (rptr_ram_we),
      .rp_ram_waddr  (rptr_ram_waddr),
      .rp_ram_wdata  (rptr_ram_wdata)
  );

  bslc_ram_1r1w #(
      .WIDTH(RP_ST_W),
      .DEPTH(ENTRIES)
  ) u_rptr_ram (
      .clk  (clk),
      .we   (rptr_ram_we),
      .waddr(rptr_ram_waddr),
      .wdata(rptr_ram_wdata),
      .re   (rptr_ram_re),
      .raddr(rptr_ram_raddr),
      .rdata(rptr_ram_rdata)
  );

  // TAG BANKS
  // Bank b holds way b%12 of skew b/12 and reads the row of its skew. Each
  // bank keeps an owner record beside its tags, as in the skewed build, so
  // that occupancy stays exact when a stored entry is later found
  // uncorrectable. Writes take a row per bank from the commit, because a
  // move clears its source and an evict pass may rewrite its own entry off
  // the rows the op read.
  wire [      BANKS*ST_W-1:0] sctl_rdata_s7;
  wire [     BANKS*OWN_W-1:0] sctl_owner_s7;
  wire [           BANKS-1:0] sctl_tag_we_s8;
  wire [      BANKS*TE_W-1:0] sctl_tag_entry_s8;
  wire [     BANKS*ROW_W-1:0] sctl_tag_waddr_s8;
  wire [     BANKS*OWN_W-1:0] sctl_owner_s8;
  wire [     BANKS*OWN_W-1:0] sctl_owner_new_s8;
  wire [    BANKS*DENT_W-1:0] sctl_fptr_s7;

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      localparam SKEW = g / WAYS;
      wire [          TE_W-1:0] bank_entry = sctl_tag_entry_s8[TE_W*g+:TE_W];
      wire [BSLC_TE_CHECK_W-1:0] bank_check;
      wire [         OWN_W-1:0] bank_owner = {
        bank_entry[BSLC_TE_VALID_BIT], bank_entry[BSLC_TE_PART_LSB+:BSLC_PART_W]
      };

      assign sctl_owner_new_s8[OWN_W*g+:OWN_W] = bank_owner;
      assign sctl_fptr_s7[DENT_W*g+:DENT_W] = sctl_rdata_s7[ST_W*g+BSLC_TE_FPTR_LSB+:DENT_W];

      bslc_secded_enc #(
          .DATA_W (TE_W),
          .CHECK_W(BSLC_TE_CHECK_W)
      ) u_tag_enc (
          .data (bank_entry),
          .check(bank_check)
      );

      // The all-zero word is a valid codeword of an invalid entry.
      wire bank_we = sctl_init_busy_q || sctl_tag_we_s8[g];
      wire [ROW_W-1:0] bank_waddr = sctl_init_busy_q ? sctl_init_row_q :
          sctl_tag_waddr_s8[ROW_W*g+:ROW_W];
      wire [ST_W-1:0] bank_wdata = sctl_init_busy_q ? {ST_W{1'b0}} : {bank_check, bank_entry};
      wire [OWN_W-1:0] bank_owner_wdata = sctl_init_busy_q ? {OWN_W{1'b0}} : bank_owner;

      bslc_ram_1r1w #(
          .WIDTH(ST_W),
          .DEPTH(ROWS)
      ) u_tag_ram (
          .clk  (clk),
          .we   (bank_we),
          .waddr(bank_waddr),
          .wdata(bank_wdata),
          .re   (sctl_v_s5),
          .raddr(sctl_rows_s5[ROW_W*SKEW+:ROW_W]),
          .rdata(sctl_rdata_s7[ST_W*g+:ST_W])
      );

      bslc_ram_1r1w #(
          .WIDTH(OWN_W),
          .DEPTH(ROWS)
      ) u_owner_ram (
          .clk  (clk),
          .we   (bank_we),
          .waddr(bank_waddr),
          .wdata(bank_owner_wdata),
          .re   (sctl_v_s5),
          .raddr(sctl_rows_s5[ROW_W*SKEW+:ROW_W]),
          .rdata(sctl_owner_s7[OWN_W*g+:OWN_W])
      );
    end
  endgenerate

  // LOCK HOLDERS
  wire [         MSHRS-1:0] mshr_line_match_s7;
  wire [         MSHRS-1:0] mshr_loc_match_s7;
  wire [         BANKS-1:0] mshr_loc_lock_s7;
  wire [               5:0] mshr_free_idx;
  wire [         MSHRS-1:0] mshr_valid;
  wire [       MSHRS*2-1:0] mshr_gen;
  wire [         MSHRS-1:0] mshr_dent_lock;
  wire [  MSHRS*DENT_W-1:0] mshr_dent;
  wire [         MSHRS-1:0] mshr_evict_pending;
  wire [          WBTS-1:0] wbt_match_s7;
  wire [        WBTS*2-1:0] wbt_gen;
  wire [          WBTS-1:0] wbt_dent_lock;
  wire [   WBTS*DENT_W-1:0] wbt_dent;
  wire                      retry_match_s7;
  wire [               4:0] retry_match_slot_s7;
  wire [               1:0] retry_match_gen_s7;
  wire                      retry_behind_waiting_s7;
  wire [               4:0] retry_free_slot;
  wire                      dopq_lock_s7;
  wire [               7:0] poison_match_s7;
  wire [        PRNG_W-1:0] prng_bits;
  wire [         ROW_W-1:0] reloc_probe_row;
  wire                      mshr_row_busy;
  wire [      TRACKERS-1:0] trk_line_match_s7;
  wire [      TRACKERS-1:0] trk_loc_match_s7;
  wire [      TRACKERS-1:0] trk_loc_lock_s7;
  wire [      TRACKERS-1:0] stop_vec_s7;
  wire [              10:0] stop_row_s7;
  wire [      TRACKERS-1:0] trk_dirty;
  // The captured row reaches the lookup through the op.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         ROW_W-1:0] reloc_cap_row;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      TRACKERS-1:0] trk_busy;
  wire [      TRACKERS-1:0] trk_line_lock;
  wire [    2*TRACKERS-1:0] trk_gen;
  wire [      TRACKERS-1:0] trk_dent_lock;
  wire [TRACKERS*DENT_W-1:0] trk_dent;
  wire [         BANKS-1:0] dent_held_s7;

  // COMMIT RECORD
  wire [             47:0] sctl_req_s8;
  wire [              4:0] sctl_wslot_s8;
  wire                     sctl_wfull_s8;
  wire [              5:0] sctl_ref_s8;
  wire [              1:0] sctl_act_s8;
  wire                     sctl_ev_hit_s8;
  wire                     sctl_ev_miss_s8;
  wire                     sctl_mshr_alloc_s8;
  wire [              5:0] sctl_mshr_idx_s8;
  wire [SCTL_DEC_BANK_W-1:0] sctl_mshr_bank_s8;
  wire [        ROW_W-1:0] sctl_mshr_row_s8;
  wire                     sctl_mshr_install_s8;
  wire [       DENT_W-1:0] sctl_mshr_dent_s8;
  wire                     sctl_mshr_evict_s8;
  wire                     sctl_evict_done_s8;
  wire                     sctl_evict_redraw_s8;
  wire [       DENT_W-1:0] sctl_redraw_dent_s8;
  wire                     sctl_pass_release_s8;
  wire                     sctl_pass_again_s8;
  wire                     sctl_q1_valid_s8;
  wire [     SCTL_Q_W-1:0] sctl_q1_s8;
  wire                     sctl_q2_valid_s8;
  wire [     SCTL_Q_W-1:0] sctl_q2_s8;
  wire                     sctl_retry_push_s8;
  wire                     sctl_retry_new_s8;
  wire [              4:0] sctl_retry_slot_s8;
  wire [              2:0] sctl_hold_kind_s8;
  wire [             10:0] sctl_hold_idx_s8;
  wire [              1:0] sctl_hold_gen_s8;
  wire                     sctl_retry_leave_s8;
  wire                     sctl_poison_clear_s8;
  wire [              7:0] sctl_poison_vec_s8;
  wire                     sctl_ecc_valid_s8;
  wire                     sctl_ecc_uncorr_s8;
  wire [              1:0] sctl_ecc_array_s8;
  wire [SCTL_DEC_BANK_W-1:0] sctl_ecc_bank_s8;
  wire [        ROW_W-1:0] sctl_ecc_row_s8;
  wire [       DENT_W-1:0] sctl_ecc_dent_s8;
  wire [              6:0] sctl_ecc_syndrome_s8;
  wire                     sctl_ecc_line_valid_s8;
  wire [             31:0] sctl_ecc_tag_s8;
  wire                     sctl_wbt_dlock_s8;
  wire [       DENT_W-1:0] sctl_wbt_dlock_dent_s8;
  wire                     sctl_cap_commit_s8;
  wire                     sctl_cap_abandon_s8;
  // The destination of a move is in the tag write, and its dirty bit in the entry.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCTL_DEC_BANK_W-1:0] sctl_move_bank_s8;
  wire [        ROW_W-1:0] sctl_move_row_s8;
  wire                     sctl_move_dirty_s8;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     sctl_cap_retry_s8;
  wire [     TRACKERS-1:0] sctl_cap_vec_s8;
  wire                     sctl_move_commit_s8;
  wire                     sctl_move_fail_s8;
  wire                     sctl_trk_write_s8;
  wire [SCTL_DEC_TRK_W-1:0] sctl_trk_write_idx_s8;
  // The decision judges a capture against the owed evict passes itself.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     sctl_cap_s7;
  wire [     TRACKERS-1:0] sctl_cap_vec_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     draw_valid_s7;
  wire [       DENT_W-1:0] draw_dent_s7;
  wire                     draw_seq_s7;
  wire                     draw_take_s8;
  wire                     lk_hit_valid_s7;
  wire [       DENT_W-1:0] lk_hit_dent_s7;
  wire                     dlock_hit_s8;
  wire [              2:0] dlock_kind_s8;
  wire [             10:0] dlock_idx_s8;
  wire [              1:0] dlock_gen_s8;

  // MAINTENANCE RESULTS AND STATE
  wire                     sctl_mnt_res_valid_s8;
  wire                     sctl_mnt_res_again_s8;
  wire [              2:0] sctl_mnt_res_kind_s8;
  wire [SCTL_DEC_BANK_W-1:0] sctl_mnt_res_bank_s8;
  wire [        BANKS-1:0] sctl_mnt_res_pend_s8;
  wire                     sctl_mnt_res_wb_s8;
  wire                     sctl_mnt_res_lock_s8;
  wire [SCTL_DEC_BANK_W-1:0] sctl_mnt_lock_bank_s8;
  wire [        ROW_W-1:0] sctl_mnt_lock_row_s8;
  wire [             31:0] sctl_mnt_lock_tag_s8;
  wire                     sctl_wbt_release_s8;
  wire                     sctl_wbt_again_s8;
  wire [        BANKS-1:0] mnt_loc_lock_s7;
  wire                     mnt_row_busy;
  wire                     mnt_reloc_pause;
  wire                     reloc_paused;
  wire [              1:0] mnt_cur_op;
  wire [              1:0] mnt_cur_scope;
  wire [              3:0] mnt_cur_part;
  wire [             33:0] mnt_cur_lo;
  wire [             33:0] mnt_cur_hi;
  wire [              7:0] poison_valid;
  wire [         8*32-1:0] poison_tags;
  wire                     mnt_poison_sweep;
  wire [              7:0] mnt_poison_sweep_vec;

  // MSHRS
  // Only an allocating S8 op keeps its pick from the S7 op. A pass or a
  // relocation op holds no MSHR credit, and its pick can be the one MSHR
  // left for the miss behind it.
  bslc_sctl_mshr #(
      .BUILD (BSLC_BUILD_DECOUPLED),
      .MSHRS (MSHRS),
      .ROW_W (ROW_W),
      .DENT_W(DENT_W)
  ) u_mshr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mshr_alloc_valid    (sctl_mshr_alloc_s8),
      .mshr_alloc_idx      (sctl_mshr_idx_s8),
      .mshr_alloc_line     (sctl_req_s8[BSLC_REQ_TAG_LSB+:BSLC_TAG_W]),
      .mshr_alloc_way      (sctl_mshr_bank_s8[3:0]),
      .mshr_alloc_bank     (sctl_mshr_bank_s8),
      .mshr_alloc_row      (sctl_mshr_row_s8),
      .mshr_alloc_install  (sctl_mshr_install_s8),
      .mshr_alloc_dent     (sctl_mshr_dent_s8),
      .mshr_alloc_evict    (sctl_mshr_evict_s8),
      .mshr_alloc_op       ({sctl_wfull_s8, sctl_wslot_s8, sctl_req_s8}),
      .mshr_pass_release   (sctl_pass_release_s8),
      .mshr_pass_idx_s8    (sctl_ref_s8),
      .mshr_pass_again     (sctl_pass_again_s8),
      .mshr_evict_done     (sctl_evict_done_s8),
      .mshr_evict_redraw   (sctl_evict_redraw_s8),
      .mshr_redraw_dent    (sctl_redraw_dent_s8),
      .sdat_mshr_done      (sdat_mshr_done),
      .sdat_mshr_done_idx  (sdat_mshr_done_idx),
      .sdat_mshr_done_resp (sdat_mshr_done_resp),
      .mshr_pass_req       (mshr_pass_req),
      .mshr_pass_idx       (mshr_pass_idx),
      .mshr_pass_line      (mshr_pass_line),
      .mshr_pass_sub       (mshr_pass_sub),
      .mshr_pass_dent      (mshr_pass_dent),
      .mshr_pass_aux       (mshr_pass_aux),
      .mshr_pass_reqw      (mshr_pass_reqw),
      .mshr_pass_wslot     (mshr_pass_wslot),
      .mshr_pass_wfull     (mshr_pass_wfull),
      .mshr_pass_take      (sctl_take_mshr_pass),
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
      .mshr_dent_lock      (mshr_dent_lock),
      .mshr_dent           (mshr_dent),
      .mshr_evict_pending  (mshr_evict_pending),
      .mshr_release_count  (mshr_release_count)
  );

  // WRITEBACK TRACKERS
  bslc_sctl_wbt #(
      .BUILD (BSLC_BUILD_DECOUPLED),
      .WBTS  (WBTS),
      .DENT_W(DENT_W)
  ) u_wbt (
      .clk            (clk),
      .rst_n          (rst_n),
      .sdat_wbt_valid (sdat_wbt_valid),
      .sdat_wbt_tag   (sdat_wbt_tag),
      .wbt_cmp_tag_s6 (sctl_tag_s6),
      .wbt_match_s7   (wbt_match_s7),
      .wbt_gen        (wbt_gen),
      .sdat_wbt_redirty(sdat_wbt_redirty),
      .wbt_pass_req   (wbt_pass_req),
      .wbt_pass_idx   (wbt_pass_idx),
      .wbt_pass_line  (wbt_pass_line),
      .wbt_pass_take  (sctl_take_wbt_pass),
      .wbt_pass_again (sctl_wbt_again_s8),
      .wbt_pass_idx_s8(sctl_ref_s8),
      .wbt_dlock_set  (sctl_wbt_dlock_s8),
      .wbt_dlock_dent (sctl_wbt_dlock_dent_s8),
      .wbt_dlock_issue(sdat_victim_retire),
      .wbt_dent_lock  (wbt_dent_lock),
      .wbt_dent       (wbt_dent)
  );

  assign sctl_wbt_release     = sctl_wbt_release_s8;
  assign sctl_wbt_release_idx = sctl_ref_s8;

  // DATA-ENTRY LOCKS
  // Only an installing MSHR holds a data entry, so a non-allocating read miss
  // takes none.
  wire sctl_mshr_dent_s8_valid = (sctl_mshr_alloc_s8 && sctl_mshr_install_s8) ||
      sctl_evict_redraw_s8;

  bslc_sctl_dlock #(
      .BANKS   (BANKS),
      .DENT_W  (DENT_W),
      .MSHRS   (MSHRS),
      .TRACKERS(TRACKERS)
  ) u_dlock (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mshr_dent_lock      (mshr_dent_lock),
      .mshr_evict_pending  (mshr_evict_pending),
      .mshr_dent           (mshr_dent),
      .mshr_gen            (mshr_gen),
      .trk_dent_lock       (trk_dent_lock),
      .trk_dent            (trk_dent),
      .trk_gen             (trk_gen),
      .dlock_alloc_valid_s8(sctl_mshr_dent_s8_valid),
      .dlock_alloc_idx_s8  (sctl_mshr_alloc_s8 ? sctl_mshr_idx_s8 : sctl_ref_s8),
      .dlock_alloc_dent_s8 (sctl_mshr_alloc_s8 ? sctl_mshr_dent_s8 : sctl_redraw_dent_s8),
      .dlock_alloc_evict_s8(sctl_mshr_alloc_s8 ? sctl_mshr_evict_s8 : 1'b1),
      .dlock_alloc_new_s8  (sctl_mshr_alloc_s8),
      .dlock_fptr_s7       (sctl_fptr_s7),
      .dent_held_s7        (dent_held_s7),
      .lk_hit_valid_s7     (lk_hit_valid_s7),
      .lk_hit_dent_s7      (lk_hit_dent_s7),
      .dlock_hit_s8        (dlock_hit_s8),
      .dlock_kind_s8       (dlock_kind_s8),
      .dlock_idx_s8        (dlock_idx_s8),
      .dlock_gen_s8        (dlock_gen_s8)
  );

  // DATA-ENTRY DRAW
  // A capture at S8 removes its captured entries from the ready draws,
  // whether it commits, retries or is abandoned.
  wire                       draw_cap_s8 = sctl_cap_commit_s8 || sctl_cap_abandon_s8 ||
      sctl_cap_retry_s8;
  wire [       2*DENT_W-1:0] draw_hold_dent_s8 = {
    sctl_wbt_dlock_dent_s8, sctl_mshr_alloc_s8 ? sctl_mshr_dent_s8 : sctl_redraw_dent_s8
  };
  reg  [TRACKERS*DENT_W-1:0] draw_cap_dent_s8;

  always @* begin
    for (b = 0; b < TRACKERS; b = b + 1) begin
      draw_cap_dent_s8[DENT_W*b+:DENT_W] = sctl_tag_entry_s8[TE_W*b+BSLC_TE_FPTR_LSB+:DENT_W];
    end
  end

  bslc_sctl_draw #(
      .DENT_W  (DENT_W),
      .MSHRS   (MSHRS),
      .WBTS    (WBTS),
      .TRACKERS(TRACKERS)
  ) u_draw (
      .clk               (clk),
      .rst_n             (rst_n),
      .draw_run          (blk_init_done),
      .draw_random       (prng_bits[9+:DENT_W]),
      .mshr_dent_lock    (mshr_dent_lock),
      .mshr_dent         (mshr_dent),
      .wbt_dent_lock     (wbt_dent_lock),
      .wbt_dent          (wbt_dent),
      .trk_dent_lock     (trk_dent_lock),
      .trk_dent          (trk_dent),
      .draw_hold_valid_s8({sctl_wbt_dlock_s8, sctl_mshr_dent_s8_valid}),
      .draw_hold_dent_s8 (draw_hold_dent_s8),
      .draw_cap_valid_s8 (sctl_cap_vec_s8 & {TRACKERS{draw_cap_s8}}),
      .draw_cap_dent_s8  (draw_cap_dent_s8),
      .draw_valid_s7     (draw_valid_s7),
      .draw_dent_s7      (draw_dent_s7),
      .draw_seq_s7       (draw_seq_s7),
      .draw_take_s8      (draw_take_s8)
  );

  // RETRY FIFO
  bslc_sctl_retry #(
      .DEPTH   (RETRY_DEPTH),
      .MSHRS   (MSHRS),
      .WBTS    (WBTS),
      .TRACKERS(TRACKERS)
  ) u_retry (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .retry_push             (sctl_retry_push_s8),
      .retry_push_new         (sctl_retry_new_s8),
      .retry_push_slot        (sctl_retry_slot_s8),
      .retry_push_req         (sctl_req_s8),
      .retry_push_wslot       (sctl_wslot_s8),
      .retry_push_wfull       (sctl_wfull_s8),
      .retry_push_hold_kind   (sctl_hold_kind_s8),
      .retry_push_hold_idx    (sctl_hold_idx_s8),
      .retry_push_hold_gen    (sctl_hold_gen_s8),
      .retry_squash           (sctl_v_s8 && (sctl_act_s8 == SCTL_ACT_SQUASH)),
      .retry_squash_slot      (sctl_ref_s8[4:0]),
      .retry_leave            (sctl_retry_leave_s8),
      .retry_leave_slot       (sctl_ref_s8[4:0]),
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
      .retry_cmp_tag_s6       (sctl_tag_s6),
      .retry_match_s7         (retry_match_s7),
      .retry_match_slot_s7    (retry_match_slot_s7),
      .retry_match_gen_s7     (retry_match_gen_s7),
      .retry_s7_slot          (sctl_op_s7[SCTL_OP_REF_LSB+:5]),
      .retry_s7_behind_waiting(retry_behind_waiting_s7),
      // Only a new entry takes its slot at S8, as in the skewed build.
      .retry_pick_excl_valid  (sctl_retry_new_s8),
      .retry_pick_excl_slot   (sctl_retry_slot_s8),
      .retry_free_slot        (retry_free_slot),
      .retry_count            (retry_count)
  );

  bslc_sctl_poison #(
      .LINES(BSLC_POISON_LINES)
  ) u_poison (
      .clk              (clk),
      .rst_n            (rst_n),
      .sdat_poison_add  (sdat_poison_add),
      .sdat_poison_tag  (sdat_poison_tag),
      .poison_cmp_tag_s6(sctl_tag_s6),
      .poison_match_s7  (poison_match_s7),
      .poison_clear     (sctl_poison_clear_s8 || mnt_poison_sweep),
      .poison_clear_vec ((sctl_poison_clear_s8 ? sctl_poison_vec_s8 : 8'd0) |
                         (mnt_poison_sweep ? mnt_poison_sweep_vec : 8'd0)),
      .poison_overflow  (sctl_ev_poison_ovf),
      .poison_valid     (poison_valid),
      .poison_tags      (poison_tags)
  );

  // One keyed generator serves the victim rank, the skew tie and the draw.
  bslc_sctl_prng #(
      .BITS(PRNG_W)
  ) u_prng (
      .clk      (clk),
      .rst_n    (rst_n),
      .prng_key (sctl_epoch_q ? sctl_key_b_q : sctl_key_a_q),
      .prng_run (blk_init_done),
      .prng_bits(prng_bits)
  );

  // RELOCATION

  bslc_sctl_dec_reloc #(
      .ROWS  (ROWS),
      .ROW_W (ROW_W),
      .MSHRS (MSHRS),
      .DENT_W(DENT_W)
  ) u_reloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .kc_trans_active   (sctl_trans_q),
      .kc_trans_now      (kc_trans_active),
      .cfg_reloc_period  (cfg_reloc_period),
      .take_demand       (sctl_take_demand),
      .mnt_reloc_pause   (mnt_reloc_pause),
      .reloc_paused      (reloc_paused),
      .reloc_req         (reloc_req),
      .reloc_overdue     (reloc_overdue),
      .reloc_capture     (reloc_capture),
      .reloc_trk         (reloc_trk),
      .reloc_tag         (reloc_tag),
      .reloc_part        (reloc_part),
      .reloc_row         (reloc_row),
      .reloc_dent        (reloc_dent),
      .reloc_aux         (reloc_aux),
      .reloc_take        (sctl_take_reloc),
      .reloc_probe_row   (reloc_probe_row),
      .mshr_row_busy     (mshr_row_busy || mnt_row_busy),
      .mshr_evict_pending(mshr_evict_pending),
      .cap_abandon_s8    (sctl_cap_abandon_s8),
      .cap_commit_s8     (sctl_cap_commit_s8 || sctl_cap_abandon_s8),
      .cap_retry_s8      (sctl_cap_retry_s8),
      .cap_vec_s8        (sctl_cap_vec_s8),
      .cap_entry_s8      (sctl_tag_entry_s8),
      .move_commit_s8    (sctl_move_commit_s8),
      .move_fail_s8      (sctl_move_fail_s8),
      .move_trk_s8       (sctl_ref_s8[SCTL_DEC_TRK_W-1:0]),
      .motion_wr_s8      (sctl_trk_write_s8),
      .motion_wr_trk_s8  (sctl_trk_write_idx_s8),
      .cmp_tag_s6        (sctl_tag_s6),
      .cmp_rows_s6       (sctl_rows_s6),
      .trk_line_match_s7 (trk_line_match_s7),
      .trk_loc_match_s7  (trk_loc_match_s7),
      .trk_loc_lock_s7   (trk_loc_lock_s7),
      .stop_vec_s7       (stop_vec_s7),
      .stop_row_s7       (stop_row_s7),
      .trk_dirty         (trk_dirty),
      .cap_row           (reloc_cap_row),
      .trk_busy          (trk_busy),
      .trk_line_lock     (trk_line_lock),
      .trk_gen           (trk_gen),
      .trk_dent_lock     (trk_dent_lock),
      .trk_dent          (trk_dent),
      .reloc_ptr         (reloc_ptr),
      .reloc_ptr_next    (reloc_ptr_next),
      .sl_reloc_done     (sl_reloc_done),
      .sl_reloc_busy     (sl_reloc_busy)
  );

  assign sl_reloc_ptr = reloc_ptr;

  // S7 DECISION AND S8 RECORD
  bslc_sctl_dec_decide #(
      .SLICE (SLICE),
      .ROW_W (ROW_W),
      .MSHRS (MSHRS),
      .WBTS  (WBTS),
      .DENT_W(DENT_W)
  ) u_decide (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lk_valid_s7            (sctl_v_s7),
      .lk_op_s7               (sctl_op_s7),
      .lk_rows_s7             (sctl_rows_s7),
      .lk_rows_s6             (sctl_rows_s6),
      .lk_op_s6               (sctl_op_s6),
      .lk_epoch_s7            (sctl_epoch_s7),
      .lk_owner_s7            (sctl_owner_s7),
      .lk_rptr_s7             (sctl_rptr_s7),
      .kc_epoch               (sctl_epoch_q),
      .loss                   (sctl_loss_q),
      .lk_rdata_s7            (sctl_rdata_s7),
      .trk_loc_lock_s7        (trk_loc_lock_s7),
      .stop_vec_s7            (stop_vec_s7),
      .over_cap_s7            (sctl_over_cap_s7_q),
      .prng_bits              (prng_bits[8:0]),
      .mshr_line_match_s7     (mshr_line_match_s7),
      .mshr_loc_match_s7      (mshr_loc_match_s7),
      .mshr_loc_lock_s7       (mshr_loc_lock_s7),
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
      .trk_dent               (trk_dent),
      .stop_row_s7            (stop_row_s7),
      .mnt_loc_lock_s7        (mnt_loc_lock_s7),
      .mnt_cur_op             (mnt_cur_op),
      .mnt_cur_scope          (mnt_cur_scope),
      .mnt_cur_part           (mnt_cur_part),
      .mnt_cur_lo             (mnt_cur_lo),
      .mnt_cur_hi             (mnt_cur_hi),
      .dent_held_s7           (dent_held_s7),
      .draw_valid_s7          (draw_valid_s7),
      .draw_dent_s7           (draw_dent_s7),
      .draw_seq_s7            (draw_seq_s7),
      .draw_take_s8           (draw_take_s8),
      .lk_hit_valid_s7        (lk_hit_valid_s7),
      .lk_hit_dent_s7         (lk_hit_dent_s7),
      .dlock_hit_s8           (dlock_hit_s8),
      .dlock_kind_s8          (dlock_kind_s8),
      .dlock_idx_s8           (dlock_idx_s8),
      .dlock_gen_s8           (dlock_gen_s8),
      .lk_cap_s7              (sctl_cap_s7),
      .lk_cap_vec_s7          (sctl_cap_vec_s7),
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
      .sctl_tag_waddr_s8      (sctl_tag_waddr_s8),
      .sctl_owner_s8          (sctl_owner_s8),
      .sctl_mshr_alloc_s8     (sctl_mshr_alloc_s8),
      .sctl_mshr_idx_s8       (sctl_mshr_idx_s8),
      .sctl_mshr_bank_s8      (sctl_mshr_bank_s8),
      .sctl_mshr_row_s8       (sctl_mshr_row_s8),
      .sctl_mshr_install_s8   (sctl_mshr_install_s8),
      .sctl_mshr_dent_s8      (sctl_mshr_dent_s8),
      .sctl_mshr_evict_s8     (sctl_mshr_evict_s8),
      .sctl_evict_done_s8     (sctl_evict_done_s8),
      .sctl_evict_redraw_s8   (sctl_evict_redraw_s8),
      .sctl_redraw_dent_s8    (sctl_redraw_dent_s8),
      .sctl_pass_release_s8   (sctl_pass_release_s8),
      .sctl_pass_again_s8     (sctl_pass_again_s8),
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
      .sctl_ecc_array_s8      (sctl_ecc_array_s8),
      .sctl_ecc_bank_s8       (sctl_ecc_bank_s8),
      .sctl_ecc_row_s8        (sctl_ecc_row_s8),
      .sctl_ecc_dent_s8       (sctl_ecc_dent_s8),
      .sctl_ecc_syndrome_s8   (sctl_ecc_syndrome_s8),
      .sctl_ecc_line_valid_s8 (sctl_ecc_line_valid_s8),
      .sctl_ecc_tag_s8        (sctl_ecc_tag_s8),
      .sctl_rp_we_s8          (sctl_rp_we_s8),
      .sctl_rp_waddr_s8       (sctl_rp_waddr_s8),
      .sctl_rp_wdata_s8       (sctl_rp_wdata_s8),
      .sctl_wbt_dlock_s8      (sctl_wbt_dlock_s8),
      .sctl_wbt_dlock_dent_s8 (sctl_wbt_dlock_dent_s8),
      .sctl_mshr_ret_s8       (sctl_mshr_ret_s8),
      .sctl_wbt_ret_s8        (sctl_wbt_ret_s8),
      .sctl_dop_ret_s8        (sctl_dop_ret_s8),
      .sctl_retry_ret_s8      (sctl_retry_ret_s8),
      .sctl_cap_commit_s8     (sctl_cap_commit_s8),
      .sctl_cap_abandon_s8    (sctl_cap_abandon_s8),
      .sctl_cap_retry_s8      (sctl_cap_retry_s8),
      .sctl_cap_vec_s8        (sctl_cap_vec_s8),
      .sctl_move_commit_s8    (sctl_move_commit_s8),
      .sctl_move_fail_s8      (sctl_move_fail_s8),
      .sctl_move_bank_s8      (sctl_move_bank_s8),
      .sctl_move_row_s8       (sctl_move_row_s8),
      .sctl_move_dirty_s8     (sctl_move_dirty_s8),
      .sctl_trk_write_s8      (sctl_trk_write_s8),
      .sctl_trk_write_idx_s8  (sctl_trk_write_idx_s8),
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

  // MAINTENANCE
  // A clean lock names a bank and a row, and each bank is compared at the
  // row that its skew read.
  reg [BANKS*ROW_W-1:0] mnt_cmp_rows_s6;
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      mnt_cmp_rows_s6[ROW_W*b+:ROW_W] = sctl_rows_s6[ROW_W*(b/WAYS)+:ROW_W];
    end
  end

  bslc_sctl_mnt #(
      .SLICE (SLICE),
      .ROWS  (ROWS),
      .ROW_W (ROW_W),
      .BANKS (BANKS),
      .BANK_W(SCTL_DEC_BANK_W)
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
      .res_valid       (sctl_mnt_res_valid_s8),
      .res_again       (sctl_mnt_res_again_s8),
      .res_kind        (sctl_mnt_res_kind_s8),
      .res_tag         (sctl_req_s8[BSLC_REQ_TAG_LSB+:BSLC_TAG_W]),
      .res_bank        (sctl_mnt_res_bank_s8),
      .res_pend        (sctl_mnt_res_pend_s8),
      .res_wb          (sctl_mnt_res_wb_s8),
      .res_lock        (sctl_mnt_res_lock_s8),
      .res_lock_bank   (sctl_mnt_lock_bank_s8),
      .res_lock_row    (sctl_mnt_lock_row_s8),
      .res_lock_tag    (sctl_mnt_lock_tag_s8),
      .wb_done         (sdat_mnt_wb_done),
      .wb_keep         (sdat_mnt_wb_keep),
      .wb_tag          (sdat_mnt_wb_tag),
      .wb_drop         (sdat_mnt_wb_drop),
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
      .dopq_push_first (sctl_q1_valid_s8),
      .dopq_first      (sctl_q1_s8),
      .dopq_push_second(sctl_q2_valid_s8),
      .dopq_second     (sctl_q2_s8),
      .dopq_out_valid  (dopq_out_valid),
      .dopq_out        (dopq_out),
      .dopq_count      (sctl_dopq_count),
      .dopq_cmp_tag_s6 (sctl_tag_s6),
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

  // OCCUPANCY
  bslc_sctl_occ #(
      .BANKS(BANKS)
  ) u_occ (
      .clk    (clk),
      .rst_n  (rst_n),
      .occ_we (sctl_tag_we_s8),
      .occ_old(sctl_owner_s8),
      .occ_new(sctl_owner_new_s8),
      .occ    (occ)
  );

  // LOST DIRTY DATA
  // Only a tag error loses data. An uncorrectable reverse pointer leaves its
  // entry to an owner that still holds the data, so it sets no loss.
  wire sctl_tag_loss_s8 = sctl_ecc_valid_s8 && sctl_ecc_uncorr_s8 &&
      (sctl_ecc_array_s8 == BSLC_ARR_TAG);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_loss_q <= 1'b0;
    end else if (sctl_ev_poison_ovf || sctl_tag_loss_s8) begin
      sctl_loss_q <= 1'b1;
    end else if (cfg_loss_clear) begin
      sctl_loss_q <= 1'b0;
    end
  end

  assign sl_loss = sctl_loss_q;

  // EVENTS
  // The line address of a tag error is rebuilt from the tag and this slice's
  // number, which folds back into the two lowest bits.
  reg [1:0] sctl_ecc_la_low;
  always @* begin
    sctl_ecc_la_low = SLICE[1:0];
    for (b = 0; b < 16; b = b + 1) begin
      sctl_ecc_la_low = sctl_ecc_la_low ^ sctl_ecc_tag_s8[2*b+:2];
    end
  end

  // The bank sits right above the row, as in the skewed build, and the
  // register block moves it to its field.
  wire [15:0] sctl_ecc_tag_loc = {
    {(11 - ROW_W) {1'b0}}, sctl_ecc_bank_s8, sctl_ecc_row_s8
  };
  wire [15:0] sctl_ecc_rptr_loc = {{(16 - DENT_W) {1'b0}}, sctl_ecc_dent_s8};

  assign sctl_ev_hit_valid       = sctl_ev_hit_s8;
  assign sctl_ev_hit_part        = sctl_req_s8[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  assign sctl_ev_miss_valid      = sctl_ev_miss_s8;
  assign sctl_ev_miss_part       = sctl_req_s8[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  assign sctl_ev_tecc_valid      = sctl_ecc_valid_s8;
  assign sctl_ev_tecc_uncorr     = sctl_ecc_uncorr_s8;
  assign sctl_ev_tecc_array      = sctl_ecc_array_s8;
  assign sctl_ev_tecc_loc        = (sctl_ecc_array_s8 == BSLC_ARR_RPTR) ? sctl_ecc_rptr_loc :
      sctl_ecc_tag_loc;
  assign sctl_ev_tecc_line_valid = sctl_ecc_line_valid_s8;
  assign sctl_ev_tecc_line       = {sctl_ecc_tag_s8, sctl_ecc_la_low};
  assign sctl_ev_tecc_syndrome   = {1'b0, sctl_ecc_syndrome_s8};

endmodule
