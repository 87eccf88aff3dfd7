// Tag check at S7: raw tag compare, candidate pools and the random victim draw, with SECDED beside them.
module bslc_sctl_lookup #(
    parameter ROW_W = 10
) (
    // S7 op and tag entries
    // Only the tag and the partition of the op are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input [       103:0] lk_op_s7,
    /* verilator lint_on UNUSEDSIGNAL */
    input                lk_move_s7,   // registered kind flag of a destination pass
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
    input [15:0] retired_s7,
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
  wire [ 3:0] lk_part = lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_PART_LSB+:BSLC_PART_W];
  wire [31:0] lk_tag = lk_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W];
  wire        lk_move = lk_move_s7;

  // TAG ECC
  // The decision uses the stored bits. The decoder runs beside it and only
  // feeds the repair write and the replay of an op that saw an error, so no
  // path runs from the tag register through the decoder into the decision.
  // A retired location reads as an invalid entry without errors.
  wire [15:0] lk_dec_single;
  wire [15:0] lk_dec_double;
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
          .err_single(lk_dec_single[g]),
          .err_double(lk_dec_double[g]),
          .syndrome  (lk_syndrome[7*g+:7])
      );
      assign lk_ent[TE_W*g+:TE_W] = lk_rdata_s7[ST_W*g+:TE_W] &
          ~({{(TE_W - 1) {1'b0}}, retired_s7[g]} << BSLC_TE_VALID_BIT);
    end
  endgenerate

  assign lk_ecc_single = lk_dec_single & ~retired_s7;
  assign lk_ecc_double = lk_dec_double & ~retired_s7;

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

  // CANDIDATE POOLS
  // A demand fill of an over-cap partition replaces its own line when one is
  // unlocked, and otherwise takes an invalid unlocked way, then any unlocked
  // way. No demand fill goes to the stopped row. A destination pass uses
  // every bank but the source one, since a bank takes one tag write per cycle.
  // It prefers an invalid location in a new-key row, because a line placed
  // in an old-key row is captured again later, then any invalid location.
  // The stopped row is allowed there, and no partition cap applies.
  wire [15:0] lk_unlocked = ~mshr_loc_lock_s7 & ~trk_loc_lock_s7 & ~mnt_loc_lock_s7 & ~retired_s7;
  wire [15:0] lk_new_row = lk_epoch_s7 ^ {16{kc_epoch}};
  wire [15:0] lk_base = lk_move ? (lk_unlocked & ~lk_move_bank) : (lk_unlocked & ~stop_vec_s7);
  wire [15:0] lk_first_mask = lk_move ? (~lk_valid_c & lk_new_row) : lk_own;
  wire [15:0] lk_pool_first = lk_base & lk_first_mask;
  wire [15:0] lk_pool_inv = lk_base & ~lk_valid_c;
  wire lk_take_first = |lk_pool_first && (lk_move || over_cap_s7);
  wire lk_take_inv = !lk_take_first && |lk_pool_inv;

  // VICTIM DRAW
  // A random byte is scaled by the pool size, and the set bit of that rank is
  // taken, so every candidate is drawn alike to within 1/256. The three pools
  // are drawn in parallel and the choice among them comes last, so the tag
  // entries reach the rank compare through one AND only. The pool without a
  // tag condition starts from registers alone.
  reg [5*16-1:0] lk_pick_table;  // pool sizes 1 to 16
  // The low byte of the product is the fraction that the draw drops.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [12:0] lk_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  integer c;
  always @* begin
    for (c = 1; c <= 16; c = c + 1) begin
      lk_scaled = prng_bits * c[4:0];
      lk_pick_table[5*(c-1)+:5] = lk_scaled[12:8];
    end
  end

  function [2:0] count4;
    input [3:0] bits;
    begin
      count4 = {2'd0, bits[0]} + {2'd0, bits[1]} + {2'd0, bits[2]} + {2'd0, bits[3]};
    end
  endfunction

  // Ranks are summed per group of four banks, so the prefix counts and the
  // pool size come out of a tree of adders rather than one chain.
  function [15:0] draw;
    input [15:0] pool;
    input [5*16-1:0] picks;
    reg [11:0] group_count;
    reg [19:0] group_base;
    reg [4:0] size;
    reg [4:0] pick;
    reg [4:0] rank;
    integer j;
    integer o;
    begin
      draw = 16'd0;
      for (j = 0; j < 4; j = j + 1) begin
        group_count[3*j+:3] = count4(pool[4*j+:4]);
      end
      group_base[4:0] = 5'd0;
      group_base[9:5] = {2'd0, group_count[2:0]};
      group_base[14:10] = {2'd0, group_count[2:0]} + {2'd0, group_count[5:3]};
      group_base[19:15] = group_base[14:10] + {2'd0, group_count[8:6]};
      size = group_base[14:10] + ({2'd0, group_count[8:6]} + {2'd0, group_count[11:9]});
      case (size)
        5'd1:    pick = picks[5*0+:5];
        5'd2:    pick = picks[5*1+:5];
        5'd3:    pick = picks[5*2+:5];
        5'd4:    pick = picks[5*3+:5];
        5'd5:    pick = picks[5*4+:5];
        5'd6:    pick = picks[5*5+:5];
        5'd7:    pick = picks[5*6+:5];
        5'd8:    pick = picks[5*7+:5];
        5'd9:    pick = picks[5*8+:5];
        5'd10:   pick = picks[5*9+:5];
        5'd11:   pick = picks[5*10+:5];
        5'd12:   pick = picks[5*11+:5];
        5'd13:   pick = picks[5*12+:5];
        5'd14:   pick = picks[5*13+:5];
        5'd15:   pick = picks[5*14+:5];
        5'd16:   pick = picks[5*15+:5];
        default: pick = 5'd0;
      endcase
      for (j = 0; j < 4; j = j + 1) begin
        for (o = 0; o < 4; o = o + 1) begin
          rank = group_base[5*j+:5] + {2'd0, count4(pool[4*j+:4] & ((4'd1 << o) - 4'd1))};
          draw[4*j+o] = pool[4*j+o] && (rank == pick);
        end
      end
    end
  endfunction

  wire [15:0] lk_vic_first = draw(lk_pool_first, lk_pick_table);
  wire [15:0] lk_vic_inv = draw(lk_pool_inv, lk_pick_table);
  wire [15:0] lk_vic_any = draw(lk_base, lk_pick_table);
  wire [15:0] lk_vic_vec_c = lk_take_first ? lk_vic_first : lk_take_inv ? lk_vic_inv : lk_vic_any;

  reg [3:0] lk_vic_way_c;
  always @* begin
    lk_vic_way_c = 4'd0;
    for (b = 0; b < 16; b = b + 1) begin
      if (lk_vic_vec_c[b]) begin
        lk_vic_way_c = lk_vic_way_c | b[3:0];
      end
    end
  end

  // Every pool lies inside the base, so a victim exists when the base has a bank.
  assign lk_has_victim   = |lk_base;
  assign lk_any_unlocked = |lk_unlocked;
  assign lk_vic_way      = lk_vic_way_c;
  assign lk_vic_vec      = lk_vic_vec_c;

  // The victim's fields are picked with the one-hot vector, an AND-OR that
  // needs no encoded way.
  reg [ TE_W-1:0] lk_vic_ent_c;
  reg [ROW_W-1:0] lk_vic_row_c;
  always @* begin
    lk_vic_ent_c = {TE_W{1'b0}};
    lk_vic_row_c = {ROW_W{1'b0}};
    for (b = 0; b < 16; b = b + 1) begin
      lk_vic_ent_c = lk_vic_ent_c | ({TE_W{lk_vic_vec_c[b]}} & lk_ent[TE_W*b+:TE_W]);
      lk_vic_row_c = lk_vic_row_c | ({ROW_W{lk_vic_vec_c[b]}} & lk_rows_s7[ROW_W*b+:ROW_W]);
    end
  end

  assign lk_vic_ent   = lk_vic_ent_c;
  assign lk_vic_row   = lk_vic_row_c;
  // An invalid pool holds no dirty line, so only the other two are checked.
  reg [15:0] lk_valid_dirty;
  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      lk_valid_dirty[b] = lk_valid_c[b] && lk_ent[TE_W*b+BSLC_TE_DIRTY_BIT];
    end
  end

  assign lk_vic_dirty = lk_take_first ? |(lk_vic_first & lk_valid_dirty) :
      !lk_take_inv && |(lk_vic_any & lk_valid_dirty);

endmodule
