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

  // An owner record is a valid bit above a partition number.
  reg [4:0] occ_inc_count[0:BSLC_PARTS-1];
  reg [4:0] occ_dec_count[0:BSLC_PARTS-1];
  always @* begin
    for (p = 0; p < BSLC_PARTS; p = p + 1) begin
      occ_inc_count[p] = 5'd0;
      occ_dec_count[p] = 5'd0;
      for (b = 0; b < BANKS; b = b + 1) begin
        if (occ_we[b] && (occ_new[5*b+:5] == {1'b1, p[3:0]})) begin
          occ_inc_count[p] = occ_inc_count[p] + 5'd1;
        end
        if (occ_we[b] && (occ_old[5*b+:5] == {1'b1, p[3:0]})) begin
          occ_dec_count[p] = occ_dec_count[p] + 5'd1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < BSLC_PARTS; p = p + 1) begin
        occ_count_q[p] <= {BSLC_OCC_W{1'b0}};
      end
    end else begin
      for (p = 0; p < BSLC_PARTS; p = p + 1) begin
        occ_count_q[p] <= occ_count_q[p] + {{(BSLC_OCC_W - 5) {1'b0}}, occ_inc_count[p]} -
            {{(BSLC_OCC_W - 5) {1'b0}}, occ_dec_count[p]};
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
