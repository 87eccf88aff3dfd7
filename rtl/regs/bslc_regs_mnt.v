// Maintenance sequencer: start and refusal, broadcast to the slices, completion and status.
module bslc_regs_mnt (
    input clk,
    input rst_n,

    // start from a write of MNT_CTRL
    input       start_req,
    input [1:0] start_op,
    input [1:0] start_scope,

    // slice reports
    input [3:0] sl_mnt_done,
    input [3:0] sl_mnt_wb_err,

    // start decision, in the cycle of the write
    output mnt_start,
    output mnt_refuse,

    // broadcast, one cycle after the write, with the fields it stored
    output mnt_valid,

    // status
    output       mnt_busy,
    output       mnt_done,
    output       mnt_rejected,
    output       mnt_wb_error,
    output [3:0] mnt_slice_done,
    output       mnt_finish
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NS = BSLC_NUM_SLICES;
  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] SCOPE_NONE = 2'd3;

  reg          seq_valid_q;
  reg          seq_busy_q;
  reg          seq_done_q;
  reg          seq_rejected_q;
  reg          seq_wb_error_q;
  reg [NS-1:0] seq_slice_done_q;

  // START
  // A refused start changes nothing but REJECTED.
  wire seq_legal = !seq_busy_q && (start_op != OP_NONE) && (start_scope != SCOPE_NONE);

  assign mnt_start  = start_req && seq_legal;
  assign mnt_refuse = start_req && !seq_legal;

  // COMPLETION
  // Each slice reports once, after its part is done and every writeback it
  // issued has its B.
  wire [NS-1:0] seq_slice_done_next = seq_slice_done_q | sl_mnt_done;
  wire seq_finish = seq_busy_q && !seq_valid_q && (&seq_slice_done_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid_q      <= 1'b0;
      seq_busy_q       <= 1'b0;
      seq_done_q       <= 1'b0;
      seq_rejected_q   <= 1'b0;
      seq_wb_error_q   <= 1'b0;
      seq_slice_done_q <= {NS{1'b0}};
    end else begin
      seq_valid_q <= mnt_start;
      if (mnt_start) begin
        seq_busy_q       <= 1'b1;
        seq_done_q       <= 1'b0;
        seq_rejected_q   <= 1'b0;
        seq_wb_error_q   <= 1'b0;
        seq_slice_done_q <= {NS{1'b0}};
      end else begin
        if (mnt_refuse) begin
          seq_rejected_q <= 1'b1;
        end
        if (seq_busy_q) begin
          seq_slice_done_q <= seq_slice_done_next;
          if (|sl_mnt_wb_err) begin
            seq_wb_error_q <= 1'b1;
          end
        end
        if (seq_finish) begin
          seq_busy_q <= 1'b0;
          seq_done_q <= 1'b1;
        end
      end
    end
  end

  assign mnt_valid      = seq_valid_q;
  assign mnt_busy       = seq_busy_q;
  assign mnt_done       = seq_done_q;
  assign mnt_rejected   = seq_rejected_q;
  assign mnt_wb_error   = seq_wb_error_q;
  assign mnt_slice_done = seq_slice_done_q;
  assign mnt_finish     = seq_finish;

endmodule
