// S7 decision chain of the decoupled slice control and the entries it writes.
module bslc_sctl_dec_decide_chain #(
    parameter ROW_W  = 10,
    parameter DENT_W = 14
) (
    // S7 op fields
    input [ 1:0] lk_src,
    input [ 4:0] lk_wslot,
    input        lk_wfull,
    input [ 5:0] lk_ref,
    input [13:0] lk_op_dent,
    input [14:0] lk_aux,
    input        lk_write,
    input        lk_alloc,
    input [ 3:0] lk_part,
    input [ 1:0] lk_port,
    input [ 6:0] lk_token,
    input [31:0] lk_tag,
    input        lk_pass,
    input        lk_inval,
    input        lk_evict,
    input        lk_capture,
    input        lk_move,
    input [ 4:0] lk_trk,
    input [23:0] lk_trk_vec,
    input [ 1:0] lk_epoch_s7,
    input        loss,

    // tag check
    input [24*53-1:0] lk_ent,
    input             lk_hit,
    input [     52:0] lk_hit_ent,
    input             lk_fill_any,
    input             lk_use_own,
    input             lk_vic_any,
    input             lk_vic_held,
    input             lk_any_unlocked,
    // The valid, dirty and epoch bits of the picked entry arrive apart.
    /* verilator lint_off UNUSEDSIGNAL */
    input [     52:0] lk_pick_ent,
    /* verilator lint_on UNUSEDSIGNAL */
    input             lk_rp_double,
    input [     23:0] lk_owner_vec,
    input             lk_owner_dirty,
    input             lk_own_ok,
    input [     38:0] lk_own_fields,
    input [     23:0] lk_cap_vec,

    // holders and locks
    input [4:0] lk_trk_line_holder,
    input       lk_line_locked,
    input       lk_wbt_locked,
    input       lk_trk_locked,
    input       lk_hit_mshr_locked,
    input       lk_hit_trk_locked,
    input       lk_poisoned,
    input [23:0] mshr_loc_lock_s7,
    input [23:0] mnt_loc_lock_s7,
    input [23:0] trk_loc_match_s7,
    input [23:0] dent_held_s7,
    input        dopq_lock_s7,
    input        retry_match_s7,
    input        retry_behind_waiting_s7,
    input [        5:0] mshr_free_idx,
    input [       23:0] trk_dirty,
    input [24*DENT_W-1:0] trk_dent,

    // data-entry draw
    input              draw_valid_s7,
    input [DENT_W-1:0] draw_dent_s7,
    input              draw_seq_s7,

    // maintenance and redirty decision
    input              mn_again,
    input [24*53-1:0]  mn_entry,
    input              mn_q1_valid,
    input [     101:0] mn_q1,
    input              mn_poison_clear,

    // decision
    output reg             lk_act_retry,
    output reg             lk_act_squash,
    output reg [      6:0] lk_hold_sel,
    output reg             lk_ev_hit,
    output reg             lk_ev_miss,
    output reg [      5:0] lk_we_sel,
    output reg             lk_mshr_alloc,
    output reg             lk_mshr_install,
    output reg             lk_mshr_evict,
    output reg             lk_q1_valid,
    output reg             lk_q1_pick,
    output reg             lk_q1_dirty,
    output reg [    101:0] lk_q1,
    output reg             lk_q2_valid,
    output reg [    101:0] lk_q2,
    output reg             lk_q2_fill,
    output reg             lk_poison_clear,
    output reg             lk_hit_check,
    output reg             lk_draw_use,
    output reg             lk_rp_we,
    output reg [     13:0] lk_rp_waddr,
    output reg             lk_rp_fill,
    output reg [     15:0] lk_rp_wdata,
    output reg             lk_pass_release,
    output reg             lk_pass_wait,
    output reg             lk_evict_done,
    output reg             lk_evict_redraw,
    output reg             lk_cap_abandon,
    output reg             lk_move_ok,
    output reg             lk_trk_write,
    output                 lk_no_fill,
    output reg [24*53-1:0] lk_bank_entry,
    output                 lk_entry_draw,
    output     [     23:0] lk_alt_vec,
    output     [    101:0] lk_q1_rec,
    output     [    101:0] lk_q2_rec,
    output                 lk_move_dirty,
    output     [      13:0] lk_fill_fptr,
    output     [DENT_W-1:0] lk_hit_dent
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
  wire [TRK_SLOTS-1:0] trk_dirty_pad = {{(TRK_SLOTS - TRACKERS) {1'b0}}, trk_dirty};

  // DATA ENTRIES
  wire [FPTR_W-1:0] lk_hit_fptr = lk_hit_ent[BSLC_TE_FPTR_LSB+:FPTR_W];
  wire [FPTR_W-1:0] lk_pick_fptr = lk_pick_ent[BSLC_TE_FPTR_LSB+:FPTR_W];
  wire [FPTR_W-1:0] lk_draw_fptr = dent_field(draw_dent_s7);
  wire [FPTR_W-1:0] lk_trk_fptr = dent_field(trk_dent_pad[DENT_W*lk_trk+:DENT_W]);
  wire [FPTR_W-1:0] lk_motion_fptr = dent_field(trk_dent_pad[DENT_W*lk_trk_line_holder+:DENT_W]);
  assign lk_fill_fptr = lk_fill_inv ? lk_draw_fptr : lk_pick_fptr;
  wire [FPTR_W-1:0] lk_evict_dent = lk_rp_double ? lk_draw_fptr : lk_op_dent;
  wire [TE_W-1:0] lk_dirty_bit = {{(TE_W - 1) {1'b0}}, 1'b1} << BSLC_TE_DIRTY_BIT;
  wire [4:0] lk_own_bank = lk_aux[SCTL_AUX_SKEW_BIT] ?
      (5'd12 + {1'b0, lk_aux[SCTL_AUX_WAY_LSB+:4]}) : {1'b0, lk_aux[SCTL_AUX_WAY_LSB+:4]};
  wire [ROW_W-1:0] lk_own_row = lk_aux[SCTL_AUX_ROW_LSB+:ROW_W];

  // The pick settles last, so the victim read of a picked entry gets the
  // entry's location, tag and partition at S8 (lk_q1_pick), and is queued
  // there if the entry is dirty (lk_q1_dirty). A fill's location is added
  // to its second entry at S8 in the same way (lk_q2_fill).
  wire [SCTL_Q_W-1:0] lk_vic_rd_q = make_q(1'b1, SCTL_DOP_VICTIM_RD, {FPTR_W{1'b0}}, 6'd0,
                                           {BSLC_TAG_W{1'b0}}, 1'b1, {BSLC_PART_W{1'b0}}, Q_LOCK);

  // NO CANDIDATE
  // An allocating miss without a candidate is dropped at S8 as a retry, so
  // that the victim draw, which settles last, reaches one register and not
  // every output of the chain. An invalid tag without a ready draw, or a
  // victim whose entry is held, replays at once and draws again. Otherwise
  // the op waits for a holder of a candidate, or for the stopped row.
  reg [SCTL_DEC_HSEL_W-1:0] lk_no_fill_sel;
  always @* begin
    lk_no_fill_sel = {SCTL_DEC_HSEL_W{1'b0}};
    if (lk_fill_inv || lk_vic_any) begin
      lk_no_fill_sel = {SCTL_DEC_HSEL_W{1'b0}};
    end else if (mshr_loc_lock_s7 != {BANKS{1'b0}}) begin
      lk_no_fill_sel[SCTL_DEC_HSEL_LOC] = 1'b1;
    end else if (trk_loc_match_s7 != {TRACKERS{1'b0}}) begin
      lk_no_fill_sel[SCTL_DEC_HSEL_TRK_LOC] = 1'b1;
    end else if (lk_any_unlocked) begin
      lk_no_fill_sel[SCTL_DEC_HSEL_ROW] = 1'b1;
    end
  end

  // DECISION
  reg lk_fill_reach;
  assign lk_no_fill = lk_fill_reach && !lk_has_fill;

  always @* begin
    lk_fill_reach   = 1'b0;
    lk_act_retry    = 1'b0;
    lk_act_squash   = 1'b0;
    lk_hold_sel     = {SCTL_DEC_HSEL_W{1'b0}};
    lk_ev_hit       = 1'b0;
    lk_ev_miss      = 1'b0;
    lk_we_sel       = {SCTL_DEC_WSEL_W{1'b0}};
    lk_mshr_alloc   = 1'b0;
    lk_mshr_install = 1'b0;
    lk_mshr_evict   = 1'b0;
    lk_q1_valid     = 1'b0;
    lk_q1_pick      = 1'b0;
    lk_q1_dirty     = 1'b0;
    lk_q1           = {SCTL_Q_W{1'b0}};
    lk_q2_valid     = 1'b0;
    lk_q2           = {SCTL_Q_W{1'b0}};
    lk_q2_fill      = 1'b0;
    lk_poison_clear = 1'b0;
    lk_hit_check    = 1'b0;
    lk_draw_use     = 1'b0;
    lk_rp_we        = 1'b0;
    lk_rp_waddr     = {FPTR_W{1'b0}};
    lk_rp_fill      = 1'b0;
    lk_rp_wdata     = {BSLC_RP_W{1'b0}};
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
          lk_we_sel[SCTL_DEC_WSEL_OWN] = lk_own_ok;
          lk_draw_use     = 1'b1;
          lk_evict_redraw = 1'b1;
        end else begin
          lk_we_sel[SCTL_DEC_WSEL_OWNER] = 1'b1;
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
      lk_we_sel[SCTL_DEC_WSEL_HIT] = lk_hit;
    end else if (lk_pass) begin
      // MAINTENANCE AND REDIRTY
      // A pass that must go again is returned to its source, never to the
      // retry structure.
      lk_act_retry    = mn_again;
      lk_we_sel[SCTL_DEC_WSEL_MNT] = 1'b1;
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
      lk_q1      = lk_vic_rd_q;
      lk_q1_pick = 1'b1;
      if (lk_vic_any) begin
        lk_move_ok  = 1'b1;
        lk_we_sel[SCTL_DEC_WSEL_MOVE] = 1'b1;
        lk_rp_we    = 1'b1;
        lk_rp_waddr = lk_trk_fptr;
        lk_q1_dirty = 1'b1;
      end
    end else if ((lk_src == SCTL_SRC_REPLAY) && retry_behind_waiting_s7) begin
      lk_act_squash = 1'b1;
    end else if ((lk_src == SCTL_SRC_DEMAND) && retry_match_s7) begin
      lk_act_retry = 1'b1;
      lk_hold_sel[SCTL_DEC_HSEL_ENTRY] = 1'b1;
    end else if (dopq_lock_s7) begin
      lk_act_retry = 1'b1;
    end else if (lk_line_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_sel[SCTL_DEC_HSEL_LINE] = 1'b1;
    end else if (lk_wbt_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_sel[SCTL_DEC_HSEL_WBT] = 1'b1;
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
      lk_hold_sel[SCTL_DEC_HSEL_TRK_LINE] = 1'b1;
    end else if (lk_hit && lk_hit_mshr_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_sel[SCTL_DEC_HSEL_LOC] = 1'b1;
    end else if (lk_hit && lk_hit_trk_locked) begin
      lk_act_retry = 1'b1;
      lk_hold_sel[SCTL_DEC_HSEL_TRK_LOC] = 1'b1;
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
        lk_we_sel[SCTL_DEC_WSEL_HIT] = 1'b1;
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
      lk_we_sel[SCTL_DEC_WSEL_PICK] = 1'b1;
      lk_rp_fill      = 1'b1;
      lk_hold_sel     = lk_no_fill_sel;
      lk_draw_use     = lk_fill_inv;
      lk_q1           = lk_vic_rd_q;
      lk_q1_pick      = 1'b1;
      lk_q1_dirty     = !lk_fill_inv;
      lk_q2_fill      = 1'b1;
      if (lk_fill_inv && !draw_seq_s7) begin
        // A random draw waits for the evict pass before its fetch, its
        // full-line write and the reverse pointer of the new owner.
        lk_mshr_alloc = 1'b1;
        lk_mshr_evict = 1'b1;
        if (lk_write && !lk_wfull) begin
          lk_q2_valid = 1'b1;
          lk_q2 = make_q(1'b1, SCTL_DOP_MSHR_LOAD, {FPTR_W{1'b0}}, mshr_free_idx, lk_tag, 1'b0,
                         lk_part, Q_PLAIN);
        end
      end else begin
        lk_rp_we    = 1'b1;
        lk_q2_valid = 1'b1;
        if (!lk_write) begin
          lk_mshr_alloc = 1'b1;
          lk_q2 = make_q(1'b0, SCTL_DOP_RD_HIT, {FPTR_W{1'b0}}, mshr_free_idx, lk_tag, 1'b0, lk_part,
                         Q_READ_FILL);
        end else if (!lk_wfull) begin
          lk_mshr_alloc = 1'b1;
          lk_q2 = make_q(
            1'b1,
            SCTL_DOP_MSHR_LOAD,
            {FPTR_W{1'b0}},
            mshr_free_idx,
            lk_tag,
            1'b0,
            lk_part,
            Q_MERGE_FILL
          );
        end else begin
          lk_q2 = make_q(1'b1, SCTL_DOP_WR_FULL, {FPTR_W{1'b0}}, 6'd0, lk_tag, 1'b0, lk_part, Q_PLAIN);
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
  end

  // BANK ENTRIES
  // Each bank gets the entry the op would write there, worked out without
  // the picks where it can be, so mostly the write enables wait for them.
  // Banks that are not written keep the stored entry, which a capture takes.
  // A fill into a victim takes the victim's own data entry, so each bank
  // uses its stored pointer. Only the picked bank is written, and the
  // pointer picked across the banks stays off this path. A fill into an
  // invalid tag takes the drawn entry instead, which the commit record puts
  // in at S8 (lk_entry_draw), because the choice between the two waits for
  // the candidate pools.
  reg [BANKS-1:0] lk_bank_epoch;
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      lk_bank_epoch[b] = (b < WAYS) ? lk_epoch_s7[0] : lk_epoch_s7[1];
      if (lk_evict) begin
        lk_bank_entry[TE_W*b+:TE_W] = lk_rp_double ? {lk_draw_fptr, lk_own_fields} : {TE_W{1'b0}};
      end else if (lk_inval || (lk_move && lk_trk_vec[b])) begin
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
        lk_bank_entry[TE_W*b+:TE_W] = make_entry(1'b1, lk_write, lk_bank_epoch[b], lk_part, lk_tag,
                                                 lk_ent[TE_W*b+BSLC_TE_FPTR_LSB+:FPTR_W]);
      end
    end
  end

  assign lk_entry_draw = !lk_evict && !lk_inval && !lk_pass && !lk_move && !lk_capture && !lk_hit &&
      lk_fill_inv;

  // The source of a move is written at its captured row, off the read rows.
  assign lk_alt_vec = lk_move ? lk_trk_vec : {BANKS{1'b0}};

  // RECORD FIELDS
  assign lk_q1_rec     = lk_q1 | lk_q_base;
  assign lk_q2_rec     = lk_q2 | lk_q_base;
  assign lk_move_dirty = trk_dirty_pad[lk_trk];
  assign lk_hit_dent   = lk_hit_fptr[DENT_W-1:0];

endmodule
