// Reverse-pointer access of the decoupled build: evict-pass read at I1 and commit write at S8.
module bslc_sctl_rptr #(
    parameter DENT_W = 14,
    parameter RPI_W  = 24
) (
    input clk,
    input rst_n,

    // evict-pass read, decoded at I3
    input               rp_rd_valid_i1,
    input  [DENT_W-1:0] rp_rd_dent_i1,
    output              rp_ram_re,
    output [DENT_W-1:0] rp_ram_raddr,
    input  [      21:0] rp_ram_rdata,
    output [ RPI_W-1:0] rptr_i3,

    // commit write
    input               rp_we_s8,
    input  [DENT_W-1:0] rp_waddr_s8,
    input  [      15:0] rp_wdata_s8,
    output              rp_ram_we,
    output [DENT_W-1:0] rp_ram_waddr,
    output [      21:0] rp_ram_wdata
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RP_W = BSLC_RP_W;
  localparam CHECK_W = BSLC_RP_CHECK_W;

  // READ
  // The RAM answers two cycles after the read, with the op at I3. Only ops
  // that read are given a decoded pointer, so other ops carry zero.
  reg rptr_rd_i2_q;
  reg rptr_rd_i3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rptr_rd_i2_q <= 1'b0;
      rptr_rd_i3_q <= 1'b0;
    end else begin
      rptr_rd_i2_q <= rp_rd_valid_i1;
      rptr_rd_i3_q <= rptr_rd_i2_q;
    end
  end

  assign rp_ram_re    = rp_rd_valid_i1;
  assign rp_ram_raddr = rp_rd_dent_i1;

  // DECODE
  wire [   RP_W-1:0] rptr_corr_i3;
  wire               rptr_single_i3;
  wire               rptr_double_i3;
  wire [CHECK_W-1:0] rptr_syndrome_i3;

  bslc_secded_dec #(
      .DATA_W (RP_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data      (rp_ram_rdata[RP_W-1:0]),
      .check     (rp_ram_rdata[RP_W+:CHECK_W]),
      .data_corr (rptr_corr_i3),
      .err_single(rptr_single_i3),
      .err_double(rptr_double_i3),
      .syndrome  (rptr_syndrome_i3)
  );

  wire [RPI_W-1:0] rptr_info_i3 = {
    rptr_double_i3, rptr_single_i3, rptr_syndrome_i3, rptr_corr_i3
  };

  assign rptr_i3 = rptr_rd_i3_q ? rptr_info_i3 : {RPI_W{1'b0}};

  // ENCODE
  wire [CHECK_W-1:0] rptr_check_s8;

  bslc_secded_enc #(
      .DATA_W (RP_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (rp_wdata_s8),
      .check(rptr_check_s8)
  );

  assign rp_ram_we    = rp_we_s8;
  assign rp_ram_waddr = rp_waddr_s8;
  assign rp_ram_wdata = {rptr_check_s8, rp_wdata_s8};

endmodule
