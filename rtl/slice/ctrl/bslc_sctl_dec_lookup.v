// Decoupled tag check at S7: raw compare over 24 banks, skew and way draws, victim and owner pick.
module bslc_sctl_dec_lookup #(
    parameter ROW_W = 10
) (
    // S7 op and tag entries
    input [      103:0] lk_op_s7,
    input [2*ROW_W-1:0] lk_rows_s7,
    input [        1:0] lk_epoch_s7,
    input [  24*60-1:0] lk_rdata_s7,
    input [       23:0] lk_rptr_s7,
    input               kc_epoch,

    // registered lock results, stopped row and held data entries
    input [23:0] mshr_loc_lock_s7,
    input [23:0] trk_loc_lock_s7,
    input [23:0] stop_vec_s7,
    input [23:0] dent_held_s7,
    input [23:0] retired_s7,
    input [23:0] trk_vec_s7,  // source bank of a move, one-hot
    input        over_cap_s7,
    input [ 8:0] prng_bits,

    // stored and corrected entries
    output [   24*53-1:0] lk_ent,
    output [   24*53-1:0] lk_corr,
    output [        23:0] lk_ecc_single,
    output [        23:0] lk_ecc_double,
    output [    24*7-1:0] lk_syndrome,
    output [24*ROW_W-1:0] lk_bank_rows,

    // hit
    output [23:0] lk_hit_vec,
    output        lk_hit,
    output [52:0] lk_hit_ent,

    // fill into an invalid tag
    output lk_fill_any,

    // victim of a fallback, an over-cap fill or a destination pass
    output        lk_use_own,
    output        lk_vic_any,
    output [23:0] lk_vic_vec,
    output        lk_vic_held,
    output        lk_any_unlocked,

    // chosen location and its stored entry
    output [     23:0] lk_pick_vec,
    output [     52:0] lk_pick_ent,
    output             lk_pick_dirty,

    // owner of the data entry of an evict pass
    output        lk_rp_single,
    output        lk_rp_double,
    output [ 5:0] lk_rp_syndrome,
    output [23:0] lk_owner_vec,
    output        lk_owner_dirty,
    output [23:0] lk_own_vec,
    output        lk_own_ok,
    output [38:0] lk_own_fields,

    // row capture
    output [23:0] lk_cap_vec
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = SCTL_DEC_BANKS;
  localparam WAYS = BSLC_DEC_WAYS;
  localparam TE_W = BSLC_TE_W_DEC;
  localparam ST_W = BSLC_TE_W_DEC + BSLC_TE_CHECK_W;
  localparam FPTR_W = BSLC_DATA_IDX_W;

  integer b;
  integer s;
  integer w;

  // OP FIELDS
  wire [1:0] lk_src = lk_op_s7[SCTL_OP_SRC_LSB+:2];
  wire [2:0] lk_sub = lk_op_s7[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire [3:0] lk_part = lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_PART_LSB+:BSLC_PART_W];
  wire [31:0] lk_tag = lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire lk_move = (lk_src == SCTL_SRC_RELOC) && !lk_op_s7[SCTL_OP_CAPTURE_BIT];
  wire lk_evict = (lk_src == SCTL_SRC_PASS) && (lk_sub == SCTL_PASS_EVICT);
  wire [FPTR_W-1:0] lk_dent = lk_op_s7[SCTL_OP_DENT_LSB+:SCTL_OP_DENT_W];

  // The own location of an evict pass, {skew, way, row}.
  wire [SCTL_OP_AUX_W-1:0] lk_aux = lk_op_s7[SCTL_OP_AUX_LSB+:SCTL_OP_AUX_W];
  wire [ROW_W-1:0] lk_aux_row = lk_aux[SCTL_AUX_ROW_LSB+:ROW_W];
  wire [3:0] lk_aux_way = lk_aux[SCTL_AUX_WAY_LSB+:4];
  wire lk_aux_skew = lk_aux[SCTL_AUX_SKEW_BIT];

  // TAG ECC
  // The decision uses the stored bits. The decoders only feed the repair
  // write and the replay of an op that saw an error. A retired location
  // reads as an invalid entry without errors.
  wire [BANKS-1:0] lk_dec_single;
  wire [BANKS-1:0] lk_dec_double;
  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_dec
      bslc_secded_dec #(
          .DATA_W (TE_W),
          .CHECK_W(BSLC_TE_CHECK_W)
      ) u_dec (
          .data      (lk_rdata_s7[ST_W*g+:TE_W]),
          .check     (lk_rdata_s7[ST_W*g+TE_W+:BSLC_TE_CHECK_W]),
          .data_corr (lk_corr[TE_W*g+:TE_W]),
          .err_single(lk_dec_single[g]),
          .err_double(lk_dec_double[g]),
          .syndrome  (lk_syndrome[7*g+:7])
      );
      assign lk_ent[TE_W*g+:TE_W] = lk_rdata_s7[ST_W*g+:TE_W] &
          ~({{(TE_W - 1) {1'b0}}, retired_s7[g]} << BSLC_TE_VALID_BIT);
      assign lk_bank_rows[ROW_W*g+:ROW_W] = lk_rows_s7[ROW_W*(g/WAYS)+:ROW_W];
    end
  endgenerate

  assign lk_ecc_single = lk_dec_single & ~retired_s7;
  assign lk_ecc_double = lk_dec_double & ~retired_s7;

  // COMPARE
  reg [BANKS-1:0] lk_valid_c;
  reg [BANKS-1:0] lk_tag_eq;
  reg [BANKS-1:0] lk_hit_c;
  reg [BANKS-1:0] lk_own_part;
  reg [BANKS-1:0] lk_dirty_c;
  reg [BANKS-1:0] lk_new_row;
  reg [BANKS-1:0] lk_dent_eq;
  reg [BANKS-1:0] lk_cap_c;
  always @* begin
    for (s = 0; s < 2; s = s + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        b = WAYS * s + w;
        lk_valid_c[b] = lk_ent[TE_W*b+BSLC_TE_VALID_BIT];
        lk_dirty_c[b] = lk_ent[TE_W*b+BSLC_TE_DIRTY_BIT];
        lk_tag_eq[b] = (lk_ent[TE_W*b+BSLC_TE_TAG_LSB+:BSLC_TAG_W] == lk_tag);
        lk_hit_c[b] = lk_valid_c[b] && lk_tag_eq[b] &&
            (lk_ent[TE_W*b+BSLC_TE_EPOCH_BIT] == lk_epoch_s7[s]);
        lk_own_part[b] = lk_valid_c[b] && (lk_ent[TE_W*b+BSLC_TE_PART_LSB+:BSLC_PART_W] == lk_part);
        lk_dent_eq[b] = (lk_ent[TE_W*b+BSLC_TE_FPTR_LSB+:FPTR_W] == lk_dent);
        lk_new_row[b] = lk_epoch_s7[s] ^ kc_epoch;
        lk_cap_c[b] = lk_valid_c[b] && (lk_ent[TE_W*b+BSLC_TE_EPOCH_BIT] == kc_epoch);
      end
    end
  end

  reg [TE_W-1:0] lk_hit_ent_c;
  always @* begin
    lk_hit_ent_c = {TE_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      lk_hit_ent_c = lk_hit_ent_c | ({TE_W{lk_hit_c[b]}} & lk_ent[TE_W*b+:TE_W]);
    end
  end

  assign lk_hit_vec = lk_hit_c;
  assign lk_hit     = |lk_hit_c;
  assign lk_hit_ent = lk_hit_ent_c;
  assign lk_cap_vec = lk_cap_c;

  // DEMAND CANDIDATES
  // No demand fill goes to the stopped row.
  wire [BANKS-1:0] lk_unlocked = ~mshr_loc_lock_s7 & ~trk_loc_lock_s7 & ~retired_s7;
  wire [BANKS-1:0] lk_cand = lk_unlocked & ~stop_vec_s7;
  wire [BANKS-1:0] lk_cand_inv = lk_cand & ~lk_valid_c;
  wire [BANKS-1:0] lk_cand_valid = lk_cand & lk_valid_c;
  wire [BANKS-1:0] lk_cand_own = lk_cand_valid & lk_own_part;
  wire lk_use_own_c = over_cap_s7 && |lk_cand_own;

  assign lk_use_own      = lk_use_own_c;
  assign lk_any_unlocked = |lk_unlocked;

  // PICK TABLE
  // Entry c is the rank that the random byte picks among c candidates, the
  // high bits of rank byte times c. The table is built beside the counts, so
  // no multiply follows a count.
  localparam COUNT_W = 5;
  localparam WAY_COUNT_W = 4;
  reg [(BANKS+1)*COUNT_W-1:0] lk_pick_table;
  reg [(WAYS+1)*WAY_COUNT_W-1:0] lk_way_table;
  // The low byte of each product is the fraction that the draw drops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [12:0] lk_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  always @* begin
    for (b = 0; b <= BANKS; b = b + 1) begin
      lk_scaled = prng_bits[7:0] * b[4:0];
      lk_pick_table[COUNT_W*b+:COUNT_W] = lk_scaled[12:8];
    end
    for (w = 0; w <= WAYS; w = w + 1) begin
      lk_way_table[WAY_COUNT_W*w+:WAY_COUNT_W] = lk_pick_table[COUNT_W*w+:WAY_COUNT_W];
    end
  end

  // SKEW AND WAY OF A FILL
  // Both skews are counted and drawn in parallel, and the skew compare only
  // selects between the two draws.
  wire [WAY_COUNT_W-1:0] lk_count0;
  wire [WAY_COUNT_W-1:0] lk_count1;
  wire [       WAYS-1:0] lk_way0_vec;
  wire [       WAYS-1:0] lk_way1_vec;

  bslc_sctl_dec_rank #(
      .N      (WAYS),
      .COUNT_W(WAY_COUNT_W)
  ) u_rank_inv0 (
      .cand      (lk_cand_inv[WAYS-1:0]),
      .pick_table(lk_way_table),
      .count     (lk_count0),
      .pick_vec  (lk_way0_vec)
  );

  bslc_sctl_dec_rank #(
      .N      (WAYS),
      .COUNT_W(WAY_COUNT_W)
  ) u_rank_inv1 (
      .cand      (lk_cand_inv[BANKS-1:WAYS]),
      .pick_table(lk_way_table),
      .count     (lk_count1),
      .pick_vec  (lk_way1_vec)
  );

  // The random bit decides a tie. A tie of two empty skews picks nothing,
  // because the fill then takes the victim path.
  wire lk_skew1 = (lk_count1 > lk_count0) || ((lk_count1 == lk_count0) && prng_bits[8]);
  wire [BANKS-1:0] lk_fill_vec_c = lk_skew1 ? {lk_way1_vec, {WAYS{1'b0}}} :
      {{WAYS{1'b0}}, lk_way0_vec};

  assign lk_fill_any = |lk_cand_inv;

  // VICTIM POOL
  // A destination pass may use every bank but its source bank, since a bank
  // takes one tag write per cycle. An invalid location in a new-key row
  // comes first, because a line placed in an old-key row is captured again.
  // Each pool is drawn on its own, and the late choice between them only
  // selects a drawn vector.
  wire [BANKS-1:0] lk_dest = lk_unlocked & ~trk_vec_s7;
  wire [BANKS-1:0] lk_dest_inv = lk_dest & ~lk_valid_c;
  wire [BANKS-1:0] lk_dest_new = lk_dest_inv & lk_new_row;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] lk_valid_count;
  wire [COUNT_W-1:0] lk_own_count;
  wire [COUNT_W-1:0] lk_new_count;
  wire [COUNT_W-1:0] lk_inv_count;
  wire [COUNT_W-1:0] lk_dest_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  BANKS-1:0] lk_valid_vic;
  wire [  BANKS-1:0] lk_own_vic;
  wire [  BANKS-1:0] lk_new_vic;
  wire [  BANKS-1:0] lk_inv_vic;
  wire [  BANKS-1:0] lk_dest_vic;

  bslc_sctl_dec_rank #(
      .N      (BANKS),
      .COUNT_W(COUNT_W)
  ) u_rank_valid (
      .cand      (lk_cand_valid),
      .pick_table(lk_pick_table),
      .count     (lk_valid_count),
      .pick_vec  (lk_valid_vic)
  );

  bslc_sctl_dec_rank #(
      .N      (BANKS),
      .COUNT_W(COUNT_W)
  ) u_rank_own (
      .cand      (lk_cand_own),
      .pick_table(lk_pick_table),
      .count     (lk_own_count),
      .pick_vec  (lk_own_vic)
  );

  bslc_sctl_dec_rank #(
      .N      (BANKS),
      .COUNT_W(COUNT_W)
  ) u_rank_new (
      .cand      (lk_dest_new),
      .pick_table(lk_pick_table),
      .count     (lk_new_count),
      .pick_vec  (lk_new_vic)
  );

  bslc_sctl_dec_rank #(
      .N      (BANKS),
      .COUNT_W(COUNT_W)
  ) u_rank_inv (
      .cand      (lk_dest_inv),
      .pick_table(lk_pick_table),
      .count     (lk_inv_count),
      .pick_vec  (lk_inv_vic)
  );

  bslc_sctl_dec_rank #(
      .N      (BANKS),
      .COUNT_W(COUNT_W)
  ) u_rank_dest (
      .cand      (lk_dest),
      .pick_table(lk_pick_table),
      .count     (lk_dest_count),
      .pick_vec  (lk_dest_vic)
  );

  wire [BANKS-1:0] lk_move_vic = (|lk_dest_new) ? lk_new_vic :
      (|lk_dest_inv) ? lk_inv_vic : lk_dest_vic;
  wire [BANKS-1:0] lk_vic_vec_c = lk_move ? lk_move_vic : lk_use_own_c ? lk_own_vic : lk_valid_vic;

  assign lk_vic_any = lk_move ? |lk_dest : lk_use_own_c ? |lk_cand_own : |lk_cand_valid;
  assign lk_vic_vec = lk_vic_vec_c;

  // A victim whose data entry an MSHR is about to evict must not be reused,
  // because the entry would get two owners. The held vector comes from a
  // compare on the tag register, so it is applied to the drawn victim rather
  // than to the pool, which keeps it off the popcount and the draw.
  assign lk_vic_held = !lk_move && |(lk_vic_vec_c & dent_held_s7);

  // OWNER CHECK
  // The reverse pointer was read and decoded at I1 to I3, and its skew's
  // banks read the pointed row. The owner counts only if the tag there is
  // valid, points back at the entry and is not the pass's own location.
  wire [15:0] lk_rp = lk_rptr_s7[SCTL_RPI_ENTRY_LSB+:BSLC_RP_W];
  wire lk_rp_valid = lk_rp[BSLC_RP_VALID_BIT];
  wire lk_rp_skew = lk_rp[BSLC_RP_SKEW_BIT];
  wire [3:0] lk_rp_way = lk_rp[BSLC_RP_WAY_LSB+:4];
  wire [ROW_W-1:0] lk_rp_row = lk_rp[BSLC_RP_ROW_LSB+:ROW_W];
  wire lk_rp_double_c = lk_rptr_s7[SCTL_RPI_DOUBLE_BIT];
  wire lk_rp_own = (lk_rp_skew == lk_aux_skew) && (lk_rp_way == lk_aux_way) &&
      (lk_rp_row == lk_aux_row);

  reg [BANKS-1:0] lk_rp_vec;
  reg [BANKS-1:0] lk_own_vec_c;
  always @* begin
    for (s = 0; s < 2; s = s + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        lk_rp_vec[WAYS*s+w] = (lk_rp_skew == s[0]) && (lk_rp_way == w[3:0]);
        lk_own_vec_c[WAYS*s+w] = (lk_aux_skew == s[0]) && (lk_aux_way == w[3:0]);
      end
    end
  end

  wire lk_owner_ok = lk_evict && lk_rp_valid && !lk_rp_double_c && !lk_rp_own;
  wire [BANKS-1:0] lk_owner_vec_c = {BANKS{lk_owner_ok}} & lk_rp_vec & lk_valid_c & lk_dent_eq;

  assign lk_rp_single   = lk_evict && lk_rptr_s7[SCTL_RPI_SINGLE_BIT];
  assign lk_rp_double   = lk_evict && lk_rp_double_c;
  assign lk_rp_syndrome = lk_rptr_s7[SCTL_RPI_SYN_LSB+:BSLC_RP_CHECK_W];
  assign lk_owner_vec   = lk_owner_vec_c;
  assign lk_owner_dirty = |(lk_owner_vec_c & lk_dirty_c);
  assign lk_own_vec     = lk_own_vec_c;

  // After an uncorrectable pointer both skews read the own row, and the own
  // entry is rewritten with a new data entry only while it still holds the
  // line and the old one.
  wire lk_own_row_ok = lk_rows_s7[ROW_W*lk_aux_skew+:ROW_W] == lk_aux_row;
  assign lk_own_ok = lk_evict && lk_own_row_ok &&
      |(lk_own_vec_c & lk_valid_c & lk_dent_eq & lk_tag_eq);

  // ENTRY PICKS
  // Fields are picked with one-hot vectors, an AND-OR that needs no encoded
  // bank. An evict pass picks its owner, a fill its invalid tag, and every
  // other op its victim.
  wire [BANKS-1:0] lk_pick_vec_c = lk_evict ? lk_owner_vec_c :
      (!lk_move && !lk_use_own_c && |lk_cand_inv) ? lk_fill_vec_c : lk_vic_vec_c;

  reg [TE_W-1:0] lk_pick_ent_c;
  reg [TE_W-1:0] lk_own_ent_c;
  always @* begin
    lk_pick_ent_c = {TE_W{1'b0}};
    lk_own_ent_c  = {TE_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      lk_pick_ent_c = lk_pick_ent_c | ({TE_W{lk_pick_vec_c[b]}} & lk_ent[TE_W*b+:TE_W]);
      lk_own_ent_c  = lk_own_ent_c | ({TE_W{lk_own_vec_c[b]}} & lk_ent[TE_W*b+:TE_W]);
    end
  end

  assign lk_pick_vec   = lk_pick_vec_c;
  assign lk_pick_ent   = lk_pick_ent_c;
  assign lk_pick_dirty = |(lk_pick_vec_c & lk_valid_c & lk_dirty_c);
  assign lk_own_fields = lk_own_ent_c[BSLC_TE_FPTR_LSB-1:0];

endmodule
