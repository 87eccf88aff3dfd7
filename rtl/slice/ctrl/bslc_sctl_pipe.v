// Tag pipeline from I1 to S8: IDF, row select against the relocation pointer and RAW wait.
module bslc_sctl_pipe #(
    parameter ROW_W = 10
) (
    input clk,
    input rst_n,

    // S0 op
    input         take_any,
    input  [103:0] op_s0,
    input  [31:0] tag_s0,

    // keys and relocation pointer
    input  [     127:0] key_a,
    input  [     127:0] key_b,
    input               kc_epoch,
    input               kc_trans_active,
    input  [      10:0] reloc_ptr_next,  // the pointer's value in the next cycle

    // stage valids and ops
    output              v_i1,
    output              v_i2,
    output              v_i3,
    output [       2:0] s4_count,
    output              v_s4,
    output              s4_go,
    output              v_s5,
    output              v_s6,
    output              v_s7,
    output [     103:0] op_s4,
    output [     103:0] op_s5,
    output [     103:0] op_s6,
    output [     103:0] op_s7,
    output [16*ROW_W-1:0] rows_s4,
    output [16*ROW_W-1:0] rows_s5,
    output [16*ROW_W-1:0] rows_s6,
    output [16*ROW_W-1:0] rows_s7,
    output [16*ROW_W-1:0] rows_s8,
    output [        15:0] epoch_s7,
    output [        15:0] fixed_s7,
    output                raw_stall
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_idf.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROWS_W = 16 * ROW_W;
  localparam S4_W = SCTL_OP_W + 2 * ROWS_W + 3 * 16 + 1;

  integer b;

  // I1-I3 IDF
  reg                  pipe_v_i1_q;
  reg                  pipe_v_i2_q;
  reg                  pipe_v_i3_q;
  reg  [SCTL_OP_W-1:0] pipe_op_i1_q;
  reg  [SCTL_OP_W-1:0] pipe_op_i2_q;
  reg  [SCTL_OP_W-1:0] pipe_op_i3_q;
  wire [   ROWS_W-1:0] pipe_rows_a_i3;
  wire [   ROWS_W-1:0] pipe_rows_b_i3;
  // Lane valids kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 pipe_idf_a_valid;
  wire                 pipe_idf_b_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_v_i1_q <= 1'b0;
      pipe_v_i2_q <= 1'b0;
      pipe_v_i3_q <= 1'b0;
    end else begin
      pipe_v_i1_q <= take_any;
      pipe_v_i2_q <= pipe_v_i1_q;
      pipe_v_i3_q <= pipe_v_i2_q;
    end
  end

  always @(posedge clk) begin
    pipe_op_i1_q <= op_s0;
    pipe_op_i2_q <= pipe_op_i1_q;
    pipe_op_i3_q <= pipe_op_i2_q;
  end

  bslc_idf #(
      .LANES   (BSLC_IDF_LANES_SKEW),
      .ROWS_OUT(16),
      .ROW_W   (ROW_W)
  ) u_idf_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (key_a),
      .in_valid (take_any),
      .in_tag   (tag_s0),
      .out_valid(pipe_idf_a_valid),
      .out_rows (pipe_rows_a_i3)
  );

  bslc_idf #(
      .LANES   (BSLC_IDF_LANES_SKEW),
      .ROWS_OUT(16),
      .ROW_W   (ROW_W)
  ) u_idf_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (key_b),
      .in_valid (take_any),
      .in_tag   (tag_s0),
      .out_valid(pipe_idf_b_valid),
      .out_rows (pipe_rows_b_i3)
  );

  // POINTER COPIES
  // Each group of four banks compares against its own copy of P and P+1,
  // so the pointer never fans out to all sixteen comparators.
  reg [SCTL_PTR_W-1:0] pipe_ptr_q     [0:SCTL_PTR_GROUPS-1];
  reg [SCTL_PTR_W-1:0] pipe_ptr_next_q[0:SCTL_PTR_GROUPS-1];
  reg                  pipe_ptr_lsb_q;

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < SCTL_PTR_GROUPS; k = k + 1) begin
        pipe_ptr_q[k]      <= {SCTL_PTR_W{1'b0}};
        pipe_ptr_next_q[k] <= {{(SCTL_PTR_W - 1) {1'b0}}, 1'b1};
      end
      pipe_ptr_lsb_q <= 1'b0;
    end else begin
      for (k = 0; k < SCTL_PTR_GROUPS; k = k + 1) begin
        pipe_ptr_q[k]      <= reloc_ptr_next;
        pipe_ptr_next_q[k] <= reloc_ptr_next + 1'b1;
      end
      pipe_ptr_lsb_q <= reloc_ptr_next[0];
    end
  end

  // I3 ROW COMPARE
  // The slot of every bank is worked out here for the pointer now in force
  // and for one step past it. Relocation steps the pointer at most once
  // between this compare and the op leaving S4, and a step changes its low
  // bit, so S4 picks one of the two sets with a single XOR. At the end of a
  // transition the pointer drops from ROWS to 0, keeping its low bit, and the
  // set taken names the next-key slot, which is then current.
  wire [ROWS_W-1:0] pipe_rows_cur_i3 = kc_epoch ? pipe_rows_b_i3 : pipe_rows_a_i3;
  wire              pipe_reloc_i3 = (pipe_op_i3_q[SCTL_OP_SRC_LSB+:2] == SCTL_SRC_RELOC);
  wire              pipe_capture_i3 = pipe_reloc_i3 && pipe_op_i3_q[SCTL_OP_CAPTURE_BIT];
  wire [       3:0] pipe_trk_i3 = pipe_op_i3_q[SCTL_OP_REF_LSB+:4];
  wire [       2:0] pipe_sub_i3 = pipe_op_i3_q[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire              pipe_mnt_row_i3 = (pipe_op_i3_q[SCTL_OP_SRC_LSB+:2] == SCTL_SRC_PASS) &&
      ((pipe_sub_i3 == SCTL_PASS_MNT_ROW) || (pipe_sub_i3 == SCTL_PASS_MNT_ENTRY));
  reg  [      15:0] pipe_slot_now_i3;
  reg  [      15:0] pipe_slot_step_i3;
  reg  [      15:0] pipe_fixed_i3;

  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      pipe_slot_now_i3[b] = kc_epoch ^ (kc_trans_active &&
          ({1'b0, pipe_rows_cur_i3[ROW_W*b+:ROW_W]} < pipe_ptr_q[b/4]));
      pipe_slot_step_i3[b] = kc_epoch ^ (kc_trans_active &&
          ({1'b0, pipe_rows_cur_i3[ROW_W*b+:ROW_W]} < pipe_ptr_next_q[b/4]));
      // A row capture and a maintenance row or entry step read their row in
      // every bank, a destination pass its source row in the source bank.
      pipe_fixed_i3[b] = pipe_capture_i3 || pipe_mnt_row_i3 ||
          (pipe_reloc_i3 && (pipe_trk_i3 == b[3:0]));
    end
  end

  // S4 BUFFER
  // The IDF cannot stall, so ops leaving I3 wait here while S4 holds.
  wire            pipe_s4_empty;
  wire [S4_W-1:0] pipe_s4_head;
  // Status output kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            pipe_s4_full;
  /* verilator lint_on UNUSEDSIGNAL */

  bslc_fifo #(
      .WIDTH(S4_W),
      .DEPTH(SCTL_S4_DEPTH)
  ) u_s4_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pipe_v_i3_q),
      .push_data({
        pipe_ptr_lsb_q,
        pipe_fixed_i3,
        pipe_slot_step_i3,
        pipe_slot_now_i3,
        pipe_rows_b_i3,
        pipe_rows_a_i3,
        pipe_op_i3_q
      }),
      .pop      (s4_go),
      .pop_data (pipe_s4_head),
      .empty    (pipe_s4_empty),
      .full     (pipe_s4_full),
      .count    (s4_count)
  );

  localparam S4_ROWS_A_LSB = SCTL_OP_W;
  localparam S4_ROWS_B_LSB = S4_ROWS_A_LSB + ROWS_W;
  localparam S4_NOW_LSB = S4_ROWS_B_LSB + ROWS_W;
  localparam S4_STEP_LSB = S4_NOW_LSB + 16;
  localparam S4_FIXED_LSB = S4_STEP_LSB + 16;
  localparam S4_LSB_BIT = S4_FIXED_LSB + 16;

  wire [SCTL_OP_W-1:0] pipe_op_s4 = pipe_s4_head[SCTL_OP_W-1:0];
  wire [   ROWS_W-1:0] pipe_rows_a_s4 = pipe_s4_head[S4_ROWS_A_LSB+:ROWS_W];
  wire [   ROWS_W-1:0] pipe_rows_b_s4 = pipe_s4_head[S4_ROWS_B_LSB+:ROWS_W];
  wire [         15:0] pipe_slot_now_s4 = pipe_s4_head[S4_NOW_LSB+:16];
  wire [         15:0] pipe_slot_step_s4 = pipe_s4_head[S4_STEP_LSB+:16];
  wire [         15:0] pipe_fixed_s4 = pipe_s4_head[S4_FIXED_LSB+:16];
  wire                 pipe_stepped_s4 = pipe_s4_head[S4_LSB_BIT] ^ pipe_ptr_lsb_q;
  wire [    ROW_W-1:0] pipe_fixed_row_s4 = pipe_op_s4[SCTL_OP_ROW_LSB+:ROW_W];

  // S4 ROW SELECT
  wire [         15:0] pipe_slot_s4 = pipe_stepped_s4 ? pipe_slot_step_s4 : pipe_slot_now_s4;
  reg  [   ROWS_W-1:0] pipe_rows_s4;

  always @* begin
    for (b = 0; b < 16; b = b + 1) begin
      if (pipe_fixed_s4[b]) begin
        pipe_rows_s4[ROW_W*b+:ROW_W] = pipe_fixed_row_s4;
      end else if (pipe_slot_s4[b]) begin
        pipe_rows_s4[ROW_W*b+:ROW_W] = pipe_rows_b_s4[ROW_W*b+:ROW_W];
      end else begin
        pipe_rows_s4[ROW_W*b+:ROW_W] = pipe_rows_a_s4[ROW_W*b+:ROW_W];
      end
    end
  end

  // S4 RAW CHECK
  // The tag read is issued from S5. An op at S7 writes at the end of its S8,
  // the edge on which an op leaving S4 now would read, so S5-S7 is the window.
  // A row capture holds its row in every bank, so it counts as a writer there.
  // A capture also holds its row through S8, because the pointer steps at the
  // end of that cycle. An op leaving S4 beside it would take the old-key row
  // that the capture has just read and could fill it under the old key below
  // the new pointer.
  reg                 pipe_v_s5_q;
  reg                 pipe_v_s6_q;
  reg                 pipe_v_s7_q;
  reg [SCTL_OP_W-1:0] pipe_op_s5_q;
  reg [SCTL_OP_W-1:0] pipe_op_s6_q;
  reg [SCTL_OP_W-1:0] pipe_op_s7_q;
  reg [   ROWS_W-1:0] pipe_rows_s5_q;
  reg [   ROWS_W-1:0] pipe_rows_s6_q;
  reg [   ROWS_W-1:0] pipe_rows_s7_q;
  reg [   ROWS_W-1:0] pipe_rows_s8_q;
  reg [         15:0] pipe_epoch_s5_q;
  reg [         15:0] pipe_epoch_s6_q;
  reg [         15:0] pipe_epoch_s7_q;
  reg [         15:0] pipe_fixed_s5_q;
  reg [         15:0] pipe_fixed_s6_q;
  reg [         15:0] pipe_fixed_s7_q;
  reg                 pipe_capture_s8_q;
  reg                 pipe_raw_stall;

  always @* begin
    pipe_raw_stall = 1'b0;
    for (b = 0; b < 16; b = b + 1) begin
      if ((pipe_v_s5_q && (pipe_rows_s5_q[ROW_W*b+:ROW_W] == pipe_rows_s4[ROW_W*b+:ROW_W])) ||
          (pipe_v_s6_q && (pipe_rows_s6_q[ROW_W*b+:ROW_W] == pipe_rows_s4[ROW_W*b+:ROW_W])) ||
          (pipe_v_s7_q && (pipe_rows_s7_q[ROW_W*b+:ROW_W] == pipe_rows_s4[ROW_W*b+:ROW_W])) ||
          (pipe_capture_s8_q &&
           (pipe_rows_s8_q[ROW_W*b+:ROW_W] == pipe_rows_s4[ROW_W*b+:ROW_W]))) begin
        pipe_raw_stall = 1'b1;
      end
    end
  end

  assign s4_go = !pipe_s4_empty && !pipe_raw_stall;

  // S5-S8 STAGES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_v_s5_q       <= 1'b0;
      pipe_v_s6_q       <= 1'b0;
      pipe_v_s7_q       <= 1'b0;
      pipe_capture_s8_q <= 1'b0;
    end else begin
      pipe_v_s5_q       <= s4_go;
      pipe_v_s6_q       <= pipe_v_s5_q;
      pipe_v_s7_q       <= pipe_v_s6_q;
      pipe_capture_s8_q <= pipe_v_s7_q && (pipe_op_s7_q[SCTL_OP_SRC_LSB+:2] == SCTL_SRC_RELOC) &&
          pipe_op_s7_q[SCTL_OP_CAPTURE_BIT];
    end
  end

  always @(posedge clk) begin
    pipe_op_s5_q    <= pipe_op_s4;
    pipe_op_s6_q    <= pipe_op_s5_q;
    pipe_op_s7_q    <= pipe_op_s6_q;
    pipe_rows_s5_q  <= pipe_rows_s4;
    pipe_rows_s6_q  <= pipe_rows_s5_q;
    pipe_rows_s7_q  <= pipe_rows_s6_q;
    pipe_rows_s8_q  <= pipe_rows_s7_q;
    pipe_epoch_s5_q <= pipe_slot_s4;
    pipe_epoch_s6_q <= pipe_epoch_s5_q;
    pipe_epoch_s7_q <= pipe_epoch_s6_q;
    pipe_fixed_s5_q <= pipe_fixed_s4;
    pipe_fixed_s6_q <= pipe_fixed_s5_q;
    pipe_fixed_s7_q <= pipe_fixed_s6_q;
  end

  assign v_i1      = pipe_v_i1_q;
  assign v_i2      = pipe_v_i2_q;
  assign v_i3      = pipe_v_i3_q;
  assign v_s4      = !pipe_s4_empty;
  assign v_s5      = pipe_v_s5_q;
  assign v_s6      = pipe_v_s6_q;
  assign v_s7      = pipe_v_s7_q;
  assign op_s4     = pipe_op_s4;
  assign op_s5     = pipe_op_s5_q;
  assign op_s6     = pipe_op_s6_q;
  assign op_s7     = pipe_op_s7_q;
  assign rows_s4   = pipe_rows_s4;
  assign rows_s5   = pipe_rows_s5_q;
  assign rows_s6   = pipe_rows_s6_q;
  assign rows_s7   = pipe_rows_s7_q;
  assign rows_s8   = pipe_rows_s8_q;
  assign epoch_s7  = pipe_epoch_s7_q;
  assign fixed_s7  = pipe_fixed_s7_q;
  assign raw_stall = pipe_raw_stall;

endmodule
