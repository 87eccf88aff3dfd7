// Slice control for the skewed build: tag pipeline, hazards, MSHRs and retries.
module bslc_sctl #(
    // Only the skewed build exists so far, so BUILD selects nothing yet.
    /* verilator lint_off UNUSEDPARAM */
    parameter BUILD       = 0,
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
    input               sdat_poison_add,
    input [       31:0] sdat_poison_tag,
    input               sdat_reloc_done,
    input [        3:0] sdat_reloc_done_idx,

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
  localparam S4_W = SCTL_OP_W + 2 * ROWS_W;
  localparam [31:0] LAST_ROW_WORD = ROWS - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_WORD[ROW_W-1:0];
  localparam [6:0] MSHR_CREDITS = MSHRS;
  localparam [6:0] WBT_CREDITS = WBTS - 1;  // one kept for the failed-fill write-out
  localparam [6:0] DOP_CREDITS = BSLC_DOP_DEPTH;
  localparam [5:0] RETRY_CREDITS = RETRY_DEPTH;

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

  // TAG CLEAR AFTER RESET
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

  // INPUT FIFO
  wire                 sctl_in_empty;
  wire [SCTL_IN_W-1:0] sctl_in_head;
  // Status outputs kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 sctl_in_full;
  wire [          4:0] sctl_in_count;
  wire                 sctl_idf_a_valid;
  wire                 sctl_idf_b_valid;
  wire                 sctl_s4_full;
  wire                 mshr_free_any;
  wire [          5:0] retry_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 sctl_take_demand;

  bslc_fifo #(
      .WIDTH(SCTL_IN_W),
      .DEPTH(BSLC_SLICE_REQ_DEPTH)
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (xsl_req_valid),
      .push_data({xsl_wfull, sdat_in_wslot, xsl_req}),
      .pop      (sctl_take_demand),
      .pop_data (sctl_in_head),
      .empty    (sctl_in_empty),
      .full     (sctl_in_full),
      .count    (sctl_in_count)
  );

  // The credit leaves one cycle after the pop, from a flop, so that no path
  // runs from the S4 hazard logic to the crossbar.
  reg sctl_req_credit_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_req_credit_q <= 1'b0;
    end else begin
      sctl_req_credit_q <= sctl_take_demand;
    end
  end

  assign sl_req_credit = sctl_req_credit_q;

  // STAGE VALIDS
  reg sctl_v_i1_q;
  reg sctl_v_i2_q;
  reg sctl_v_i3_q;
  reg sctl_v_s5_q;
  reg sctl_v_s6_q;
  reg sctl_v_s7_q;
  wire sctl_v_s8;
  wire [2:0] sctl_s4_count;
  wire sctl_s4_go;

  // CREDITS
  reg [6:0] sctl_mshr_avail_q;
  reg [6:0] sctl_wbt_avail_q;
  reg [6:0] sctl_dop_avail_q;
  reg [5:0] sctl_retry_avail_q;
  wire [4:0] sctl_dopq_count;

  // S0 ARBITRATION
  // A candidate that lacks credits blocks the ones below it, so an MSHR freed
  // while the oldest ready retry entry waits is kept for that entry.
  wire [3:0] sctl_idf_occ = {3'd0, sctl_v_i1_q} + {3'd0, sctl_v_i2_q} + {3'd0, sctl_v_i3_q} +
      {1'b0, sctl_s4_count} - {3'd0, sctl_s4_go};
  wire [4:0] sctl_inflight = {4'd0, sctl_v_i1_q} + {4'd0, sctl_v_i2_q} + {4'd0, sctl_v_i3_q} +
      {2'd0, sctl_s4_count} + {4'd0, sctl_v_s5_q} + {4'd0, sctl_v_s6_q} + {4'd0, sctl_v_s7_q} +
      {4'd0, sctl_v_s8};
  wire       sctl_space = (sctl_idf_occ < SCTL_S4_DEPTH) &&
      (({1'b0, sctl_dopq_count} + {1'b0, sctl_inflight} + 6'd2) <= SCTL_Q_DEPTH);
  wire       sctl_credits = (sctl_mshr_avail_q != 7'd0) && (sctl_wbt_avail_q != 7'd0) &&
      (sctl_dop_avail_q >= 7'd2);
  wire sctl_run = sctl_init_done_q && blk_init_done && sctl_space;

  wire mshr_pass_req;
  wire [5:0] mshr_pass_idx;
  wire [31:0] mshr_pass_line;
  wire retry_sel_valid;
  wire [4:0] retry_sel_slot;
  wire [47:0] retry_sel_req;
  wire [4:0] retry_sel_wslot;
  wire retry_sel_wfull;

  wire sctl_take_pass = sctl_run && mshr_pass_req;
  wire sctl_take_replay = sctl_run && !mshr_pass_req && retry_sel_valid && sctl_credits;
  assign sctl_take_demand = sctl_run && !mshr_pass_req && !retry_sel_valid && !sctl_in_empty &&
      sctl_credits && (sctl_retry_avail_q != 6'd0);
  wire sctl_take_any = sctl_take_pass || sctl_take_replay || sctl_take_demand;
  wire sctl_take_reserve = sctl_take_replay || sctl_take_demand;

  reg [SCTL_OP_W-1:0] sctl_op_s0;
  always @* begin
    sctl_op_s0 = {SCTL_OP_W{1'b0}};
    if (mshr_pass_req) begin
      sctl_op_s0[SCTL_OP_SRC_LSB+:2]                           = SCTL_SRC_PASS;
      sctl_op_s0[SCTL_OP_REF_LSB+:SCTL_OP_REF_W]               = mshr_pass_idx;
      sctl_op_s0[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W] = mshr_pass_line;
    end else if (retry_sel_valid) begin
      sctl_op_s0[SCTL_OP_SRC_LSB+:2]             = SCTL_SRC_REPLAY;
      sctl_op_s0[SCTL_OP_REF_LSB+:SCTL_OP_REF_W] = {1'b0, retry_sel_slot};
      sctl_op_s0[SCTL_OP_REQ_LSB+:BSLC_REQ_W]    = retry_sel_req;
      sctl_op_s0[SCTL_OP_WSLOT_LSB+:5]           = retry_sel_wslot;
      sctl_op_s0[SCTL_OP_WFULL_BIT]              = retry_sel_wfull;
    end else begin
      sctl_op_s0[SCTL_OP_SRC_LSB+:2]  = SCTL_SRC_DEMAND;
      sctl_op_s0[SCTL_OP_WFULL_BIT:0] = sctl_in_head;
    end
  end

  wire [31:0] sctl_tag_s0 = sctl_op_s0[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];

  // I1-I3 IDF
  reg  [SCTL_OP_W-1:0] sctl_op_i1_q;
  reg  [SCTL_OP_W-1:0] sctl_op_i2_q;
  reg  [SCTL_OP_W-1:0] sctl_op_i3_q;
  wire [   ROWS_W-1:0] sctl_rows_a_i3;
  wire [   ROWS_W-1:0] sctl_rows_b_i3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_v_i1_q <= 1'b0;
      sctl_v_i2_q <= 1'b0;
      sctl_v_i3_q <= 1'b0;
    end else begin
      sctl_v_i1_q <= sctl_take_any;
      sctl_v_i2_q <= sctl_v_i1_q;
      sctl_v_i3_q <= sctl_v_i2_q;
    end
  end

  always @(posedge clk) begin
    sctl_op_i1_q <= sctl_op_s0;
    sctl_op_i2_q <= sctl_op_i1_q;
    sctl_op_i3_q <= sctl_op_i2_q;
  end

  bslc_idf #(
      .LANES   (BSLC_IDF_LANES_SKEW),
      .ROWS_OUT(16),
      .ROW_W   (ROW_W)
  ) u_idf_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (sctl_key_a_q),
      .in_valid (sctl_take_any),
      .in_tag   (sctl_tag_s0),
      .out_valid(sctl_idf_a_valid),
      .out_rows (sctl_rows_a_i3)
  );

  bslc_idf #(
      .LANES   (BSLC_IDF_LANES_SKEW),
      .ROWS_OUT(16),
      .ROW_W   (ROW_W)
  ) u_idf_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (sctl_key_b_q),
      .in_valid (sctl_take_any),
      .in_tag   (sctl_tag_s0),
      .out_valid(sctl_idf_b_valid),
      .out_rows (sctl_rows_b_i3)
  );

  // S4 BUFFER
  // The IDF cannot stall, so ops leaving I3 wait here while S4 holds.
  wire            sctl_s4_empty;
  wire [S4_W-1:0] sctl_s4_head;

  bslc_fifo #(
      .WIDTH(S4_W),
      .DEPTH(SCTL_S4_DEPTH)
  ) u_s4_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sctl_v_i3_q),
      .push_data({sctl_rows_b_i3, sctl_rows_a_i3, sctl_op_i3_q}),
      .pop      (sctl_s4_go),
      .pop_data (sctl_s4_head),
      .empty    (sctl_s4_empty),
      .full     (sctl_s4_full),
      .count    (sctl_s4_count)
  );

  wire                 sctl_v_s4 = !sctl_s4_empty;
  wire [SCTL_OP_W-1:0] sctl_op_s4 = sctl_s4_head[SCTL_OP_W-1:0];
  wire [   ROWS_W-1:0] sctl_rows_a_s4 = sctl_s4_head[SCTL_OP_W+:ROWS_W];
  wire [   ROWS_W-1:0] sctl_rows_b_s4 = sctl_s4_head[SCTL_OP_W+ROWS_W+:ROWS_W];

  // S4 ROW SELECT
  // Relocation is not built yet and no transition runs, so every bank takes
  // the current-key row. The pointer compare stays in place for it.
  wire                 sctl_reloc_active = 1'b0;
  wire [    ROW_W-1:0] sctl_reloc_ptr = {ROW_W{1'b0}};
  wire [   ROWS_W-1:0] sctl_rows_cur_s4 = kc_epoch ? sctl_rows_b_s4 : sctl_rows_a_s4;
  wire [   ROWS_W-1:0] sctl_rows_next_s4 = kc_epoch ? sctl_rows_a_s4 : sctl_rows_b_s4;
  reg  [   ROWS_W-1:0] sctl_rows_s4;
  reg  [         15:0] sctl_epoch_s4;

  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      if (sctl_reloc_active && (sctl_rows_cur_s4[ROW_W*b+:ROW_W] < sctl_reloc_ptr)) begin
        sctl_rows_s4[ROW_W*b+:ROW_W] = sctl_rows_next_s4[ROW_W*b+:ROW_W];
        sctl_epoch_s4[b]             = !kc_epoch;
      end else begin
        sctl_rows_s4[ROW_W*b+:ROW_W] = sctl_rows_cur_s4[ROW_W*b+:ROW_W];
        sctl_epoch_s4[b]             = kc_epoch;
      end
    end
  end

  // S4 RAW CHECK
  // The tag read is issued from S5. An op at S7 writes at the end of its S8,
  // the edge on which an op leaving S4 now would read, so S5-S7 is the window.
  reg [SCTL_OP_W-1:0] sctl_op_s5_q;
  reg [SCTL_OP_W-1:0] sctl_op_s6_q;
  reg [SCTL_OP_W-1:0] sctl_op_s7_q;
  reg [   ROWS_W-1:0] sctl_rows_s5_q;
  reg [   ROWS_W-1:0] sctl_rows_s6_q;
  reg [   ROWS_W-1:0] sctl_rows_s7_q;
  reg [   ROWS_W-1:0] sctl_rows_s8_q;
  reg [         15:0] sctl_epoch_s5_q;
  reg [         15:0] sctl_epoch_s6_q;
  reg [         15:0] sctl_epoch_s7_q;
  reg                 sctl_raw_stall;

  always @* begin
    sctl_raw_stall = 1'b0;
    for (b = 0; b < 16; b = b + 1) begin
      if ((sctl_v_s5_q && (sctl_rows_s5_q[ROW_W*b+:ROW_W] == sctl_rows_s4[ROW_W*b+:ROW_W])) ||
          (sctl_v_s6_q && (sctl_rows_s6_q[ROW_W*b+:ROW_W] == sctl_rows_s4[ROW_W*b+:ROW_W])) ||
          (sctl_v_s7_q && (sctl_rows_s7_q[ROW_W*b+:ROW_W] == sctl_rows_s4[ROW_W*b+:ROW_W]))) begin
        sctl_raw_stall = 1'b1;
      end
    end
  end

  assign sctl_s4_go = sctl_v_s4 && !sctl_raw_stall;

  // S5-S7 STAGES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_v_s5_q <= 1'b0;
      sctl_v_s6_q <= 1'b0;
      sctl_v_s7_q <= 1'b0;
    end else begin
      sctl_v_s5_q <= sctl_s4_go;
      sctl_v_s6_q <= sctl_v_s5_q;
      sctl_v_s7_q <= sctl_v_s6_q;
    end
  end

  always @(posedge clk) begin
    sctl_op_s5_q    <= sctl_op_s4;
    sctl_op_s6_q    <= sctl_op_s5_q;
    sctl_op_s7_q    <= sctl_op_s6_q;
    sctl_rows_s5_q  <= sctl_rows_s4;
    sctl_rows_s6_q  <= sctl_rows_s5_q;
    sctl_rows_s7_q  <= sctl_rows_s6_q;
    sctl_rows_s8_q  <= sctl_rows_s7_q;
    sctl_epoch_s5_q <= sctl_epoch_s4;
    sctl_epoch_s6_q <= sctl_epoch_s5_q;
    sctl_epoch_s7_q <= sctl_epoch_s6_q;
  end

  wire [31:0] sctl_tag_s6 = sctl_op_s6_q[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire [3:0] sctl_part_s6 = sctl_op_s6_q[SCTL_OP_REQ_LSB+BSLC_REQ_PART_LSB+:BSLC_PART_W];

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

  // TAG BANKS
  wire [          16*ST_W-1:0] sctl_rdata_s7;
  wire [                 15:0] sctl_tag_we_s8;
  wire [16*BSLC_TE_W_SKEW-1:0] sctl_tag_entry_s8;

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_bank
      wire [ BSLC_TE_W_SKEW-1:0] bank_entry = sctl_tag_entry_s8[BSLC_TE_W_SKEW*g+:BSLC_TE_W_SKEW];
      wire [BSLC_TE_CHECK_W-1:0] bank_check;

      bslc_secded_enc #(
          .DATA_W (BSLC_TE_W_SKEW),
          .CHECK_W(BSLC_TE_CHECK_W)
      ) u_tag_enc (
          .data (bank_entry),
          .check(bank_check)
      );

      // The all-zero word is a valid codeword of an invalid entry.
      wire bank_we = sctl_init_busy_q || sctl_tag_we_s8[g];
      wire [ROW_W-1:0] bank_waddr = sctl_init_busy_q ? sctl_init_row_q :
          sctl_rows_s8_q[ROW_W*g+:ROW_W];
      wire [ST_W-1:0] bank_wdata = sctl_init_busy_q ? {ST_W{1'b0}} : {bank_check, bank_entry};

      bslc_ram_1r1w #(
          .WIDTH(ST_W),
          .DEPTH(ROWS)
      ) u_tag_ram (
          .clk  (clk),
          .we   (bank_we),
          .waddr(bank_waddr),
          .wdata(bank_wdata),
          .re   (sctl_v_s5_q),
          .raddr(sctl_rows_s5_q[ROW_W*g+:ROW_W]),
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
  wire [        1:0] mshr_release_count;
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

  // COMMIT RECORD
  wire [       47:0] sctl_req_s8;
  wire [        4:0] sctl_wslot_s8;
  wire               sctl_wfull_s8;
  wire [        5:0] sctl_ref_s8;
  wire [        1:0] sctl_act_s8;
  wire               sctl_ev_hit_s8;
  wire               sctl_ev_miss_s8;
  wire               sctl_occ_inc_s8;
  wire [        3:0] sctl_occ_inc_part_s8;
  wire [       15:0] sctl_occ_dec_s8;
  wire [       63:0] sctl_occ_dec_part_s8;
  wire               sctl_mshr_alloc_s8;
  wire [        5:0] sctl_mshr_idx_s8;
  wire [        3:0] sctl_mshr_way_s8;
  wire [  ROW_W-1:0] sctl_mshr_row_s8;
  wire               sctl_mshr_install_s8;
  wire               sctl_pass_release_s8;
  wire               sctl_q1_valid_s8;
  wire [       82:0] sctl_q1_s8;
  wire               sctl_q2_valid_s8;
  wire [       82:0] sctl_q2_s8;
  wire               sctl_retry_push_s8;
  wire               sctl_retry_new_s8;
  wire [        4:0] sctl_retry_slot_s8;
  wire [        1:0] sctl_hold_kind_s8;
  wire [        5:0] sctl_hold_idx_s8;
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
  wire               sctl_mshr_ret_s8;
  wire               sctl_wbt_ret_s8;
  wire [        1:0] sctl_dop_ret_s8;
  wire               sctl_retry_ret_s8;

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
      .mshr_pass_release   (sctl_pass_release_s8),
      .mshr_pass_idx_s8    (sctl_ref_s8),
      .sdat_mshr_done      (sdat_mshr_done),
      .sdat_mshr_done_idx  (sdat_mshr_done_idx),
      .sdat_mshr_done_resp (sdat_mshr_done_resp),
      .mshr_pass_req       (mshr_pass_req),
      .mshr_pass_idx       (mshr_pass_idx),
      .mshr_pass_line      (mshr_pass_line),
      .mshr_pass_take      (sctl_take_pass),
      .mshr_cmp_tag_s6     (sctl_tag_s6),
      .mshr_cmp_rows_s6    (sctl_rows_s6_q),
      .mshr_line_match_s7  (mshr_line_match_s7),
      .mshr_loc_match_s7   (mshr_loc_match_s7),
      .mshr_loc_lock_s7    (mshr_loc_lock_s7),
      .mshr_pick_excl_valid(sctl_v_s8),
      .mshr_pick_excl_idx  (sctl_mshr_idx_s8),
      .mshr_free_any       (mshr_free_any),
      .mshr_free_idx       (mshr_free_idx),
      .mshr_valid          (mshr_valid),
      .mshr_gen            (mshr_gen),
      .mshr_release_count  (mshr_release_count)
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
      .wbt_gen       (wbt_gen)
  );

  bslc_sctl_retry #(
      .DEPTH(RETRY_DEPTH),
      .MSHRS(MSHRS),
      .WBTS (WBTS)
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
      .retry_cmp_tag_s6       (sctl_tag_s6),
      .retry_match_s7         (retry_match_s7),
      .retry_match_slot_s7    (retry_match_slot_s7),
      .retry_match_gen_s7     (retry_match_gen_s7),
      .retry_s7_slot          (sctl_op_s7_q[SCTL_OP_REF_LSB+:5]),
      .retry_s7_behind_waiting(retry_behind_waiting_s7),
      .retry_pick_excl_valid  (sctl_v_s8),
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
      .poison_clear     (sctl_poison_clear_s8),
      .poison_clear_vec (sctl_poison_vec_s8),
      .poison_overflow  (sctl_ev_poison_ovf)
  );

  bslc_sctl_prng #(
      .BITS(8)
  ) u_prng (
      .clk      (clk),
      .rst_n    (rst_n),
      .prng_key (kc_epoch ? sctl_key_b_q : sctl_key_a_q),
      .prng_run (blk_init_done),
      .prng_bits(prng_bits)
  );

  // S7 LOOKUP AND S8 RECORD
  bslc_sctl_lookup #(
      .ROW_W(ROW_W),
      .MSHRS(MSHRS),
      .WBTS (WBTS)
  ) u_lookup (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lk_valid_s7            (sctl_v_s7_q),
      .lk_op_s7               (sctl_op_s7_q),
      .lk_rows_s7             (sctl_rows_s7_q),
      .lk_epoch_s7            (sctl_epoch_s7_q),
      .lk_rdata_s7            (sctl_rdata_s7),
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
      .over_cap_s7            (sctl_over_cap_s7_q),
      .prng_bits              (prng_bits),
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
      .sctl_occ_inc_s8        (sctl_occ_inc_s8),
      .sctl_occ_inc_part_s8   (sctl_occ_inc_part_s8),
      .sctl_occ_dec_s8        (sctl_occ_dec_s8),
      .sctl_occ_dec_part_s8   (sctl_occ_dec_part_s8),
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
      .sctl_retry_ret_s8      (sctl_retry_ret_s8)
  );

  // S8 DATA-OP QUEUE
  wire        dopq_out_valid;
  wire [82:0] dopq_out;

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
  assign sctl_dop_kind      = {1'b0, dopq_out[SCTL_Q_KIND_LSB+:3]};
  assign sctl_dop_loc2      = 14'd0;
  assign sctl_dop_trk       = 4'd0;
  assign sctl_dop_loc       = dopq_out[SCTL_Q_LOC_LSB+:14];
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

  // CREDIT COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_mshr_avail_q  <= MSHR_CREDITS;
      sctl_wbt_avail_q   <= WBT_CREDITS;
      sctl_dop_avail_q   <= DOP_CREDITS;
      sctl_retry_avail_q <= RETRY_CREDITS;
    end else begin
      sctl_mshr_avail_q <= sctl_mshr_avail_q - {6'd0, sctl_take_reserve} + {6'd0, sctl_mshr_ret_s8} +
          {5'd0, mshr_release_count};
      sctl_wbt_avail_q <= sctl_wbt_avail_q - {6'd0, sctl_take_reserve} + {6'd0, sctl_wbt_ret_s8} +
          {6'd0, sdat_wbt_credit};
      sctl_dop_avail_q <= sctl_dop_avail_q - {5'd0, sctl_take_reserve, 1'b0} + {5'd0, sctl_dop_ret_s8} +
          {6'd0, sdat_dop_credit};
      sctl_retry_avail_q <= sctl_retry_avail_q - {5'd0, sctl_take_demand} + {5'd0, sctl_retry_ret_s8};
    end
  end

  // OCCUPANCY
  bslc_sctl_occ u_occ (
      .clk         (clk),
      .rst_n       (rst_n),
      .occ_inc     (sctl_occ_inc_s8),
      .occ_inc_part(sctl_occ_inc_part_s8),
      .occ_dec     (sctl_occ_dec_s8),
      .occ_dec_part(sctl_occ_dec_part_s8),
      .occ         (occ)
  );

  // LOST DIRTY DATA
  // A new loss wins over a clear in the same cycle, so no event is missed.
  reg sctl_loss_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sctl_loss_q <= 1'b0;
    end else if (sctl_ev_poison_ovf || (sctl_ecc_valid_s8 && sctl_ecc_uncorr_s8)) begin
      sctl_loss_q <= 1'b1;
    end else if (cfg_loss_clear) begin
      sctl_loss_q <= 1'b0;
    end
  end

  assign sl_loss = sctl_loss_q;

  // RELOCATION STATUS
  // The relocation engine is not present yet, so a transition never ends.
  /* verilator lint_off UNUSEDSIGNAL */
  wire sctl_reloc_unused = kc_trans_active ^ (^cfg_reloc_period) ^ sdat_reloc_done ^
      (^sdat_reloc_done_idx);
  /* verilator lint_on UNUSEDSIGNAL */
  assign sl_reloc_done = 1'b0;
  assign sl_reloc_ptr  = 11'd0;
  assign sl_reloc_busy = 1'b0;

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

  assign sctl_ev_hit_valid      = sctl_ev_hit_s8;
  assign sctl_ev_hit_part       = sctl_req_s8[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  assign sctl_ev_miss_valid     = sctl_ev_miss_s8;
  assign sctl_ev_miss_part      = sctl_req_s8[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  assign sctl_ev_tecc_valid      = sctl_ecc_valid_s8;
  assign sctl_ev_tecc_uncorr     = sctl_ecc_uncorr_s8;
  assign sctl_ev_tecc_array      = BSLC_ARR_TAG;
  assign sctl_ev_tecc_loc        = {{(12 - ROW_W) {1'b0}}, sctl_ecc_bank_s8, sctl_ecc_row_s8};
  assign sctl_ev_tecc_line_valid = sctl_ecc_line_valid_s8;
  assign sctl_ev_tecc_line       = {sctl_ecc_tag_s8, sctl_ecc_la_low};
  assign sctl_ev_tecc_syndrome   = {1'b0, sctl_ecc_syndrome_s8};

endmodule
