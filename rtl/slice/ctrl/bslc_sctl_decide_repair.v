// Tag repair table: locations whose repair is pending or did not hold.
module bslc_sctl_decide_repair #(
    parameter BANKS = 16,
    parameter RSETS = 16,  // banks of one row select share a row
    parameter ROW_W = 10
) (
    input clk,
    input rst_n,

    // rows read by the op at S6, and the state of its locations at S7
    input      [RSETS*ROW_W-1:0] rows_s6,
    output reg [      BANKS-1:0] retired_s7,
    output reg [      BANKS-1:0] repaired_s7,

    // lookup at S8 and its reported tag error
    input             valid_s8,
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
      rep_bank_err = 1'b0;
      for (b = 0; b < BANKS; b = b + 1) begin
        if (rep_bank_q[5*e+:5] == b[4:0]) begin
          rep_bank_err = err_s8[b];
        end
      end
      rep_clean[e] = valid_s8 && rep_match_s8_q[e] && (rep_state_q[2*e+:2] == REP_REPAIRED) &&
          !rep_bank_err;
    end
  end

  wire               rep_hit = |rep_found;
  wire [ENTRIES-1:0] rep_alloc = (upd_s8 && !rep_hit) ?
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
      repaired_s7    <= {BANKS{1'b0}};
    end else begin
      // A match taken before an entry changed no longer names its location.
      rep_match_s7_q <= rep_match_s6 & ~rep_alloc;
      rep_match_s8_q <= rep_match_s7_q & ~rep_alloc;
      retired_s7     <= rep_retired_s6;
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
