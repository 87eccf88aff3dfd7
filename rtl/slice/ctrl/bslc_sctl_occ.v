// Per-partition occupancy counters of one slice, kept from the owner record of each location.
module bslc_sctl_occ #(
    parameter BANKS = 16
) (
    input clk,
    input rst_n,

    // tag writes at S8, with the owner each location had and the one it gets
    input [   BANKS-1:0] occ_we,
    input [BANKS*5-1:0]  occ_old,
    input [BANKS*5-1:0]  occ_new,

    output [16*15-1:0] occ
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg [BSLC_OCC_W-1:0] occ_count_q[0:BSLC_PARTS-1];

  integer p;
  integer b;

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

  // CHANGE PER PARTITION
  // An owner record is a valid bit above a partition number. The signed
  // change of each counter is formed first, so each counter takes one adder.
  reg [31:0] occ_inc_vec;
  reg [31:0] occ_dec_vec;
  reg [ 6:0] occ_delta  [0:BSLC_PARTS-1];
  always @* begin
    for (p = 0; p < BSLC_PARTS; p = p + 1) begin
      occ_inc_vec = 32'd0;
      occ_dec_vec = 32'd0;
      for (b = 0; b < BANKS; b = b + 1) begin
        occ_inc_vec[b] = occ_we[b] && (occ_new[5*b+:5] == {1'b1, p[3:0]});
        occ_dec_vec[b] = occ_we[b] && (occ_old[5*b+:5] == {1'b1, p[3:0]});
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

  genvar g;
  generate
    for (g = 0; g < BSLC_PARTS; g = g + 1) begin : g_out
      assign occ[BSLC_OCC_W*g+:BSLC_OCC_W] = occ_count_q[g];
    end
  endgenerate

endmodule
