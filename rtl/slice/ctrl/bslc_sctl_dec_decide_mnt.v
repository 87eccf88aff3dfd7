// Decoupled S7 decision and S8 result of maintenance passes and of the redirty pass of a failed clean.
module bslc_sctl_dec_decide_mnt #(
    parameter SLICE = 0,
    parameter ROW_W = 10
) (
    input clk,
    input rst_n,

    // S7 op and tag check
    input                lk_valid_s7,
    // Only the pass kind, the tag, the row and the bank of the op are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input [       103:0] lk_op_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input [   24*53-1:0] lk_ent,
    input                lk_hit,
    input [        23:0] lk_hit_vec,
    input [        52:0] lk_hit_ent,
    input [24*ROW_W-1:0] lk_bank_rows,
    input                lk_tag_err,

    // registered lock results
    input        line_locked,
    input        wbt_locked,
    input        trk_locked,
    input        dopq_locked,
    input        hit_loc_locked,
    input [23:0] mshr_loc_lock_s7,
    input [23:0] trk_loc_lock_s7,
    input [23:0] dent_held_s7,
    input [23:0] stop_vec_s7,

    // operation fields
    input [ 1:0] cur_op,
    input [ 1:0] cur_scope,
    input [ 3:0] cur_part,
    input [33:0] cur_lo,
    input [33:0] cur_hi,

    // S7 decision
    output reg             mn_again,
    output reg [     23:0] mn_we,
    output reg [24*53-1:0] mn_entry,
    output reg             mn_q1_valid,
    output reg [    101:0] mn_q1,
    output reg             mn_poison_clear,

    // S8 results
    output                 sctl_mnt_res_valid_s8,
    output                 sctl_mnt_res_again_s8,
    output reg [      2:0] sctl_mnt_res_kind_s8,
    output reg [      4:0] sctl_mnt_res_bank_s8,
    output reg [     23:0] sctl_mnt_res_pend_s8,
    output                 sctl_mnt_res_wb_s8,
    output                 sctl_mnt_res_lock_s8,
    output reg [      4:0] sctl_mnt_lock_bank_s8,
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

  localparam BANKS = SCTL_DEC_BANKS;
  localparam TE_W = BSLC_TE_W_DEC;
  localparam FPTR_W = BSLC_DATA_IDX_W;

  integer b;

  // OP FIELDS
  wire [1:0] mn_src = lk_op_s7[SCTL_OP_SRC_LSB+:2];
  wire [2:0] mn_sub = lk_op_s7[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire [31:0] mn_tag = lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire [ROW_W-1:0] mn_row = lk_op_s7[SCTL_OP_ROW_LSB+:ROW_W];
  wire [4:0] mn_bank = lk_op_s7[SCTL_OP_AUX_LSB+:SCTL_DEC_BANK_W];
  wire mn_pass = (mn_src == SCTL_SRC_PASS);
  wire mn_redirty = mn_pass && (mn_sub == SCTL_PASS_REDIRTY);
  wire             mn_mnt = mn_pass && ((mn_sub == SCTL_PASS_MNT_LINE) ||
      (mn_sub == SCTL_PASS_MNT_ROW) || (mn_sub == SCTL_PASS_MNT_ENTRY));
  wire mn_clean = (cur_op == SCTL_MNT_CLEAN);
  wire mn_inval = (cur_op == SCTL_MNT_INVAL);
  wire mn_drops = !mn_clean;  // the op removes lines

  wire [TE_W-1:0] mn_dirty_bit = {{(TE_W - 1) {1'b0}}, 1'b1} << BSLC_TE_DIRTY_BIT;

  // SCOPE OF EACH ENTRY
  // The line address is rebuilt from the stored tag and this slice's number.
  function [33:0] line_of;
    input [31:0] tag;
    reg [1:0] low;
    integer k;
    begin
      low = SLICE[1:0];
      for (k = 0; k < 16; k = k + 1) begin
        low = low ^ tag[2*k+:2];
      end
      line_of = {tag, low};
    end
  endfunction

  // An entry whose data entry an evict pass is about to take counts as
  // locked, so the walk never writes back a line that the pass may also
  // find dirty.
  reg [BANKS-1:0] mn_valid;
  reg [BANKS-1:0] mn_in_scope;
  reg [BANKS-1:0] mn_dirty;
  reg [BANKS-1:0] mn_loc_locked;
  reg [     33:0] mn_line;
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      mn_valid[b] = lk_ent[TE_W*b+BSLC_TE_VALID_BIT];
      mn_line = line_of(lk_ent[TE_W*b+BSLC_TE_TAG_LSB+:BSLC_TAG_W]);
      case (cur_scope)
        SCTL_MNT_PART:
        mn_in_scope[b] = mn_valid[b] && (lk_ent[TE_W*b+BSLC_TE_PART_LSB+:BSLC_PART_W] == cur_part);
        SCTL_MNT_ALL: mn_in_scope[b] = mn_valid[b];
        default: mn_in_scope[b] = mn_valid[b] && (mn_line >= cur_lo) && (mn_line <= cur_hi);
      endcase
      mn_dirty[b] = lk_ent[TE_W*b+BSLC_TE_DIRTY_BIT];
      mn_loc_locked[b] = mshr_loc_lock_s7[b] || trk_loc_lock_s7[b] ||
          (mn_valid[b] && dent_held_s7[b]);
    end
  end

  // HIT LOCATION
  reg [      4:0] mn_hit_bank;
  reg [ROW_W-1:0] mn_hit_row;
  always @* begin
    mn_hit_bank = 5'd0;
    mn_hit_row  = {ROW_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      mn_hit_bank = mn_hit_bank | ({5{lk_hit_vec[b]}} & b[4:0]);
      mn_hit_row  = mn_hit_row | ({ROW_W{lk_hit_vec[b]}} & lk_bank_rows[ROW_W*b+:ROW_W]);
    end
  end

  wire mn_hit_held = |(lk_hit_vec & dent_held_s7);

  // VICTIM READ OF A WRITEBACK
  // The data op reads the line at its data entry.
  function [SCTL_Q_W-1:0] make_wb;
    input [FPTR_W-1:0] fptr;
    input [31:0] tag;
    input [3:0] part;
    input keep;
    begin
      make_wb = {SCTL_Q_W{1'b0}};
      make_wb[SCTL_Q_DOP_BIT] = 1'b1;
      make_wb[SCTL_Q_KIND_LSB+:SCTL_Q_KIND_W] = SCTL_DOP_VICTIM_RD;
      make_wb[SCTL_Q_LOC_LSB+:14] = fptr;
      make_wb[SCTL_Q_TAG_LSB+:32] = tag;
      make_wb[SCTL_Q_DIRTY_BIT] = 1'b1;
      make_wb[SCTL_Q_PART_LSB+:4] = part;
      make_wb[SCTL_Q_RESP_LSB+:2] = BSLC_RESP_OKAY;
      make_wb[SCTL_Q_LOCK_BIT] = 1'b1;
      make_wb[SCTL_Q_MNT_BIT] = 1'b1;
      make_wb[SCTL_Q_KEEP_BIT] = keep;
    end
  endfunction

  // Entry step of a walked row. Its fields are picked with the one-hot bank,
  // so no select runs past the 24 banks.
  wire [BANKS-1:0] mn_step_vec = {{(BANKS - 1) {1'b0}}, 1'b1} << mn_bank;
  wire mn_step_scope = |(mn_step_vec & mn_in_scope);
  wire mn_step_dirty = |(mn_step_vec & mn_dirty);
  wire mn_step_locked = |(mn_step_vec & mn_loc_locked);
  reg [TE_W-1:0] mn_step_ent;
  always @* begin
    mn_step_ent = {TE_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      mn_step_ent = mn_step_ent | ({TE_W{mn_step_vec[b]}} & lk_ent[TE_W*b+:TE_W]);
    end
  end

  // DECISION
  // Only written banks take mn_entry. A line that stays resident is written
  // with its dirty bit cleared or set, a removed line as an invalid entry,
  // whose data entry keeps its stale reverse pointer until it is drawn.
  reg             mn_lock;
  reg [BANKS-1:0] mn_pend;
  reg [      4:0] mn_lock_bank;
  reg [ROW_W-1:0] mn_lock_row;
  reg [     31:0] mn_lock_tag;

  always @* begin
    mn_again        = 1'b0;
    mn_we           = {BANKS{1'b0}};
    mn_q1_valid     = 1'b0;
    mn_q1           = {SCTL_Q_W{1'b0}};
    mn_pend         = {BANKS{1'b0}};
    mn_poison_clear = 1'b0;
    mn_lock         = 1'b0;
    mn_lock_bank    = mn_hit_bank;
    mn_lock_row     = mn_hit_row;
    mn_lock_tag     = mn_tag;
    for (b = 0; b < BANKS; b = b + 1) begin
      mn_entry[TE_W*b+:TE_W] = {TE_W{1'b0}};
    end

    case (mn_sub)
      SCTL_PASS_REDIRTY: begin
        // FAILED CLEAN
        // The tracker still locks the line, and the clean lock has kept its
        // location and data entry, so the line is where the clean found it.
        if (trk_locked) begin
          mn_again = 1'b1;
        end else if (lk_hit) begin
          mn_we = lk_hit_vec;
          for (b = 0; b < BANKS; b = b + 1) begin
            mn_entry[TE_W*b+:TE_W] = lk_hit_ent | mn_dirty_bit;
          end
        end
      end

      SCTL_PASS_MNT_LINE: begin
        // ADDRESS WALK
        if (trk_locked || (lk_hit && (line_locked || wbt_locked || dopq_locked ||
                                      hit_loc_locked || mn_hit_held)) ||
            (!lk_hit && mn_drops && (wbt_locked || dopq_locked))) begin
          mn_again = 1'b1;
        end else if (lk_hit && mn_clean && lk_hit_ent[BSLC_TE_DIRTY_BIT] &&
                     |(lk_hit_vec & stop_vec_s7)) begin
          mn_again = 1'b1;
        end else begin
          mn_poison_clear = mn_drops;
          if (lk_hit && (mn_drops || lk_hit_ent[BSLC_TE_DIRTY_BIT])) begin
            mn_we = lk_hit_vec;
          end
          if (lk_hit && mn_clean) begin
            for (b = 0; b < BANKS; b = b + 1) begin
              mn_entry[TE_W*b+:TE_W] = lk_hit_ent & ~mn_dirty_bit;
            end
          end
          if (lk_hit && !mn_inval && lk_hit_ent[BSLC_TE_DIRTY_BIT]) begin
            mn_q1_valid = 1'b1;
            mn_q1 = make_wb(
              lk_hit_ent[BSLC_TE_FPTR_LSB+:FPTR_W],
              mn_tag,
              lk_hit_ent[BSLC_TE_PART_LSB+:BSLC_PART_W],
              mn_clean
            );
            mn_lock = mn_clean;
          end
        end
      end

      SCTL_PASS_MNT_ROW: begin
        // ROW OF THE ARRAY WALK
        // Row r of all 24 banks is read. Dirty entries that need a tracker,
        // and entries whose location or data entry is locked, are left to an
        // entry step each.
        case (cur_op)
          SCTL_MNT_CLEAN: begin
            mn_pend = mn_in_scope & mn_dirty;
          end
          SCTL_MNT_CLEAN_INV: begin
            mn_we   = mn_in_scope & ~mn_dirty & ~mn_loc_locked;
            mn_pend = mn_in_scope & (mn_dirty | mn_loc_locked);
          end
          default: begin
            mn_we   = mn_in_scope & ~mn_loc_locked;
            mn_pend = mn_in_scope & mn_loc_locked;
          end
        endcase
      end

      SCTL_PASS_MNT_ENTRY: begin
        // ENTRY STEP
        mn_lock_bank = mn_bank;
        mn_lock_row  = mn_row;
        mn_lock_tag  = mn_step_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W];
        if (mn_step_scope && mn_step_locked) begin
          mn_again = 1'b1;
        end else if (mn_step_scope && (mn_drops || mn_step_dirty)) begin
          mn_we = mn_step_vec;
          if (mn_clean) begin
            for (b = 0; b < BANKS; b = b + 1) begin
              mn_entry[TE_W*b+:TE_W] = mn_step_ent & ~mn_dirty_bit;
            end
          end
          if (!mn_inval && mn_step_dirty) begin
            mn_q1_valid = 1'b1;
            mn_q1 = make_wb(
              mn_step_ent[BSLC_TE_FPTR_LSB+:FPTR_W],
              mn_step_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W],
              mn_step_ent[BSLC_TE_PART_LSB+:BSLC_PART_W],
              mn_clean
            );
            mn_lock = mn_clean;
          end
        end
      end

      default: begin
      end
    endcase
  end

  // S8 RESULT
  // An op that saw a tag error replays, as every op does, and goes again
  // from its source.
  reg dc_mnt_q;
  reg dc_redirty_q;
  reg dc_replay_q;
  reg dc_retry_q;
  reg dc_wb_q;
  reg dc_lock_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_mnt_q     <= 1'b0;
      dc_redirty_q <= 1'b0;
      dc_replay_q  <= 1'b0;
      dc_retry_q   <= 1'b0;
      dc_wb_q      <= 1'b0;
      dc_lock_q    <= 1'b0;
    end else begin
      dc_mnt_q     <= lk_valid_s7 && mn_mnt;
      dc_redirty_q <= lk_valid_s7 && mn_redirty;
      dc_replay_q  <= lk_valid_s7 && lk_tag_err;
      dc_retry_q   <= mn_again;
      dc_wb_q      <= lk_valid_s7 && mn_mnt && !mn_again && mn_q1_valid;
      dc_lock_q    <= lk_valid_s7 && mn_mnt && !mn_again && mn_lock;
    end
  end

  always @(posedge clk) begin
    sctl_mnt_res_kind_s8  <= mn_sub;
    sctl_mnt_res_bank_s8  <= mn_bank;
    sctl_mnt_res_pend_s8  <= mn_pend;
    sctl_mnt_lock_bank_s8 <= mn_lock_bank;
    sctl_mnt_lock_row_s8  <= mn_lock_row;
    sctl_mnt_lock_tag_s8  <= mn_lock_tag;
  end

  wire dc_keep = !dc_replay_q;

  assign sctl_mnt_res_valid_s8 = dc_mnt_q;
  assign sctl_mnt_res_again_s8 = dc_replay_q || dc_retry_q;
  assign sctl_mnt_res_wb_s8    = dc_keep && dc_wb_q;
  assign sctl_mnt_res_lock_s8  = dc_keep && dc_lock_q;
  assign sctl_wbt_release_s8   = dc_keep && dc_redirty_q && !dc_retry_q;
  assign sctl_wbt_again_s8     = dc_redirty_q && (dc_replay_q || dc_retry_q);

endmodule
