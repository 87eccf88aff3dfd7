module bslc_regs_chk #(
    parameter int IRQ_W = 7,
    parameter int NS = 4,
    parameter int NP = 16,
    parameter int SEL_W = 11
) (
    input logic             clk,
    input logic             rst_n,
    input logic             irq,
    input logic [IRQ_W-1:0] regs_irq_status,
    input logic [IRQ_W-1:0] regs_irq_enable,
    input logic             regs_wr_irq_status,
    input logic             regs_wr_loss,
    input logic             regs_wr_ecc_info,
    input logic [     31:0] regs_set_bits,
    input logic [   NS-1:0] cfg_loss_clear,
    input logic [     31:0] regs_ecc_corr,
    input logic [     31:0] regs_ecc_uncorr,
    input logic [     15:0] regs_ecc_info,
    input logic [     14:0] regs_ecc_loc,
    input logic [     33:0] regs_ecc_line,
    input logic             regs_access,
    input logic             regs_ready_q,
    input logic [SEL_W-1:0] regs_sel_q,
    input logic [SEL_W-1:0] regs_dec,
    input logic [   NP-1:0] regs_sel_weight_q,
    input logic [   NP-1:0] regs_dec_weight,
    input logic [   NP-1:0] regs_sel_cap_q,
    input logic [   NP-1:0] regs_dec_cap,
    input logic             regs_pslverr_q,
    input logic             regs_error
);

  int fails;

  // REGISTERED DECODE
  // PADDR and PWRITE hold from the setup phase through the access phase, so
  // the selects and the error taken in the setup phase match a decode of the
  // access phase.
  a_decode_registered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_access && regs_ready_q |->
                   regs_sel_q == regs_dec && regs_sel_weight_q == regs_dec_weight &&
                   regs_sel_cap_q == regs_dec_cap && regs_pslverr_q == regs_error)
  else begin
    fails++;
    $error("a_decode_registered");
  end
  a_select_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_sel_q != '0 || regs_sel_weight_q != '0 || regs_sel_cap_q != '0 |->
                   regs_access)
  else begin
    fails++;
    $error("a_select_in_access");
  end

  // INTERRUPT
  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   irq == $past(|(regs_irq_status & regs_irq_enable)))
  else begin
    fails++;
    $error("a_irq_follows");
  end
  logic [IRQ_W-1:0] status_q;
  logic [IRQ_W-1:0] clear_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      clear_q  <= '0;
    end else begin
      status_q <= regs_irq_status;
      clear_q  <= regs_wr_irq_status ? regs_set_bits[IRQ_W-1:0] : '0;
    end
  end

  a_status_only_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (status_q & ~regs_irq_status & ~clear_q) == '0)
  else begin
    fails++;
    $error("a_status_only_cleared_by_write");
  end

  // LOSS CLEAR
  a_loss_clear_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_loss_clear != '0 |-> $past(regs_wr_loss) &&
                   cfg_loss_clear == $past(regs_set_bits[NS-1:0]))
  else begin
    fails++;
    $error("a_loss_clear_after_write");
  end

  // ECC LOG
  a_counts_never_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$past(regs_wr_ecc_info) |->
                   regs_ecc_corr >= $past(regs_ecc_corr) &&
                   regs_ecc_uncorr >= $past(regs_ecc_uncorr))
  else begin
    fails++;
    $error("a_counts_never_fall");
  end
  a_capture_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(regs_ecc_info[0]) && !$past(regs_wr_ecc_info) |->
                   regs_ecc_info[6:0] == $past(regs_ecc_info[6:0]) &&
                   regs_ecc_info[15:8] == $past(regs_ecc_info[15:8]) &&
                   regs_ecc_loc == $past(regs_ecc_loc) && regs_ecc_line == $past(regs_ecc_line))
  else begin
    fails++;
    $error("a_capture_held");
  end
  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(regs_ecc_info[7]) && !$past(regs_wr_ecc_info) |-> regs_ecc_info[7])
  else begin
    fails++;
    $error("a_overflow_sticky");
  end

endmodule

`default_nettype none

bind bslc_regs bslc_regs_chk #(
    .IRQ_W(IRQ_W),
    .NS   (NS),
    .NP   (NP),
    .SEL_W(SEL_W)
) u_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .irq               (irq),
    .regs_irq_status   (regs_irq_status),
    .regs_irq_enable   (regs_irq_enable),
    .regs_wr_irq_status(regs_wr_irq_status),
    .regs_wr_loss      (regs_wr_loss),
    .regs_wr_ecc_info  (regs_wr_ecc_info),
    .regs_set_bits     (regs_set_bits),
    .cfg_loss_clear    (cfg_loss_clear),
    .regs_ecc_corr     (regs_ecc_corr),
    .regs_ecc_uncorr   (regs_ecc_uncorr),
    .regs_ecc_info     (regs_ecc_info),
    .regs_ecc_loc      (regs_ecc_loc),
    .regs_ecc_line     (regs_ecc_line),
    .regs_access       (regs_access),
    .regs_ready_q      (regs_ready_q),
    .regs_sel_q        (regs_sel_q),
    .regs_dec          (regs_dec),
    .regs_sel_weight_q (regs_sel_weight_q),
    .regs_dec_weight   (regs_dec_weight),
    .regs_sel_cap_q    (regs_sel_cap_q),
    .regs_dec_cap      (regs_dec_cap),
    .regs_pslverr_q    (regs_pslverr_q),
    .regs_error        (regs_error)
);

`default_nettype wire
