// S7 decision of maintenance passes and of the redirty pass of a failed clean.
module bslc_sctl_decide_mnt #(
    parameter SLICE = 0,
    parameter ROW_W = 10
) (
    // S7 op and tag check
    // Only the pass kind, the tag, the row and the bank of the op are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input [     103:0] lk_op_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input [  16*39-1:0] lk_ent,
    input [      15:0] lk_ent_valid,
    input              lk_hit,
    input [      15:0] lk_hit_vec,
    input [       3:0] lk_hit_way,
    input [      38:0] lk_hit_ent,
    input [ROW_W-1:0]  lk_hit_row,

    // registered lock results
    input        line_locked,
    input        wbt_locked,
    input        trk_locked,
    input        dopq_locked,
    input        hit_loc_locked,
    input [15:0] mshr_loc_lock_s7,
    input [15:0] trk_loc_lock_s7,
    input [15:0] stop_vec_s7,

    // operation fields
    input [ 1:0] cur_op,
    input [ 1:0] cur_scope,
    input [ 3:0] cur_part,
    input [33:0] cur_lo,
    input [33:0] cur_hi,

    // decision
    output reg             mn_again,
    output reg [     15:0] mn_we,
    output reg [16*39-1:0] mn_entry,
    output reg             mn_q1_valid,
    output reg [    101:0] mn_q1,
    output reg [     15:0] mn_pend,
    output reg             mn_poison_clear,
    output reg             mn_lock,
    output reg [      3:0] mn_lock_bank,
    output reg [ROW_W-1:0] mn_lock_row,
    output reg [     31:0] mn_lock_tag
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

  // OP FIELDS
  wire [      2:0] mn_sub = lk_op_s7[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire [     31:0] mn_tag = lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire [ROW_W-1:0] mn_row = lk_op_s7[SCTL_OP_ROW_LSB+:ROW_W];
  wire [      3:0] mn_bank = lk_op_s7[SCTL_OP_AUX_LSB+:4];
  wire             mn_clean = (cur_op == SCTL_MNT_CLEAN);
  wire             mn_inval = (cur_op == SCTL_MNT_INVAL);
  wire             mn_drops = !mn_clean;  // the op removes lines

  wire [TE_W-1:0] mn_dirty_bit = {{(TE_W - 1) {1'b0}}, 1'b1} << BSLC_TE_DIRTY_BIT;

  // SCOPE OF EACH ENTRY
  // The line address is the stored tag above two bits folded from the tag
  // and this slice's number. The range ends are compared on the tag and on
  // the two low bits apart, so the fold runs beside the wide compares.
  function [1:0] low_of;
    input [31:0] tag;
    integer k;
    begin
      low_of = SLICE[1:0];
      for (k = 0; k < 16; k = k + 1) begin
        low_of = low_of ^ tag[2*k+:2];
      end
    end
  endfunction

  wire [31:0] mn_lo_tag = cur_lo[33:2];
  wire [31:0] mn_hi_tag = cur_hi[33:2];

  reg [15:0] mn_in_scope;
  reg [15:0] mn_dirty;
  reg [15:0] mn_loc_locked;
  reg [31:0] mn_tag_b;
  reg [ 1:0] mn_low_b;
  reg        mn_above_lo;
  reg        mn_below_hi;
  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      mn_tag_b = lk_ent[TE_W*b+BSLC_TE_TAG_LSB+:BSLC_TAG_W];
      mn_low_b = low_of(mn_tag_b);
      mn_above_lo = (mn_tag_b > mn_lo_tag) || ((mn_tag_b == mn_lo_tag) && (mn_low_b >= cur_lo[1:0]));
      mn_below_hi = (mn_tag_b < mn_hi_tag) || ((mn_tag_b == mn_hi_tag) && (mn_low_b <= cur_hi[1:0]));
      case (cur_scope)
        SCTL_MNT_PART:
        mn_in_scope[b] = lk_ent_valid[b] &&
            (lk_ent[TE_W*b+BSLC_TE_PART_LSB+:BSLC_PART_W] == cur_part);
        SCTL_MNT_ALL: mn_in_scope[b] = lk_ent_valid[b];
        default: mn_in_scope[b] = lk_ent_valid[b] && mn_above_lo && mn_below_hi;
      endcase
      mn_dirty[b] = lk_ent[TE_W*b+BSLC_TE_DIRTY_BIT];
      mn_loc_locked[b] = mshr_loc_lock_s7[b] || trk_loc_lock_s7[b];
    end
  end

  // VICTIM READ OF A WRITEBACK
  function [SCTL_Q_W-1:0] make_wb;
    input [3:0] bank;
    input [ROW_W-1:0] row;
    input [31:0] tag;
    input [3:0] part;
    input keep;
    begin
      make_wb = {SCTL_Q_W{1'b0}};
      make_wb[SCTL_Q_DOP_BIT] = 1'b1;
      make_wb[SCTL_Q_KIND_LSB+:SCTL_Q_KIND_W] = SCTL_DOP_VICTIM_RD;
      make_wb[SCTL_Q_LOC_LSB+:14] = {{(10 - ROW_W) {1'b0}}, bank, row};
      make_wb[SCTL_Q_TAG_LSB+:32] = tag;
      make_wb[SCTL_Q_DIRTY_BIT] = 1'b1;
      make_wb[SCTL_Q_PART_LSB+:4] = part;
      make_wb[SCTL_Q_RESP_LSB+:2] = BSLC_RESP_OKAY;
      make_wb[SCTL_Q_LOCK_BIT] = 1'b1;
      make_wb[SCTL_Q_MNT_BIT] = 1'b1;
      make_wb[SCTL_Q_KEEP_BIT] = keep;
    end
  endfunction

  // Entry step of a walked row.
  wire [TE_W-1:0] mn_step_ent = lk_ent[TE_W*mn_bank+:TE_W];
  wire mn_step_scope = mn_in_scope[mn_bank];
  wire mn_step_dirty = mn_dirty[mn_bank];
  wire mn_step_locked = mn_loc_locked[mn_bank];
  wire [15:0] mn_step_vec = 16'd1 << mn_bank;

  // DECISION
  // Only written banks take mn_entry. A line that stays resident is written
  // with its dirty bit cleared or set, a removed line as an invalid entry.
  always @* begin
    mn_again        = 1'b0;
    mn_we           = 16'd0;
    mn_q1_valid     = 1'b0;
    mn_q1           = {SCTL_Q_W{1'b0}};
    mn_pend         = 16'd0;
    mn_poison_clear = 1'b0;
    mn_lock         = 1'b0;
    mn_lock_bank    = lk_hit_way;
    mn_lock_row     = lk_hit_row;
    mn_lock_tag     = mn_tag;
    for (b = 0; b < 16; b = b + 1) begin
      mn_entry[TE_W*b+:TE_W] = {TE_W{1'b0}};
    end

    case (mn_sub)
      SCTL_PASS_REDIRTY: begin
        // FAILED CLEAN
        // The tracker still locks the line, so no request has touched it.
        if (trk_locked) begin
          mn_again = 1'b1;
        end else if (lk_hit) begin
          mn_we = lk_hit_vec;
          for (b = 0; b < 16; b = b + 1) begin
            mn_entry[TE_W*b+:TE_W] = lk_hit_ent | mn_dirty_bit;
          end
        end
      end

      SCTL_PASS_MNT_LINE: begin
        // ADDRESS WALK
        // A line that is not resident is done at once, except that a removing
        // op waits for a writeback of the line to finish, since a failed one
        // adds it to the poisoned-line table. So demand that keeps taking the
        // lock of a line it does not install never holds the walk. A clean
        // keeps its location out of a row about to be captured, so relocation
        // never moves a line whose clean is in flight.
        if (trk_locked || (lk_hit && (line_locked || wbt_locked || dopq_locked || hit_loc_locked)) ||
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
            for (b = 0; b < 16; b = b + 1) begin
              mn_entry[TE_W*b+:TE_W] = lk_hit_ent & ~mn_dirty_bit;
            end
          end
          if (lk_hit && !mn_inval && lk_hit_ent[BSLC_TE_DIRTY_BIT]) begin
            mn_q1_valid = 1'b1;
            mn_q1       = make_wb(lk_hit_way, lk_hit_row, mn_tag,
                                lk_hit_ent[BSLC_TE_PART_LSB+:BSLC_PART_W], mn_clean);
            mn_lock     = mn_clean;
          end
        end
      end

      SCTL_PASS_MNT_ROW: begin
        // ROW OF THE ARRAY WALK
        // Entries without a writeback are settled here. Dirty entries that
        // need a tracker, and entries whose location is locked, are left to
        // an entry step each.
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
        // The entry is built before the scope test, which only gates the
        // write enable, so the range compares stay off the entry path.
        if (mn_clean) begin
          mn_entry[TE_W*mn_bank+:TE_W] = mn_step_ent & ~mn_dirty_bit;
        end
        if (mn_step_scope && mn_step_locked) begin
          mn_again = 1'b1;
        end else if (mn_step_scope && (mn_drops || mn_step_dirty)) begin
          mn_we = mn_step_vec;
          if (!mn_inval && mn_step_dirty) begin
            mn_q1_valid = 1'b1;
            mn_q1       = make_wb(mn_bank, mn_row, mn_step_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W],
                                mn_step_ent[BSLC_TE_PART_LSB+:BSLC_PART_W], mn_clean);
            mn_lock     = mn_clean;
          end
        end
      end

      default: begin
      end
    endcase
  end

endmodule
