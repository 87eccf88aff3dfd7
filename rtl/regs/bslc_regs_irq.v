// Interrupt status, enables and the interrupt line.
module bslc_regs_irq (
    clk,
    rst_n,
    ecc_lost,
    ecc_fixed,
    ev_refetch_err,
    ev_wb_err,
    ev_poison_ovf,
    ev_fill_loss,
    sl_loss,
    mnt_finish,
    st_epoch_done,
    irq_clear,
    irq_clear_bits,
    irq_enable_write,
    irq_enable_value,
    irq_status,
    irq_enable,
    irq
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = BSLC_NUM_SLICES;
  localparam IRQ_W = BSLC_IRQ_STATUS_W;

  input clk;
  input rst_n;

  // sources, registered at their own unit except where noted
  input ecc_lost;
  input ecc_fixed;
  input [NS-1:0] ev_refetch_err;
  input [NS-1:0] ev_wb_err;
  input [NS-1:0] ev_poison_ovf;
  input [NS-1:0] ev_fill_loss;
  input [NS-1:0] sl_loss;
  input mnt_finish;
  input st_epoch_done;

  // register writes
  input irq_clear;
  input [IRQ_W-1:0] irq_clear_bits;
  input irq_enable_write;
  input [IRQ_W-1:0] irq_enable_value;

  output [IRQ_W-1:0] irq_status;
  output [IRQ_W-1:0] irq_enable;
  output irq;

  // LOSS FLAG EDGES
  reg [NS-1:0] irq_loss_q;
  wire irq_loss_rise = |(sl_loss & ~irq_loss_q);

  // SOURCE REGISTERS
  // The ECC log registers its own events, so its status lines arrive in step
  // with these.
  reg irq_refetch_err_q;
  reg irq_wb_err_q;
  reg irq_poison_ovf_q;
  reg irq_fill_loss_q;
  reg irq_loss_rise_q;
  reg irq_mnt_finish_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_loss_q        <= {NS{1'b0}};
      irq_refetch_err_q <= 1'b0;
      irq_wb_err_q      <= 1'b0;
      irq_poison_ovf_q  <= 1'b0;
      irq_fill_loss_q   <= 1'b0;
      irq_loss_rise_q   <= 1'b0;
      irq_mnt_finish_q  <= 1'b0;
    end else begin
      irq_loss_q        <= sl_loss;
      irq_refetch_err_q <= |ev_refetch_err;
      irq_wb_err_q      <= |ev_wb_err;
      irq_poison_ovf_q  <= |ev_poison_ovf;
      irq_fill_loss_q   <= |ev_fill_loss;
      irq_loss_rise_q   <= irq_loss_rise;
      irq_mnt_finish_q  <= mnt_finish;
    end
  end

  // SET VECTOR
  // The epoch-done pulse comes straight from the key controller, so the bit is
  // set in the cycle in which the new epoch shows.
  wire [IRQ_W-1:0] irq_set;

  assign irq_set[BSLC_IRQ_STATUS_ECC_UNCORR_LSB] = ecc_lost || irq_refetch_err_q || irq_loss_rise_q;
  assign irq_set[BSLC_IRQ_STATUS_WB_ERR_LSB] = irq_wb_err_q;
  assign irq_set[BSLC_IRQ_STATUS_MNT_DONE_LSB] = irq_mnt_finish_q;
  assign irq_set[BSLC_IRQ_STATUS_POISON_OVF_LSB] = irq_poison_ovf_q;
  assign irq_set[BSLC_IRQ_STATUS_FILL_LOSS_LSB] = irq_fill_loss_q;
  assign irq_set[BSLC_IRQ_STATUS_ECC_CORR_LSB] = ecc_fixed;
  assign irq_set[BSLC_IRQ_STATUS_EPOCH_DONE_LSB] = st_epoch_done;

  // STATUS, ENABLE AND LINE
  // A source event in the cycle of a write-one-to-clear wins, so no event is lost.
  reg  [IRQ_W-1:0] irq_status_q;
  reg  [IRQ_W-1:0] irq_enable_q;
  reg              irq_q;

  wire [IRQ_W-1:0] irq_clear_mask = {IRQ_W{irq_clear}} & irq_clear_bits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= BSLC_IRQ_STATUS_RESET[IRQ_W-1:0];
      irq_enable_q <= BSLC_IRQ_ENABLE_RESET[IRQ_W-1:0];
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear_mask) | irq_set;
      if (irq_enable_write) begin
        irq_enable_q <= irq_enable_value;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_status = irq_status_q;
  assign irq_enable = irq_enable_q;
  assign irq        = irq_q;

endmodule
