// Owner records beside the tag banks and the per-partition occupancy counters of one slice.
module bslc_sctl_occ #(
    parameter BANKS = 16,
    parameter ROWS  = 1024,
    parameter ROW_W = 10
) (
    input clk,
    input rst_n,

    // tag clear after reset
    input             init_busy,
    input [ROW_W-1:0] init_row,

    // record read beside the tag read at S5
    input                   rec_re_s5,
    input [BANKS*ROW_W-1:0] rec_rows_s5,

    // records and stored tag owners at S7
    input                    rec_valid_s7,
    input  [BANKS*ROW_W-1:0] rec_rows_s7,
    input  [    BANKS*5-1:0] tag_owner_s7,
    output [    BANKS*5-1:0] rec_owner_s7,

    // tag writes at S8, with the owner each location had and the one it gets
    input [      BANKS-1:0] occ_we,
    input [BANKS*ROW_W-1:0] occ_waddr,
    input [    BANKS*5-1:0] occ_old,
    input [    BANKS*5-1:0] occ_new,
    input [BANKS*ROW_W-1:0] rec_rows_s8,
    input                   tag_err_s8,

    // record error report
    output             rec_err_valid,
    output [      4:0] rec_err_bank,
    output [ROW_W-1:0] rec_err_row,

    output [16*15-1:0] occ
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OWN_W = 5;
  localparam REC_W = OWN_W + 1;

  integer p;
  integer b;

  // OWNER RECORDS
  // A record is a valid bit above a partition number, with even parity on
  // top. The cleared record of an empty location is all zero.
  wire [BANKS-1:0] rec_bad_s7;
  reg [BANKS-1:0] rec_fix_s8_q;
  reg [BANKS*OWN_W-1:0] rec_fix_owner_s8_q;

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire [REC_W-1:0] bank_rec_s7;
      wire [OWN_W-1:0] bank_new = occ_new[OWN_W*g+:OWN_W];
      wire [OWN_W-1:0] bank_fix = rec_fix_owner_s8_q[OWN_W*g+:OWN_W];

      // A record that failed is written alone when its tag entry is not.
      wire bank_fix_we = rec_fix_s8_q[g] && !occ_we[g] && !tag_err_s8;
      wire bank_we = init_busy || occ_we[g] || bank_fix_we;
      wire [ROW_W-1:0] bank_waddr = init_busy ? init_row :
          occ_we[g] ? occ_waddr[ROW_W*g+:ROW_W] : rec_rows_s8[ROW_W*g+:ROW_W];
      wire [OWN_W-1:0] bank_owner = init_busy ? {OWN_W{1'b0}} : occ_we[g] ? bank_new : bank_fix;
      wire [REC_W-1:0] bank_wdata = {^bank_owner, bank_owner};

      bslc_ram_1r1w #(
          .WIDTH(REC_W),
          .DEPTH(ROWS)
      ) u_owner_ram (
          .clk  (clk),
          .we   (bank_we),
          .waddr(bank_waddr),
          .wdata(bank_wdata),
          .re   (rec_re_s5),
          .raddr(rec_rows_s5[ROW_W*g+:ROW_W]),
          .rdata(bank_rec_s7)
      );

      // A failed record gives way to the owner stored in the tag entry.
      assign rec_bad_s7[g] = rec_valid_s7 && ^bank_rec_s7;
      assign rec_owner_s7[OWN_W*g+:OWN_W] = (^bank_rec_s7) ? tag_owner_s7[OWN_W*g+:OWN_W] :
          bank_rec_s7[OWN_W-1:0];
    end
  endgenerate

  // RECORD ERROR REPORT
  // The lowest failing bank is reported. Its row is taken at S7, so the
  // report leaves from registers.
  reg [      4:0] rec_bank_s7;
  reg [ROW_W-1:0] rec_row_s7;
  always @* begin
    rec_bank_s7 = 5'd0;
    rec_row_s7  = {ROW_W{1'b0}};
    for (b = BANKS - 1; b >= 0; b = b - 1) begin
      if (rec_bad_s7[b]) begin
        rec_bank_s7 = b[4:0];
        rec_row_s7  = rec_rows_s7[ROW_W*b+:ROW_W];
      end
    end
  end

  reg             rec_err_valid_q;
  reg [      4:0] rec_err_bank_q;
  reg [ROW_W-1:0] rec_err_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_err_valid_q <= 1'b0;
      rec_fix_s8_q    <= {BANKS{1'b0}};
    end else begin
      rec_err_valid_q <= |rec_bad_s7;
      rec_fix_s8_q    <= rec_bad_s7;
    end
  end

  always @(posedge clk) begin
    rec_err_bank_q     <= rec_bank_s7;
    rec_err_row_q      <= rec_row_s7;
    rec_fix_owner_s8_q <= tag_owner_s7;
  end

  assign rec_err_valid = rec_err_valid_q;
  assign rec_err_bank  = rec_err_bank_q;
  assign rec_err_row   = rec_err_row_q;

  // OCCUPANCY COUNTERS
  reg [BSLC_OCC_W-1:0] occ_count_q[0:BSLC_PARTS-1];

  // Population count of up to 32 banks as a tree of group sums.
  function [5:0] count_banks;
    input [31:0] bits;
    reg [23:0] quad;
    reg [15:0] pair;
    integer k;
    begin
      for (k = 0; k < 8; k = k + 1) begin
        quad[3*k+:3] = {2'd0, bits[4*k]} + {2'd0, bits[4*k+1]} + {2'd0, bits[4*k+2]} +
            {2'd0, bits[4*k+3]};
      end
      for (k = 0; k < 4; k = k + 1) begin
        pair[4*k+:4] = {1'b0, quad[6*k+:3]} + {1'b0, quad[6*k+3+:3]};
      end
      count_banks = ({2'd0, pair[3:0]} + {2'd0, pair[7:4]}) +
          ({2'd0, pair[11:8]} + {2'd0, pair[15:12]});
    end
  endfunction

  // The signed change of each counter is formed first, so each counter
  // takes one adder.
  reg [31:0] occ_inc_vec;
  reg [31:0] occ_dec_vec;
  reg [6:0] occ_delta[0:BSLC_PARTS-1];
  always @* begin
    for (p = 0; p < BSLC_PARTS; p = p + 1) begin
      occ_inc_vec = 32'd0;
      occ_dec_vec = 32'd0;
      for (b = 0; b < BANKS; b = b + 1) begin
        occ_inc_vec[b] = occ_we[b] && (occ_new[OWN_W*b+:OWN_W] == {1'b1, p[3:0]});
        occ_dec_vec[b] = occ_we[b] && (occ_old[OWN_W*b+:OWN_W] == {1'b1, p[3:0]});
      end
      occ_delta[p] = {1'b0, count_banks(occ_inc_vec)} - {1'b0, count_banks(occ_dec_vec)};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < BSLC_PARTS; p = p + 1) begin
        occ_count_q[p] <= {BSLC_OCC_W{1'b0}};
      end
    end else begin
      for (p = 0; p < BSLC_PARTS; p = p + 1) begin
        occ_count_q[p] <= occ_count_q[p] + {{(BSLC_OCC_W - 7) {occ_delta[p][6]}}, occ_delta[p]};
      end
    end
  end

  generate
    for (g = 0; g < BSLC_PARTS; g = g + 1) begin : g_out
      assign occ[BSLC_OCC_W*g+:BSLC_OCC_W] = occ_count_q[g];
    end
  endgenerate

endmodule
