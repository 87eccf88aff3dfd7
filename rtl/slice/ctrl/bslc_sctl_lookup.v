// Tag check at S7: raw tag compare, candidate pools and the random victim draw, with SECDED beside them.
module bslc_sctl_lookup #(
    parameter ROW_W = 10
) (
    // S7 op and tag entries
    input [       103:0] lk_op_s7,
    input [16*ROW_W-1:0] lk_rows_s7,
    input [        15:0] lk_epoch_s7,
    input [        15:0] lk_fixed_s7,  // banks whose row the op fixed at I3
    input [   16*46-1:0] lk_rdata_s7,
    input                kc_epoch,

    // registered lock results and the stopped row
    input [15:0] mshr_loc_lock_s7,
    input [15:0] trk_loc_lock_s7,
    input [15:0] mnt_loc_lock_s7,
    input [15:0] stop_vec_s7,
    input        over_cap_s7,
    input [ 7:0] prng_bits,

    // stored and corrected entries
    output [16*39-1:0] lk_ent,
    output [16*39-1:0] lk_corr,
    output [     15:0] lk_ent_valid,
    output [     15:0] lk_ecc_single,
    output [     15:0] lk_ecc_double,
    output [ 16*7-1:0] lk_syndrome,

    // hit
    output [     15:0] lk_hit_vec,
    output             lk_hit,
    output [      3:0] lk_hit_way,
    output [     38:0] lk_hit_ent,
    output [ROW_W-1:0] lk_hit_row,

    // victim or destination
    output             lk_has_victim,
    output             lk_any_unlocked,
    output [      3:0] lk_vic_way,
    output [     15:0] lk_vic_vec,
    output [     15:0] lk_move_bank,
    output [     38:0] lk_vic_ent,
    output [ROW_W-1:0] lk_vic_row,
    output             lk_vic_dirty
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TE_W = BSLC_TE_W_SKEW;
  localparam ST_W = BSLC_TE_W_SKEW + BSLC_TE_CHECK_W;

  integer b;

  // OP FIELDS
  wire [ 1:0] lk_src = lk_op_s7[SCTL_OP_SRC_LSB+:2];
  wire [ 3:0] lk_part = lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_PART_LSB+:BSLC_PART_W];
  wire [31:0] lk_tag = lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire lk_move = (lk_src == SCTL_SRC_RELOC) && !lk_op_s7[SCTL_OP_CAPTURE_BIT];

  // TAG ECC
  // The decision uses the stored bits. The decoder runs beside it and only
  // feeds the repair write and the replay of an op that saw an error, so no
  // path runs from the tag register through the decoder into the decision.
  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_dec
      bslc_secded_dec #(
          .DATA_W (TE_W),
          .CHECK_W(BSLC_TE_CHECK_W)
      ) u_dec (
          .data      (lk_rdata_s7[ST_W*g+:TE_W]),
          .check     (lk_rdata_s7[ST_W*g+TE_W+:BSLC_TE_CHECK_W]),
          .data_corr (lk_corr[TE_W*g+:TE_W]),
          .err_single(lk_ecc_single[g]),
          .err_double(lk_ecc_double[g]),
          .syndrome  (lk_syndrome[7*g+:7])
      );
      assign lk_ent[TE_W*g+:TE_W] = lk_rdata_s7[ST_W*g+:TE_W];
    end
  endgenerate

  // COMPARE
  // A destination pass reads its own source entry in the source bank and
  // never counts it as a hit.
  // The source bank of a move is the one bank whose row it fixed at I3.
  assign lk_move_bank = lk_move ? lk_fixed_s7 : 16'd0;
  reg  [15:0] lk_valid_c;
  reg  [15:0] lk_hit_c;
  reg  [15:0] lk_own;
  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      lk_valid_c[b] = lk_ent[TE_W*b+BSLC_TE_VALID_BIT];
      lk_hit_c[b] = lk_valid_c[b] && !lk_move_bank[b] &&
          (lk_ent[TE_W*b+BSLC_TE_TAG_LSB+:BSLC_TAG_W] == lk_tag) &&
          (lk_ent[TE_W*b+BSLC_TE_EPOCH_BIT] == lk_epoch_s7[b]);
      lk_own[b] = lk_valid_c[b] && (lk_ent[TE_W*b+BSLC_TE_PART_LSB+:BSLC_PART_W] == lk_part);
    end
  end

  reg [3:0] lk_hit_way_c;
  always @* begin
    lk_hit_way_c = 4'd0;
    for (b = 15; b >= 0; b = b - 1) begin
      if (lk_hit_c[b]) begin
        lk_hit_way_c = b[3:0];
      end
    end
  end

  assign lk_ent_valid = lk_valid_c;
  assign lk_hit_vec   = lk_hit_c;
  assign lk_hit       = |lk_hit_c;
  assign lk_hit_way   = lk_hit_way_c;
  assign lk_hit_ent   = lk_ent[TE_W*lk_hit_way_c+:TE_W];
  assign lk_hit_row   = lk_rows_s7[ROW_W*lk_hit_way_c+:ROW_W];

  // DEMAND CANDIDATES
  // An over-cap partition replaces its own line when one is unlocked.
  // Otherwise invalid unlocked ways come first, then any unlocked way. No
  // demand fill goes to the stopped row.
  wire [15:0] lk_unlocked = ~mshr_loc_lock_s7 & ~trk_loc_lock_s7 & ~mnt_loc_lock_s7;
  wire [15:0] lk_cand = lk_unlocked & ~stop_vec_s7;
  wire [15:0] lk_cand_own = lk_cand & lk_own;
  wire [15:0] lk_cand_inv = lk_cand & ~lk_valid_c;
  wire [15:0] lk_demand_pool = (over_cap_s7 && |lk_cand_own) ? lk_cand_own :
      (|lk_cand_inv) ? lk_cand_inv : lk_cand;

  // DESTINATION CANDIDATES
  // Every bank but the source one, since a bank takes one tag write per
  // cycle. An invalid location in a new-key row comes first, because a line
  // placed in an old-key row is captured again later. The stopped row is
  // allowed, and no partition cap applies.
  wire [15:0] lk_new_row = lk_epoch_s7 ^ {16{kc_epoch}};
  wire [15:0] lk_dest = lk_unlocked & ~lk_move_bank;
  wire [15:0] lk_dest_inv = lk_dest & ~lk_valid_c;
  wire [15:0] lk_dest_new = lk_dest_inv & lk_new_row;
  wire [15:0] lk_move_pool = (|lk_dest_new) ? lk_dest_new : (|lk_dest_inv) ? lk_dest_inv : lk_dest;

  wire [15:0] lk_pool = lk_move ? lk_move_pool : lk_demand_pool;

  // VICTIM DRAW
  // A random byte is scaled by the pool size, and the set bit of that rank is
  // taken, so every candidate is drawn alike to within 1/256. The rank for
  // every pool size comes from the registered byte while the tags are read,
  // so the draw only selects it by the count.
  reg [4:0] lk_pool_count;
  reg [4:0] lk_rank;
  reg [3:0] lk_vic_way_c;
  reg [15:0] lk_vic_vec_c;
  reg [5*17-1:0] lk_pick_table;
  // The low byte of the product is the fraction that the draw drops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [12:0] lk_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  integer c;
  always @* begin
    for (c = 0; c <= 16; c = c + 1) begin
      lk_scaled = prng_bits * c[4:0];
      lk_pick_table[5*c+:5] = lk_scaled[12:8];
    end
  end

  // A pool of 16 is the only count with bit 4 set, so the read stays in the table.
  wire [4:0] lk_pick = lk_pool_count[4] ? lk_pick_table[5*16+:5] :
      lk_pick_table[5*lk_pool_count[3:0]+:5];
  always @* begin
    lk_pool_count = 5'd0;
    for (b = 0; b < 16; b = b + 1) begin
      lk_pool_count = lk_pool_count + {4'd0, lk_pool[b]};
    end
    lk_rank      = 5'd0;
    lk_vic_way_c = 4'd0;
    for (b = 0; b < 16; b = b + 1) begin
      lk_vic_vec_c[b] = lk_pool[b] && (lk_rank == lk_pick);
      if (lk_vic_vec_c[b]) begin
        lk_vic_way_c = b[3:0];
      end
      lk_rank = lk_rank + {4'd0, lk_pool[b]};
    end
  end

  assign lk_has_victim = |lk_pool;
  assign lk_any_unlocked = |lk_unlocked;
  assign lk_vic_way    = lk_vic_way_c;
  assign lk_vic_vec    = lk_vic_vec_c;

  // The victim's fields are picked with the one-hot vector, an AND-OR that
  // needs no encoded way.
  reg [ TE_W-1:0] lk_vic_ent_c;
  reg [ROW_W-1:0] lk_vic_row_c;
  reg             lk_vic_dirty_c;
  always @* begin
    lk_vic_ent_c   = {TE_W{1'b0}};
    lk_vic_row_c   = {ROW_W{1'b0}};
    lk_vic_dirty_c = 1'b0;
    for (b = 0; b < 16; b = b + 1) begin
      lk_vic_ent_c = lk_vic_ent_c | ({TE_W{lk_vic_vec_c[b]}} & lk_ent[TE_W*b+:TE_W]);
      lk_vic_row_c = lk_vic_row_c | ({ROW_W{lk_vic_vec_c[b]}} & lk_rows_s7[ROW_W*b+:ROW_W]);
      lk_vic_dirty_c = lk_vic_dirty_c ||
          (lk_vic_vec_c[b] && lk_valid_c[b] && lk_ent[TE_W*b+BSLC_TE_DIRTY_BIT]);
    end
  end

  assign lk_vic_ent   = lk_vic_ent_c;
  assign lk_vic_row   = lk_vic_row_c;
  assign lk_vic_dirty = lk_vic_dirty_c;

endmodule
