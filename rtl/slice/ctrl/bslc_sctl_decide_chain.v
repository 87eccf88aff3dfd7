// S7 decision chain of the skewed slice control and the entries it writes.
module bslc_sctl_decide_chain #(
    parameter ROW_W = 10,
    parameter MSHRS = 64,
    parameter WBTS  = 64
) (
    // S7 op
    input [       103:0] lk_op_s7,
    input [         8:0] lk_kind_s7,  // registered kind flags, SCTL_KIND_*
    input [16*ROW_W-1:0] lk_rows_s7,
    input [        15:0] lk_epoch_s7,
    input                kc_epoch,
    input                loss,

    // tag check
    input [  16*39-1:0] lk_ent,
    input [       15:0] lk_ent_valid,
    input               lk_hit,
    input [       15:0] lk_hit_vec,
    input [        3:0] lk_hit_way,
    input [       38:0] lk_hit_ent,
    input [ ROW_W-1:0]  lk_hit_row,
    input               lk_has_victim,
    input               lk_any_unlocked,
    input [        3:0] lk_vic_way,
    input [       15:0] lk_vic_vec,
    input [       15:0] lk_move_bank,
    // The victim's valid, dirty and epoch bits arrive apart.
    /* verilator lint_off UNUSEDSIGNAL */
    input [       38:0] lk_vic_ent,
    /* verilator lint_on UNUSEDSIGNAL */
    input [ ROW_W-1:0]  lk_vic_row,

    // holders and locks
    input [ 5:0] lk_line_holder,
    input [ 5:0] lk_loc_holder,
    input [ 5:0] lk_wbt_holder,
    input [ 3:0] lk_trk_line_holder,
    input [ 3:0] lk_trk_loc_holder,
    input        lk_line_locked,
    input        lk_wbt_locked,
    input        lk_trk_locked,
    input        lk_hit_loc_locked,
    input        lk_poisoned,
    input [15:0] mshr_loc_lock_s7,
    input [15:0] trk_loc_match_s7,
    input        dopq_lock_s7,
    input        retry_match_s7,
    input [ 4:0] retry_match_slot_s7,
    input [ 1:0] retry_match_gen_s7,
    input        retry_behind_waiting_s7,
    input [MSHRS*2-1:0] mshr_gen,
    input [ 5:0] mshr_free_idx,
    input [ WBTS*2-1:0] wbt_gen,
    input [31:0] trk_gen,
    input [15:0] trk_dirty,
    input [ROW_W-1:0] cap_row,
    input [10:0] stop_row_s7,

    // maintenance and redirty decision
    input [      15:0] mn_we,
    input [ 16*39-1:0] mn_entry,
    input              mn_q1_valid,
    input [     101:0] mn_q1,
    input              mn_poison_clear,

    // decision
    output reg             lk_act_retry,
    output reg             lk_act_squash,
    output reg [      2:0] lk_hold_kind,
    output reg [     10:0] lk_hold_idx,
    output reg [      1:0] lk_hold_gen,
    output reg             lk_ev_hit,
    output reg             lk_ev_miss,
    output reg             lk_mshr_alloc,
    output reg             lk_mshr_install,
    output reg             lk_q1_valid,
    output reg [    101:0] lk_q1,
    output reg             lk_q2_valid,
    output reg [    101:0] lk_q2,
    output reg             lk_poison_clear,
    output reg             lk_swap_wr,
    output reg             lk_vic_use,  // the op writes the drawn victim
    output     [     15:0] lk_op_we_all,
    output     [    101:0] lk_q1_rec,
    output     [    101:0] lk_q2_rec,
    output     [     15:0] lk_cap_vec,
    output reg [16*39-1:0] lk_bank_entry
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
  wire [47:0] lk_req = lk_op_s7[SCTL_OP_REQ_LSB+:BSLC_REQ_W];
  wire [ 4:0] lk_wslot = lk_op_s7[SCTL_OP_WSLOT_LSB+:5];
  wire        lk_wfull = lk_op_s7[SCTL_OP_WFULL_BIT];
  wire [ 3:0] lk_trk = lk_op_s7[SCTL_OP_REF_LSB+:4];
  wire        lk_write = lk_kind_s7[SCTL_KIND_WRITE];
  wire        lk_alloc = lk_req[BSLC_REQ_ALLOC_BIT];
  wire [ 3:0] lk_part = lk_req[BSLC_REQ_PART_LSB+:BSLC_PART_W];
  wire [ 1:0] lk_port = lk_req[BSLC_REQ_PORT_LSB+:BSLC_PORT_W];
  wire [ 6:0] lk_token = lk_req[BSLC_REQ_TOKEN_LSB+:BSLC_TOKEN_W];
  wire [31:0] lk_tag = lk_req[BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire        lk_pass = lk_kind_s7[SCTL_KIND_PASS];
  wire        lk_inval = lk_kind_s7[SCTL_KIND_INVAL];
  wire        lk_capture = lk_kind_s7[SCTL_KIND_CAPTURE];
  wire        lk_move = lk_kind_s7[SCTL_KIND_MOVE];
  wire        lk_demand = lk_kind_s7[SCTL_KIND_DEMAND];
  wire        lk_replay = lk_kind_s7[SCTL_KIND_REPLAY];

  // While lost dirty data is flagged, a miss other than a full-line write
  // answers with an error, because memory may hold a stale copy of the line.
  wire lk_err_miss = !(lk_write && lk_wfull) && (lk_poisoned || (loss && !lk_hit));

  // The S7 hit must be unique, and a move never finds its line elsewhere.
  // Capture takes every valid entry of the current key in the row.
  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_cap
      assign lk_cap_vec[g] = lk_ent_valid[g] && (lk_ent[TE_W*g+BSLC_TE_EPOCH_BIT] == kc_epoch);
    end
  endgenerate

  // ENTRY BUILDERS
  function [TE_W-1:0] make_entry;
    input valid;
    input dirty;
    input epoch;
    input [3:0] part;
    input [31:0] tag;
    begin
      make_entry = {valid, dirty, epoch, part, tag};
    end
  endfunction

  function [13:0] make_loc;
    input [3:0] way;
    input [ROW_W-1:0] row;
    begin
      make_loc = {{(10 - ROW_W) {1'b0}}, way, row};
    end
  endfunction

  function [SCTL_Q_W-1:0] make_q;
    input dop;
    input [3:0] kind;
    input [13:0] loc;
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

  wire [13:0] lk_hit_loc = make_loc(lk_hit_way, lk_hit_row);
  wire [13:0] lk_vic_loc = make_loc(lk_vic_way, lk_vic_row);
  wire [13:0] lk_src_loc = make_loc(lk_trk, lk_rows_s7[ROW_W*lk_trk+:ROW_W]);
  wire [13:0] lk_swap_loc = make_loc(lk_trk_line_holder, cap_row);
  wire [TE_W-1:0] lk_dirty_bit = {{(TE_W - 1) {1'b0}}, 1'b1} << BSLC_TE_DIRTY_BIT;

  // DECISION
  reg [                15:0] lk_op_we;
  reg                        lk_q2_vic_loc;
  reg                        lk_q2_vic_loc2;

  always @* begin
    lk_act_retry    = 1'b0;
    lk_act_squash   = 1'b0;
    lk_hold_kind    = SCTL_HOLD_NONE;
    lk_hold_idx     = {SCTL_HOLD_IDX_W{1'b0}};
    lk_hold_gen     = 2'd0;
    lk_ev_hit       = 1'b0;
    lk_ev_miss      = 1'b0;
    lk_op_we        = 16'd0;
    lk_mshr_alloc   = 1'b0;
    lk_mshr_install = 1'b0;
    lk_q1_valid     = 1'b0;
    lk_q1           = {SCTL_Q_W{1'b0}};
    lk_q2_valid     = 1'b0;
    lk_q2           = {SCTL_Q_W{1'b0}};
    lk_poison_clear = 1'b0;
    lk_swap_wr      = 1'b0;
    lk_vic_use      = 1'b0;
    lk_q2_vic_loc   = 1'b0;
    lk_q2_vic_loc2  = 1'b0;

    if (lk_inval) begin
      // FAILED-FILL INVALIDATE
      if (lk_hit) begin
        lk_op_we = lk_hit_vec;
      end
    end else if (lk_pass) begin
      // MAINTENANCE AND REDIRTY
      // A pass that must go again is returned to its source, never to the
      // retry structure. Its retry flag is joined after the chain.
      lk_op_we        = mn_we;
      lk_q1_valid     = mn_q1_valid;
      lk_q1           = mn_q1;
      lk_poison_clear = mn_poison_clear;
    end else if (lk_capture) begin
      // ROW CAPTURE
      // Trackers are taken at S8 and nothing is written but ECC repairs.
    end else if (lk_move) begin
      // DESTINATION PASS
      // The destination is written and the source cleared in one commit, and
      // the data side is told to read the source into the swap entry. A
      // pass without a candidate is sent again later by its tracker.
      if (lk_has_victim) begin
        lk_op_we = lk_move_bank;
        lk_vic_use = 1'b1;
        lk_q2_valid = 1'b1;
        lk_q2 = make_q(1'b1, SCTL_DOP_SWAP_RD, lk_src_loc, 6'd0, lk_tag, trk_dirty[lk_trk],
                       lk_part, Q_PLAIN);
        lk_q2[SCTL_Q_TRK_LSB+:4] = lk_trk;
        lk_q2_vic_loc2 = 1'b1;
      end
    end else if (lk_replay && retry_behind_waiting_s7) begin
      lk_act_squash = 1'b1;
    end else if (lk_demand && retry_match_s7) begin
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
      // The write merges at the source location ahead of the source read and
      // is acknowledged by the data side, so it never waits for the move. It
      // carries the line's dirty state, so a clean line is refetched.
      lk_ev_hit   = 1'b1;
      lk_swap_wr  = 1'b1;
      lk_q2_valid = 1'b1;
      lk_q2 = make_q(1'b1, SCTL_DOP_SWAP_WR, lk_swap_loc, 6'd0, lk_tag,
                     trk_dirty[lk_trk_line_holder], lk_part, Q_PLAIN);
      lk_q2[SCTL_Q_TRK_LSB+:4] = lk_trk_line_holder;
      lk_q2[SCTL_Q_WRITE_BIT] = 1'b1;
    end else if (lk_trk_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_kind = SCTL_HOLD_TRK_LINE;
      lk_hold_idx  = {7'd0, lk_trk_line_holder};
      lk_hold_gen  = trk_gen[2*lk_trk_line_holder+:2];
    end else if ((lk_hit && lk_hit_loc_locked) || (!lk_hit && lk_alloc && !lk_has_victim &&
                                                    !lk_err_miss)) begin
      lk_act_retry = 1'b1;
      if (lk_hit || (mshr_loc_lock_s7 != 16'd0)) begin
        lk_hold_kind = SCTL_HOLD_MSHR;
        lk_hold_idx  = {5'd0, lk_loc_holder};
        lk_hold_gen  = mshr_gen[2*lk_loc_holder+:2];
      end else if (trk_loc_match_s7 != 16'd0) begin
        lk_hold_kind = SCTL_HOLD_TRK_FREE;
        lk_hold_idx  = {7'd0, lk_trk_loc_holder};
        lk_hold_gen  = trk_gen[2*lk_trk_loc_holder+:2];
      end else if (lk_any_unlocked) begin
        lk_hold_kind = SCTL_HOLD_ROW;
        lk_hold_idx  = stop_row_s7;
      end
    end else if (lk_err_miss) begin
      // POISONED LINE OR LOST DATA
      lk_ev_miss = 1'b1;
      lk_q2_valid = 1'b1;
      lk_q2 = make_q(1'b1, SCTL_DOP_RD_ERR, 14'd0, 6'd0, lk_tag, 1'b0, lk_part, Q_PLAIN);
      lk_q2[SCTL_Q_RESP_LSB+:2] = BSLC_RESP_SLVERR;
      lk_q2[SCTL_Q_WRITE_BIT] = lk_write;
    end else if (lk_hit) begin
      // HIT
      lk_ev_hit       = 1'b1;
      lk_q2_valid     = 1'b1;
      lk_poison_clear = lk_poisoned;
      if (lk_write) begin
        lk_op_we = lk_hit_vec;
        lk_q2 = make_q(1'b1, lk_wfull ? SCTL_DOP_WR_FULL : SCTL_DOP_WR_MERGE, lk_hit_loc, 6'd0,
                       lk_tag, lk_hit_ent[BSLC_TE_DIRTY_BIT], lk_part, Q_PLAIN);
      end else begin
        lk_q2 = make_q(1'b1, SCTL_DOP_RD_HIT, lk_hit_loc, 6'd0, lk_tag,
                       lk_hit_ent[BSLC_TE_DIRTY_BIT], lk_part, Q_PLAIN);
      end
    end else if (lk_alloc) begin
      // ALLOCATING MISS
      lk_ev_miss = 1'b1;
      lk_poison_clear = lk_poisoned;
      lk_vic_use = 1'b1;
      lk_q2_valid = 1'b1;
      lk_q2_vic_loc = 1'b1;
      if (!lk_write) begin
        lk_mshr_alloc = 1'b1;
        lk_mshr_install = 1'b1;
        lk_q2 = make_q(1'b0, SCTL_DOP_RD_HIT, 14'd0, mshr_free_idx, lk_tag, 1'b0, lk_part,
                       Q_READ_FILL);
      end else if (!lk_wfull) begin
        lk_mshr_alloc = 1'b1;
        lk_mshr_install = 1'b1;
        lk_q2 = make_q(1'b1, SCTL_DOP_MSHR_LOAD, 14'd0, mshr_free_idx, lk_tag, 1'b0, lk_part,
                       Q_MERGE_FILL);
      end else begin
        // A full-line write miss needs no MSHR. Its victim read is queued ahead
        // of it and the data ops for one location run in commit order.
        lk_q2 = make_q(1'b1, SCTL_DOP_WR_FULL, 14'd0, 6'd0, lk_tag, 1'b0, lk_part, Q_PLAIN);
      end
    end else begin
      // NON-ALLOCATING MISS
      lk_ev_miss      = 1'b1;
      lk_q2_valid     = 1'b1;
      lk_poison_clear = lk_poisoned;
      if (!lk_write) begin
        lk_mshr_alloc = 1'b1;
        lk_q2 = make_q(1'b0, SCTL_DOP_RD_HIT, 14'd0, mshr_free_idx, lk_tag, 1'b0, lk_part,
                       Q_READ_AROUND);
      end else begin
        lk_q2 = make_q(1'b1, SCTL_DOP_WR_AROUND, 14'd0, 6'd0, lk_tag, 1'b0, lk_part, Q_LOCK);
      end
    end
  end

  // VICTIM MERGE
  // The drawn victim arrives last, so its write enable, its victim read and
  // its location in the main op join the decision here. Whether a victim
  // read is queued, which needs the victim's dirty bit, is settled at S8.
  wire [SCTL_Q_W-1:0] lk_vic_loc_q = {{(SCTL_Q_W - 14) {1'b0}}, lk_vic_loc};
  wire [SCTL_Q_W-1:0] lk_vic_q1 = make_q(1'b1, SCTL_DOP_VICTIM_RD, lk_vic_loc, 6'd0,
                                         lk_vic_ent[BSLC_TE_TAG_LSB+:BSLC_TAG_W], 1'b1,
                                         lk_vic_ent[BSLC_TE_PART_LSB+:BSLC_PART_W], Q_LOCK);
  wire [SCTL_Q_W-1:0] lk_q1_all = lk_vic_use ? lk_vic_q1 : lk_q1;
  wire [SCTL_Q_W-1:0] lk_q2_all = lk_q2 |
      ({SCTL_Q_W{lk_q2_vic_loc}} & (lk_vic_loc_q << SCTL_Q_LOC_LSB)) |
      ({SCTL_Q_W{lk_q2_vic_loc2}} & (lk_vic_loc_q << SCTL_Q_LOC2_LSB));
  assign lk_op_we_all = lk_op_we | (lk_vic_use ? lk_vic_vec : 16'd0);
  assign lk_q1_rec = lk_q1_all | lk_q_base;
  assign lk_q2_rec = lk_q2_all | lk_q_base;

  // BANK ENTRIES
  // Each bank gets the entry the op would write there, worked out without
  // the victim draw, so only the write enables wait for the draw. Banks that
  // are not written keep the stored entry, which a row capture takes.
  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      if (lk_pass && !lk_inval) begin
        lk_bank_entry[TE_W*b+:TE_W] = mn_entry[TE_W*b+:TE_W];
      end else if (lk_inval || (lk_move && lk_move_bank[b])) begin
        lk_bank_entry[TE_W*b+:TE_W] = {TE_W{1'b0}};
      end else if (lk_move) begin
        lk_bank_entry[TE_W*b+:TE_W] =
            make_entry(1'b1, trk_dirty[lk_trk], lk_epoch_s7[b], lk_part, lk_tag);
      end else if (lk_capture) begin
        // A capture carries tag 0, so it can match line 0 and must not take
        // the hit path.
        lk_bank_entry[TE_W*b+:TE_W] = lk_ent[TE_W*b+:TE_W];
      end else if (lk_hit) begin
        lk_bank_entry[TE_W*b+:TE_W] = lk_ent[TE_W*b+:TE_W] | lk_dirty_bit;
      end else begin
        lk_bank_entry[TE_W*b+:TE_W] = make_entry(1'b1, lk_write, lk_epoch_s7[b], lk_part, lk_tag);
      end
    end
  end

endmodule
