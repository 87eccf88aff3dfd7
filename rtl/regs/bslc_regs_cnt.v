// Per-partition hit, miss and occupancy counters with one read port.
module bslc_regs_cnt (
    clk,
    rst_n,
    ev_hit_valid,
    ev_hit_part,
    ev_miss_valid,
    ev_miss_part,
    occ,
    cnt_rd_part,
    cnt_rd_hit,
    cnt_rd_miss,
    cnt_rd_occ
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = BSLC_NUM_SLICES;
  localparam NP = BSLC_PARTS;
  localparam CNT_W = 32;
  localparam INC_W = 3;

  input clk;
  input rst_n;

  // slice events, slice s in field s
  input [NS-1:0] ev_hit_valid;
  input [NS*BSLC_PART_W-1:0] ev_hit_part;
  input [NS-1:0] ev_miss_valid;
  input [NS*BSLC_PART_W-1:0] ev_miss_part;
  input [NS*NP*BSLC_OCC_W-1:0] occ;

  input [BSLC_PART_W-1:0] cnt_rd_part;
  output [CNT_W-1:0] cnt_rd_hit;
  output [CNT_W-1:0] cnt_rd_miss;
  output [BSLC_OCC_TOTAL_W-1:0] cnt_rd_occ;

  // PER-PARTITION INCREMENTS
  // Increments are counted from the slice events and registered ahead of the
  // 32-bit adders.
  function [INC_W-1:0] count_part;
    input [NS-1:0] valid;
    input [NS*BSLC_PART_W-1:0] part;
    input [BSLC_PART_W-1:0] want;
    integer k;
    begin
      count_part = {INC_W{1'b0}};
      for (k = 0; k < NS; k = k + 1) begin
        if (valid[k] && part[k*BSLC_PART_W+:BSLC_PART_W] == want) begin
          count_part = count_part + {{(INC_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  endfunction

  function [BSLC_OCC_TOTAL_W-1:0] sum_occ;
    input [NS*NP*BSLC_OCC_W-1:0] slice_occ;
    input integer part;
    integer k;
    begin
      sum_occ = {BSLC_OCC_TOTAL_W{1'b0}};
      for (k = 0; k < NS; k = k + 1) begin
        sum_occ = sum_occ + {{(BSLC_OCC_TOTAL_W - BSLC_OCC_W) {1'b0}},
                             slice_occ[(k*NP+part)*BSLC_OCC_W+:BSLC_OCC_W]};
      end
    end
  endfunction

  wire [           INC_W-1:0] cnt_hit_inc [0:NP-1];
  wire [           INC_W-1:0] cnt_miss_inc[0:NP-1];
  wire [BSLC_OCC_TOTAL_W-1:0] cnt_occ_sum [0:NP-1];

  genvar q;
  generate
    for (q = 0; q < NP; q = q + 1) begin : g_part_inc
      localparam [BSLC_PART_W-1:0] PART_ID = q;
      assign cnt_hit_inc[q]  = count_part(ev_hit_valid, ev_hit_part, PART_ID);
      assign cnt_miss_inc[q] = count_part(ev_miss_valid, ev_miss_part, PART_ID);
      assign cnt_occ_sum[q]  = sum_occ(occ, q);
    end
  endgenerate

  // COUNTERS
  // Hit and miss counts wrap at 32 bits.
  reg [           INC_W-1:0] cnt_hit_inc_q [0:NP-1];
  reg [           INC_W-1:0] cnt_miss_inc_q[0:NP-1];
  reg [           CNT_W-1:0] cnt_hit_q     [0:NP-1];
  reg [           CNT_W-1:0] cnt_miss_q    [0:NP-1];
  reg [BSLC_OCC_TOTAL_W-1:0] cnt_occ_q     [0:NP-1];

  always @(posedge clk or negedge rst_n) begin : b_counters
    integer j;
    if (!rst_n) begin
      for (j = 0; j < NP; j = j + 1) begin
        cnt_hit_inc_q[j]  <= {INC_W{1'b0}};
        cnt_miss_inc_q[j] <= {INC_W{1'b0}};
        cnt_hit_q[j]      <= {CNT_W{1'b0}};
        cnt_miss_q[j]     <= {CNT_W{1'b0}};
        cnt_occ_q[j]      <= {BSLC_OCC_TOTAL_W{1'b0}};
      end
    end else begin
      for (j = 0; j < NP; j = j + 1) begin
        cnt_hit_inc_q[j]  <= cnt_hit_inc[j];
        cnt_miss_inc_q[j] <= cnt_miss_inc[j];
        cnt_hit_q[j]      <= cnt_hit_q[j] + {{(CNT_W - INC_W) {1'b0}}, cnt_hit_inc_q[j]};
        cnt_miss_q[j]     <= cnt_miss_q[j] + {{(CNT_W - INC_W) {1'b0}}, cnt_miss_inc_q[j]};
        cnt_occ_q[j]      <= cnt_occ_sum[j];
      end
    end
  end

  // READ PORT
  assign cnt_rd_hit  = cnt_hit_q[cnt_rd_part];
  assign cnt_rd_miss = cnt_miss_q[cnt_rd_part];
  assign cnt_rd_occ  = cnt_occ_q[cnt_rd_part];

endmodule
