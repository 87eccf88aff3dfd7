module bslc_regs_chk #(
    parameter int IRQ_W = 7,
    parameter int NS = 4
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
    input logic [     33:0] regs_ecc_line
);

  int fails;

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
    .NS   (NS)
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
    .regs_ecc_line     (regs_ecc_line)
);

`default_nettype wire
