// Tag repair table: locations whose repair is pending or did not hold.
module bslc_sctl_decide_repair #(
    parameter BANKS      = 16,
    parameter RSETS      = 16,  // banks of one row select share a row
    parameter ROW_W      = 10,
    parameter MSHRS      = 64,
    parameter WBTS       = 64,
    parameter TRACKERS   = 16,
    parameter TRK_W      = 4,
    parameter MNT_BANK_W = 4
) (
    input clk,
    input rst_n,

    // op and rows read at S6, and the state of its locations at S7
    input  [      103:0] op_s6,
    input  [RSETS*ROW_W-1:0] rows_s6,
    output reg [  BANKS-1:0] retired_s7,  // retired, or excluded for the op
    output reg [  BANKS-1:0] repaired_s7,
    output               limit_s7,     // the op is past its repeat limit

    // lookup at S8 and its reported tag error
    input             valid_s8,
    input [      1:0] act_s8,
    input [      4:0] retry_slot_s8,
    input [BANKS-1:0] err_s8,
    input             upd_s8,
    input [      4:0] upd_bank_s8,
    input [ROW_W-1:0] upd_row_s8,
    input             upd_retire_s8
);

  localparam ENTRIES = 4;
  localparam SET_BANKS = BANKS / RSETS;

  localparam [1:0] REP_FREE = 2'd0;
  localparam [1:0] REP_REPAIRED = 2'd1;
  localparam [1:0] REP_RETIRED = 2'd2;

  integer e;
  integer b;

  reg [  2*ENTRIES-1:0] rep_state_q;
  reg [  5*ENTRIES-1:0] rep_bank_q;
  reg [ROW_W*ENTRIES-1:0] rep_row_q;
  reg [    ENTRIES-1:0] rep_match_s7_q;
  reg [    ENTRIES-1:0] rep_match_s8_q;
  reg [      BANKS-1:0] rep_excl_s7_q;
  reg [      BANKS-1:0] rep_excl_s8_q;

  // REPEAT LIMIT
  wire [BANKS-1:0] rep_excl_s6;
  wire             rep_limit_s8;

  bslc_sctl_decide_limit #(
      .BANKS     (BANKS),
      .MSHRS     (MSHRS),
      .WBTS      (WBTS),
      .TRACKERS  (TRACKERS),
      .TRK_W     (TRK_W),
      .MNT_BANK_W(MNT_BANK_W)
  ) u_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .op_s6        (op_s6),
      .excl_s6      (rep_excl_s6),
      .limit_s7     (limit_s7),
      .valid_s8     (valid_s8),
      .act_s8       (act_s8),
      .retry_slot_s8(retry_slot_s8),
      .err_s8       (upd_s8),
      .err_bank_s8  (upd_bank_s8),
      .err_retire_s8(upd_retire_s8),
      .limit_s8     (rep_limit_s8)
  );

  // S6 COMPARE
  // Each entry picks the row of its own bank and compares it once, and the
  // bank decode spreads the result over the bank vectors.
  reg [ENTRIES-1:0] rep_match_s6;
  reg [ROW_W-1:0] rep_sel_row;
  reg [BANKS-1:0] rep_retired_s6;
  reg [BANKS-1:0] rep_repaired_s6;
  always @* begin
    rep_retired_s6  = {BANKS{1'b0}};
    rep_repaired_s6 = {BANKS{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      rep_sel_row = {ROW_W{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        if (rep_bank_q[5*e+:5] == b[4:0]) begin
          rep_sel_row = rows_s6[ROW_W*(b/SET_BANKS)+:ROW_W];
        end
      end
      rep_match_s6[e] = (rep_state_q[2*e+:2] != REP_FREE) && (rep_sel_row == rep_row_q[ROW_W*e+:ROW_W]);
      for (b = 0; b < BANKS; b = b + 1) begin
        if (rep_match_s6[e] && (rep_bank_q[5*e+:5] == b[4:0])) begin
          rep_retired_s6[b]  = rep_retired_s6[b] || (rep_state_q[2*e+:2] == REP_RETIRED);
          rep_repaired_s6[b] = rep_repaired_s6[b] || (rep_state_q[2*e+:2] == REP_REPAIRED);
        end
      end
    end
  end

  // S8 UPDATE
  // A new location takes a free entry, then a repaired one, and never a
  // retired one. A lookup that read a repaired location without an error
  // frees it.
  reg [ENTRIES-1:0] rep_found;
  reg [ENTRIES-1:0] rep_free_pick;
  reg [ENTRIES-1:0] rep_reuse_pick;
  reg [ENTRIES-1:0] rep_clean;
  reg               rep_free_any;
  reg               rep_reuse_any;
  reg               rep_bank_err;
  reg               rep_bank_excl;  // excluded banks were not read
  always @* begin
    rep_free_any  = 1'b0;
    rep_reuse_any = 1'b0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      rep_found[e] = (rep_state_q[2*e+:2] != REP_FREE) &&
          (rep_bank_q[5*e+:5] == upd_bank_s8) && (rep_row_q[ROW_W*e+:ROW_W] == upd_row_s8);
      rep_free_pick[e] = (rep_state_q[2*e+:2] == REP_FREE) && !rep_free_any;
      rep_free_any = rep_free_any || (rep_state_q[2*e+:2] == REP_FREE);
      rep_reuse_pick[e] = (rep_state_q[2*e+:2] == REP_REPAIRED) && !rep_reuse_any;
      rep_reuse_any = rep_reuse_any || (rep_state_q[2*e+:2] == REP_REPAIRED);
      rep_bank_err  = 1'b0;
      rep_bank_excl = 1'b0;
      for (b = 0; b < BANKS; b = b + 1) begin
        if (rep_bank_q[5*e+:5] == b[4:0]) begin
          rep_bank_err  = err_s8[b];
          rep_bank_excl = rep_excl_s8_q[b];
        end
      end
      rep_clean[e] = valid_s8 && rep_match_s8_q[e] && (rep_state_q[2*e+:2] == REP_REPAIRED) &&
          !rep_bank_err && !rep_bank_excl;
    end
  end

  wire               rep_hit = |rep_found;
  // Past the repeat limit a location that is not in the table stays out of
  // it, and the op excludes it instead.
  wire               rep_keep_out = rep_limit_s8 && upd_retire_s8;
  wire [ENTRIES-1:0] rep_alloc = (upd_s8 && !rep_hit && !rep_keep_out) ?
      (rep_free_any ? rep_free_pick : rep_reuse_pick) : {ENTRIES{1'b0}};
  // The table follows what S7 wrote. A location that S7 repaired again
  // stays repaired, and one that it invalidated is retired even when its
  // entry was taken by another location meanwhile.
  wire [ENTRIES-1:0] rep_retire = (upd_s8 && upd_retire_s8) ? rep_found : {ENTRIES{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_state_q    <= {(2 * ENTRIES) {1'b0}};
      rep_bank_q     <= {(5 * ENTRIES) {1'b0}};
      rep_row_q      <= {(ROW_W * ENTRIES) {1'b0}};
      rep_match_s7_q <= {ENTRIES{1'b0}};
      rep_match_s8_q <= {ENTRIES{1'b0}};
      retired_s7     <= {BANKS{1'b0}};
      rep_excl_s7_q  <= {BANKS{1'b0}};
      rep_excl_s8_q  <= {BANKS{1'b0}};
      repaired_s7    <= {BANKS{1'b0}};
    end else begin
      // A match taken before an entry changed no longer names its location.
      rep_match_s7_q <= rep_match_s6 & ~rep_alloc;
      rep_match_s8_q <= rep_match_s7_q & ~rep_alloc;
      // An excluded bank reads as a retired one, from the same register.
      retired_s7     <= rep_retired_s6 | rep_excl_s6;
      rep_excl_s7_q  <= rep_excl_s6;
      rep_excl_s8_q  <= rep_excl_s7_q;
      repaired_s7    <= rep_repaired_s6;
      for (e = 0; e < ENTRIES; e = e + 1) begin
        if (rep_alloc[e]) begin
          rep_state_q[2*e+:2]       <= upd_retire_s8 ? REP_RETIRED : REP_REPAIRED;
          rep_bank_q[5*e+:5]        <= upd_bank_s8;
          rep_row_q[ROW_W*e+:ROW_W] <= upd_row_s8;
        end else if (rep_retire[e]) begin
          rep_state_q[2*e+:2] <= REP_RETIRED;
        end else if (rep_clean[e]) begin
          rep_state_q[2*e+:2] <= REP_FREE;
        end
      end
    end
  end

endmodule
