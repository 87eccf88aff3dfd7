// Cover points of the ports and registers of the whole block.
`include "bslc_cover.svh"

module bslc_cover_top #(
    parameter int PORTS  = 4,
    parameter int MASTERS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    PORTS*8-1:0] s_axi_arlen,
    input logic [    PORTS*2-1:0] s_axi_arburst,
    input logic [      PORTS-1:0] s_axi_arvalid,
    input logic [    PORTS*2-1:0] s_axi_rresp,
    input logic [      PORTS-1:0] s_axi_rvalid,
    input logic [    PORTS*2-1:0] s_axi_bresp,
    input logic [      PORTS-1:0] s_axi_bvalid,
    input logic [  MASTERS*8-1:0] m_axi_awid,
    input logic [  MASTERS*8-1:0] m_axi_awlen,
    input logic [    MASTERS-1:0] m_axi_awvalid,
    input logic [  MASTERS*8-1:0] m_axi_arlen,
    input logic [    MASTERS-1:0] m_axi_arvalid
);

  localparam string COVER_UNIT = "top";

  function automatic logic any_resp(logic [PORTS*2-1:0] resp, logic [PORTS-1:0] valid,
                                    logic [1:0] code);
    for (int p = 0; p < PORTS; p++) if (valid[p] && resp[2*p+:2] == code) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic any_field(logic [MASTERS*8-1:0] field, logic [MASTERS-1:0] valid,
                                     logic [7:0] value);
    for (int m = 0; m < MASTERS; m++) if (valid[m] && field[8*m+:8] == value) return 1'b1;
    return 1'b0;
  endfunction

  logic incr4;
  always_comb begin
    incr4 = 1'b0;
    for (int p = 0; p < PORTS; p++)
      if (s_axi_arvalid[p] && s_axi_arlen[8*p+:8] == 8'd7 && s_axi_arburst[2*p+:2] == 2'd1)
        incr4 = 1'b1;
  end

  // ERROR ANSWERS AT THE PORTS
  `BSLC_COVER(r_slverr, any_resp(s_axi_rresp, s_axi_rvalid, 2'd2))
  `BSLC_COVER(r_decerr, any_resp(s_axi_rresp, s_axi_rvalid, 2'd3))
  `BSLC_COVER(b_slverr, any_resp(s_axi_bresp, s_axi_bvalid, 2'd2))
  `BSLC_COVER(b_decerr, any_resp(s_axi_bresp, s_axi_bvalid, 2'd3))

  // REVIEW FINDINGS
  `BSLC_COVER(le1_fill_error_write_out, any_field(m_axi_awid, m_axi_awvalid, 8'h41))
  `BSLC_COVER(op5_pass_write_256_beats, any_field(m_axi_awlen, m_axi_awvalid, 8'd255))
  `BSLC_COVER(op9_pass_read_256_beats, any_field(m_axi_arlen, m_axi_arvalid, 8'd255))
  `BSLC_COVER(bu4_incr_four_lines, incr4)

endmodule

module bslc_cover_regs #(
    parameter int SLICES = 4,
    parameter int PARTS  = 16,
    parameter int OCC_W  = 15,
    parameter int PTR_W  = 11
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          blk_init_done,
    input logic                          st_transition,
    input logic [                  15:0] reloc_period,
    input logic                          mnt_valid,
    input logic [                   1:0] mnt_op,
    input logic [                   1:0] mnt_scope,
    input logic [                  33:0] mnt_lo,
    input logic [                  33:0] mnt_hi,
    input logic [SLICES*PARTS*OCC_W-1:0] occ,
    input logic [       PARTS*OCC_W-1:0] cap,
    input logic [        SLICES*PTR_W-1:0] reloc_ptr,
    input logic [            SLICES-1:0] sl_mnt_wb_err,
    input logic [            SLICES-1:0] ev_decc_refetch,
    input logic [            SLICES-1:0] ev_refetch_err,
    input logic [            SLICES-1:0] ev_wb_err,
    input logic [            SLICES-1:0] ev_poison_ovf,
    input logic [            SLICES-1:0] ev_fill_loss,
    input logic [            SLICES-1:0] sl_loss
);

  localparam string COVER_UNIT = "regs";
  localparam int KEY_WAIT = 2000;  // cycles out of reset without a first key

  int unsigned wait_cycles;
  logic [SLICES*PTR_W-1:0] reloc_ptr_q;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      wait_cycles <= 0;
      reloc_ptr_q <= '0;
    end else begin
      if (!blk_init_done && wait_cycles <= KEY_WAIT) wait_cycles <= wait_cycles + 1;
      reloc_ptr_q <= reloc_ptr;
    end

  logic at_cap;
  logic ptr_wrap;
  always_comb begin
    at_cap = 1'b0;
    for (int s = 0; s < SLICES; s++)
      for (int p = 0; p < PARTS; p++)
        if (cap[OCC_W*p+:OCC_W] != '0 &&
            occ[OCC_W*(PARTS*s+p)+:OCC_W] >= cap[OCC_W*p+:OCC_W])
          at_cap = 1'b1;
    ptr_wrap = 1'b0;
    for (int s = 0; s < SLICES; s++)
      if (reloc_ptr_q[PTR_W*s+:PTR_W] != '0 && reloc_ptr[PTR_W*s+:PTR_W] == '0) ptr_wrap = 1'b1;
  end

  // The slices take a range by the array walk from 1,024 groups of four lines
  // on, one line of each group per slice.
  wire [31:0] mnt_span = mnt_hi[33:2] - mnt_lo[33:2];

  // RELOCATION PERIOD
  `BSLC_COVER(reloc_period_0, st_transition && reloc_period == 16'd0)
  `BSLC_COVER(reloc_period_1, st_transition && reloc_period == 16'd1)
  `BSLC_COVER(reloc_period_65535, st_transition && reloc_period == 16'hFFFF)

  // MAINTENANCE KIND AND SCOPE, OUTSIDE AND INSIDE A TRANSITION
  `BSLC_COVER(mnt_clean_range, mnt_valid && mnt_op == 2'd1 && mnt_scope == 2'd0 && !st_transition)
  `BSLC_COVER(mnt_clean_part, mnt_valid && mnt_op == 2'd1 && mnt_scope == 2'd1 && !st_transition)
  `BSLC_COVER(mnt_clean_all, mnt_valid && mnt_op == 2'd1 && mnt_scope == 2'd2 && !st_transition)
  `BSLC_COVER(mnt_inval_range, mnt_valid && mnt_op == 2'd2 && mnt_scope == 2'd0 && !st_transition)
  `BSLC_COVER(mnt_inval_part, mnt_valid && mnt_op == 2'd2 && mnt_scope == 2'd1 && !st_transition)
  `BSLC_COVER(mnt_inval_all, mnt_valid && mnt_op == 2'd2 && mnt_scope == 2'd2 && !st_transition)
  `BSLC_COVER(mnt_cinv_range, mnt_valid && mnt_op == 2'd3 && mnt_scope == 2'd0 && !st_transition)
  `BSLC_COVER(mnt_cinv_part, mnt_valid && mnt_op == 2'd3 && mnt_scope == 2'd1 && !st_transition)
  `BSLC_COVER(mnt_cinv_all, mnt_valid && mnt_op == 2'd3 && mnt_scope == 2'd2 && !st_transition)
  `BSLC_COVER(mnt_clean_range_rekey, mnt_valid && mnt_op == 2'd1 && mnt_scope == 2'd0 && st_transition)
  `BSLC_COVER(mnt_clean_part_rekey, mnt_valid && mnt_op == 2'd1 && mnt_scope == 2'd1 && st_transition)
  `BSLC_COVER(mnt_clean_all_rekey, mnt_valid && mnt_op == 2'd1 && mnt_scope == 2'd2 && st_transition)
  `BSLC_COVER(mnt_inval_range_rekey, mnt_valid && mnt_op == 2'd2 && mnt_scope == 2'd0 && st_transition)
  `BSLC_COVER(mnt_inval_part_rekey, mnt_valid && mnt_op == 2'd2 && mnt_scope == 2'd1 && st_transition)
  `BSLC_COVER(mnt_inval_all_rekey, mnt_valid && mnt_op == 2'd2 && mnt_scope == 2'd2 && st_transition)
  `BSLC_COVER(mnt_cinv_range_rekey, mnt_valid && mnt_op == 2'd3 && mnt_scope == 2'd0 && st_transition)
  `BSLC_COVER(mnt_cinv_part_rekey, mnt_valid && mnt_op == 2'd3 && mnt_scope == 2'd1 && st_transition)
  `BSLC_COVER(mnt_cinv_all_rekey, mnt_valid && mnt_op == 2'd3 && mnt_scope == 2'd2 && st_transition)

  // CAPS, ERROR EVENTS AND REVIEW FINDINGS
  `BSLC_COVER(part_at_cap, at_cap)
  `BSLC_COVER(err_refetch_response, |ev_refetch_err)
  `BSLC_COVER(err_writeback_response, |ev_wb_err)
  `BSLC_COVER(err_poison_table_overflow, |ev_poison_ovf)
  `BSLC_COVER(err_fill_write_out_lost, |ev_fill_loss)
  `BSLC_COVER(lost_data_flag, |sl_loss)
  `BSLC_COVER(le3_clean_line_refetch, |ev_decc_refetch)
  `BSLC_COVER(le6_clean_writeback_error, |sl_mnt_wb_err)
  `BSLC_COVER(le8_first_key_late, wait_cycles == KEY_WAIT)
  `BSLC_COVER(bu7_range_above_1024_lines_per_slice,
              mnt_valid && mnt_scope == 2'd0 && mnt_hi >= mnt_lo && mnt_span >= 32'd1024)
  `BSLC_COVER(reloc_ptr_wrap, ptr_wrap)

endmodule

module bslc_cover_port (
    input logic clk,
    input logic rst_n,
    input logic pass_beat,
    input logic slice_line,
    input logic line_ahead_open
);

  localparam string COVER_UNIT = "port";

  `BSLC_COVER(corner_later_line_answers_first, slice_line && line_ahead_open)
  `BSLC_COVER(op4_pass_beat_beside_slice_line, pass_beat && slice_line)

endmodule

module bslc_cover_ptb (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] free_pairs,
    input logic       pt_rvalid,
    input logic [1:0] pt_rresp
);

  localparam string COVER_UNIT = "pass";

  `BSLC_COVER(op9_pass_buffer_full, free_pairs == 8'd0)
  `BSLC_COVER(err_pass_read_response, pt_rvalid && pt_rresp[1])

endmodule

module bslc_cover_pass_write (
    input logic       clk,
    input logic       rst_n,
    input logic       pt_bvalid,
    input logic [1:0] pt_bresp
);

  localparam string COVER_UNIT = "pass";

  `BSLC_COVER(err_pass_write_response, pt_bvalid && pt_bresp[1])

endmodule

// BINDS
// A name that the bound unit does not declare would become an undriven
// implicit net, so implicit nets are off here.
`default_nettype none

bind bslc_top bslc_cover_top u_cover_top (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_bvalid (s_axi_bvalid),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid)
);

bind bslc_regs bslc_cover_regs u_cover_regs (
    .clk            (clk),
    .rst_n          (rst_n),
    .blk_init_done  (blk_init_done),
    .st_transition  (st_transition),
    .reloc_period   (regs_reloc_period_q),
    .mnt_valid      (mnt_valid),
    .mnt_op         (mnt_op),
    .mnt_scope      (mnt_scope),
    .mnt_lo         (mnt_lo),
    .mnt_hi         (mnt_hi),
    .occ            (occ),
    .cap            (cfg_part_cap_slice),
    .reloc_ptr      (sl_reloc_ptr),
    .sl_mnt_wb_err  (sl_mnt_wb_err),
    .ev_decc_refetch(ev_decc_refetch),
    .ev_refetch_err (ev_refetch_err),
    .ev_wb_err      (ev_wb_err),
    .ev_poison_ovf  (ev_poison_ovf),
    .ev_fill_loss   (ev_fill_loss),
    .sl_loss        (sl_loss)
);

bind bslc_port_rob bslc_cover_port u_cover_port (
    .clk             (clk),
    .rst_n           (rst_n),
    .pass_beat       (rdc_iss_valid && rdc_iss_pass),
    .slice_line      (rob_we),
    .line_ahead_open (rob_waddr != rob_free_slot && !rob_filled_q[rob_waddr - 7'd1] &&
                      !rob_drained_q[rob_waddr - 7'd1])
);

bind bslc_port_ptb bslc_cover_ptb u_cover_ptb (
    .clk       (clk),
    .rst_n     (rst_n),
    .free_pairs(ptb_free_pairs),
    .pt_rvalid (pt_rvalid),
    .pt_rresp  (pt_rresp)
);

bind bslc_port_wr_ctl bslc_cover_pass_write u_cover_pass_write (
    .clk      (clk),
    .rst_n    (rst_n),
    .pt_bvalid(pt_bvalid),
    .pt_bresp (pt_bresp)
);

`default_nettype wire
