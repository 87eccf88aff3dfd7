// Tag pipeline from I1 to S8: IDF, row select against the relocation pointer and RAW wait.
module bslc_sctl_pipe #(
    parameter BUILD = 0,
    parameter ROW_W = 10,
    // Derived from BUILD, not set by the instantiator: 16 banks with a row
    // each in the skewed build, two skews with a row each in the decoupled.
    parameter RSETS = (BUILD == 1) ? 2 : 16,
    parameter RPI_W = 24
) (
    input clk,
    input rst_n,

    // S0 op
    input          take_any,
    input  [103:0] op_s0,
    input  [ 31:0] tag_s0,

    // keys and relocation pointer
    input  [127:0] key_a,
    input  [127:0] key_b,
    input          kc_epoch,
    input          kc_trans_active,
    input  [ 10:0] reloc_ptr_next,  // the pointer's value in the next cycle

    // reverse pointer of an evict pass, read at I1 and decoded at I3
    output [103:0] op_i1,
    input  [RPI_W-1:0] rptr_i3,

    // stage valids and ops
    output                   v_i1,
    output                   v_i2,
    output                   v_i3,
    output [            2:0] s4_count,
    output                   v_s4,
    output                   s4_go,
    output                   v_s5,
    output                   v_s6,
    output                   v_s7,
    output [          103:0] op_s4,
    output [          103:0] op_s5,
    output [          103:0] op_s6,
    output [          103:0] op_s7,
    output [RSETS*ROW_W-1:0] rows_s4,
    output [RSETS*ROW_W-1:0] rows_s5,
    output [RSETS*ROW_W-1:0] rows_s6,
    output [RSETS*ROW_W-1:0] rows_s7,
    output [RSETS*ROW_W-1:0] rows_s8,
    output [      RSETS-1:0] epoch_s7,
    output [      RSETS-1:0] fixed_s7,
    output [      RPI_W-1:0] rptr_s7,
    output                   raw_stall
);

  // Shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_idf.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEC = (BUILD == BSLC_BUILD_DECOUPLED);
  localparam ROWS_W = RSETS * ROW_W;
  localparam LANES = DEC ? BSLC_IDF_LANES_DEC : BSLC_IDF_LANES_SKEW;
  localparam PTR_COPIES = DEC ? SCTL_DEC_PTR_COPIES : SCTL_PTR_GROUPS;
  localparam SETS_PER_COPY = RSETS / PTR_COPIES;
  localparam XLOC_W = 1 + 1 + ROW_W;  // valid, skew, row
  localparam [4:0] DEC_WAYS = BSLC_DEC_WAYS;
  localparam S4_BASE_W = SCTL_OP_W + 2 * ROWS_W + 3 * RSETS + 1;
  localparam S4_EXTRA_W = DEC ? (ROWS_W + RPI_W + XLOC_W) : 1;
  localparam S4_W = DEC ? (S4_BASE_W + S4_EXTRA_W) : S4_BASE_W;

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
      .LANES   (LANES),
      .ROWS_OUT(RSETS),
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
      .LANES   (LANES),
      .ROWS_OUT(RSETS),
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
  // Each group of banks (four in the skewed build, one skew in the
  // decoupled) compares against its own copy of P and P+1, so the pointer
  // never fans out to every comparator.
  reg [SCTL_PTR_W-1:0] pipe_ptr_q     [0:PTR_COPIES-1];
  reg [SCTL_PTR_W-1:0] pipe_ptr_next_q[0:PTR_COPIES-1];
  reg                  pipe_ptr_lsb_q;

  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < PTR_COPIES; k = k + 1) begin
        pipe_ptr_q[k]      <= {SCTL_PTR_W{1'b0}};
        pipe_ptr_next_q[k] <= {{(SCTL_PTR_W - 1) {1'b0}}, 1'b1};
      end
      pipe_ptr_lsb_q <= 1'b0;
    end else begin
      for (k = 0; k < PTR_COPIES; k = k + 1) begin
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
  wire [       4:0] pipe_trk_i3 = pipe_op_i3_q[SCTL_OP_REF_LSB+:5];
  wire [       2:0] pipe_sub_i3 = pipe_op_i3_q[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W];
  wire              pipe_pass_i3 = (pipe_op_i3_q[SCTL_OP_SRC_LSB+:2] == SCTL_SRC_PASS);
  wire              pipe_evict_i3 = pipe_pass_i3 && (pipe_sub_i3 == SCTL_PASS_EVICT);
  wire              pipe_mnt_row_i3 = pipe_pass_i3 &&
      ((pipe_sub_i3 == SCTL_PASS_MNT_ROW) || (pipe_sub_i3 == SCTL_PASS_MNT_ENTRY));
  reg  [ RSETS-1:0] pipe_slot_now_i3;
  reg  [ RSETS-1:0] pipe_slot_step_i3;
  reg  [ RSETS-1:0] pipe_fixed_i3;

  always @* begin
    for (b = 0; b < RSETS; b = b + 1) begin
      pipe_slot_now_i3[b] = kc_epoch ^ (kc_trans_active &&
          ({1'b0, pipe_rows_cur_i3[ROW_W*b+:ROW_W]} < pipe_ptr_q[b/SETS_PER_COPY]));
      pipe_slot_step_i3[b] = kc_epoch ^ (kc_trans_active &&
          ({1'b0, pipe_rows_cur_i3[ROW_W*b+:ROW_W]} < pipe_ptr_next_q[b/SETS_PER_COPY]));
      // A row capture and a maintenance row or entry step read their row in
      // every bank. In the skewed build a destination pass reads its source
      // row in the source bank, and in the decoupled build an evict pass reads
      // fixed locations in both skews.
      if (DEC) begin
        pipe_fixed_i3[b] = pipe_capture_i3 || pipe_mnt_row_i3 || pipe_evict_i3;
      end else begin
        pipe_fixed_i3[b] = pipe_capture_i3 || pipe_mnt_row_i3 ||
            (pipe_reloc_i3 && (pipe_trk_i3 == b[4:0]));
      end
    end
  end

  // S4 BUFFER
  // The IDF cannot stall, so ops leaving I3 wait here while S4 holds.
  wire                 pipe_s4_empty;
  wire [     S4_W-1:0] pipe_s4_head;
  wire [     S4_W-1:0] pipe_s4_push;
  wire [S4_BASE_W-1:0] pipe_s4_base_i3 = {
    pipe_ptr_lsb_q,
    pipe_fixed_i3,
    pipe_slot_step_i3,
    pipe_slot_now_i3,
    pipe_rows_b_i3,
    pipe_rows_a_i3,
    pipe_op_i3_q
  };
  // Status output kept for the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 pipe_s4_full;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam S4_ROWS_A_LSB = SCTL_OP_W;
  localparam S4_ROWS_B_LSB = S4_ROWS_A_LSB + ROWS_W;
  localparam S4_NOW_LSB = S4_ROWS_B_LSB + ROWS_W;
  localparam S4_STEP_LSB = S4_NOW_LSB + RSETS;
  localparam S4_FIXED_LSB = S4_STEP_LSB + RSETS;
  localparam S4_LSB_BIT = S4_FIXED_LSB + RSETS;
  localparam S4_FROWS_LSB = S4_BASE_W;
  localparam S4_RPI_LSB = S4_FROWS_LSB + ROWS_W;
  localparam S4_XLOC_LSB = S4_RPI_LSB + RPI_W;

  wire [SCTL_OP_W-1:0] pipe_op_s4 = pipe_s4_head[SCTL_OP_W-1:0];
  wire [   ROWS_W-1:0] pipe_rows_a_s4 = pipe_s4_head[S4_ROWS_A_LSB+:ROWS_W];
  wire [   ROWS_W-1:0] pipe_rows_b_s4 = pipe_s4_head[S4_ROWS_B_LSB+:ROWS_W];
  wire [    RSETS-1:0] pipe_slot_now_s4 = pipe_s4_head[S4_NOW_LSB+:RSETS];
  wire [    RSETS-1:0] pipe_slot_step_s4 = pipe_s4_head[S4_STEP_LSB+:RSETS];
  wire [    RSETS-1:0] pipe_fixed_s4 = pipe_s4_head[S4_FIXED_LSB+:RSETS];
  wire                 pipe_stepped_s4 = pipe_s4_head[S4_LSB_BIT] ^ pipe_ptr_lsb_q;
  wire [   ROWS_W-1:0] pipe_fixed_rows_s4;
  wire [    RPI_W-1:0] pipe_rptr_s4;
  wire [   XLOC_W-1:0] pipe_xloc_s4;

  genvar g;
  generate
    if (DEC) begin : g_dec_i3
      // FIXED ROWS AND EXTRA WRITE
      // An evict pass reads the owner's row in the owner's skew and its own
      // row in the other one. Without a usable reverse pointer it reads its
      // own row in both, since it may then rewrite its own entry.
      wire [ROW_W-1:0] dec_op_row = pipe_op_i3_q[SCTL_OP_ROW_LSB+:ROW_W];
      wire [ROW_W-1:0] dec_aux_row = pipe_op_i3_q[SCTL_OP_AUX_LSB+SCTL_AUX_ROW_LSB+:ROW_W];
      wire [ROW_W-1:0] dec_rp_row = rptr_i3[SCTL_RPI_ENTRY_LSB+BSLC_RP_ROW_LSB+:ROW_W];
      wire dec_rp_skew = rptr_i3[SCTL_RPI_ENTRY_LSB+BSLC_RP_SKEW_BIT];
      wire dec_rp_usable = rptr_i3[SCTL_RPI_ENTRY_LSB+BSLC_RP_VALID_BIT] &&
          !rptr_i3[SCTL_RPI_DOUBLE_BIT];
      reg [ROWS_W-1:0] dec_fixed_rows_i3;

      always @* begin
        for (b = 0; b < RSETS; b = b + 1) begin
          if (pipe_evict_i3) begin
            dec_fixed_rows_i3[ROW_W*b+:ROW_W] =
                (dec_rp_usable && (dec_rp_skew == b[0])) ? dec_rp_row : dec_aux_row;
          end else begin
            dec_fixed_rows_i3[ROW_W*b+:ROW_W] = dec_op_row;
          end
        end
      end

      // A move invalidates its source at the captured row, off its read rows.
      wire [XLOC_W-1:0] dec_xloc_i3 = {
        pipe_reloc_i3 && !pipe_capture_i3,
        pipe_trk_i3 >= DEC_WAYS,
        dec_op_row
      };
      wire [RPI_W-1:0] dec_rptr_i3 = pipe_evict_i3 ? rptr_i3 : {RPI_W{1'b0}};

      assign pipe_s4_push = {dec_xloc_i3, dec_rptr_i3, dec_fixed_rows_i3, pipe_s4_base_i3};
      assign pipe_fixed_rows_s4 = pipe_s4_head[S4_FROWS_LSB+:ROWS_W];
      assign pipe_rptr_s4 = pipe_s4_head[S4_RPI_LSB+:RPI_W];
      assign pipe_xloc_s4 = pipe_s4_head[S4_XLOC_LSB+:XLOC_W];
    end else begin : g_skew_i3
      // The reverse-pointer read and the op at I1 are decoupled-build ports.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [RPI_W-1:0] skew_rptr_unused = rptr_i3;
      /* verilator lint_on UNUSEDSIGNAL */

      assign pipe_s4_push = pipe_s4_base_i3;
      for (g = 0; g < RSETS; g = g + 1) begin : g_fixed_row
        assign pipe_fixed_rows_s4[ROW_W*g+:ROW_W] = pipe_op_s4[SCTL_OP_ROW_LSB+:ROW_W];
      end
      assign pipe_rptr_s4 = {RPI_W{1'b0}};
      assign pipe_xloc_s4 = {XLOC_W{1'b0}};
    end
  endgenerate

  bslc_fifo #(
      .WIDTH(S4_W),
      .DEPTH(SCTL_S4_DEPTH)
  ) u_s4_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pipe_v_i3_q),
      .push_data(pipe_s4_push),
      .pop      (s4_go),
      .pop_data (pipe_s4_head),
      .empty    (pipe_s4_empty),
      .full     (pipe_s4_full),
      .count    (s4_count)
  );

  // S4 ROW SELECT
  wire [RSETS-1:0] pipe_slot_s4 = pipe_stepped_s4 ? pipe_slot_step_s4 : pipe_slot_now_s4;
  reg  [ROWS_W-1:0] pipe_rows_s4;

  always @* begin
    for (b = 0; b < RSETS; b = b + 1) begin
      if (pipe_fixed_s4[b]) begin
        pipe_rows_s4[ROW_W*b+:ROW_W] = pipe_fixed_rows_s4[ROW_W*b+:ROW_W];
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
  // the new pointer. A decoupled move also writes its source row, which it
  // does not read, so that row is compared in its skew as well.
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
  reg [    RSETS-1:0] pipe_epoch_s5_q;
  reg [    RSETS-1:0] pipe_epoch_s6_q;
  reg [    RSETS-1:0] pipe_epoch_s7_q;
  reg [    RSETS-1:0] pipe_fixed_s5_q;
  reg [    RSETS-1:0] pipe_fixed_s6_q;
  reg [    RSETS-1:0] pipe_fixed_s7_q;
  reg [    RPI_W-1:0] pipe_rptr_s5_q;
  reg [    RPI_W-1:0] pipe_rptr_s6_q;
  reg [    RPI_W-1:0] pipe_rptr_s7_q;
  reg [   XLOC_W-1:0] pipe_xloc_s5_q;
  reg [   XLOC_W-1:0] pipe_xloc_s6_q;
  reg [   XLOC_W-1:0] pipe_xloc_s7_q;
  reg                 pipe_capture_s8_q;
  reg                 pipe_raw_stall;

  function xloc_hit;
    input [XLOC_W-1:0] xloc;
    input skew;
    input [ROW_W-1:0] row;
    begin
      xloc_hit = xloc[XLOC_W-1] && (xloc[ROW_W] == skew) && (xloc[ROW_W-1:0] == row);
    end
  endfunction

  always @* begin
    pipe_raw_stall = 1'b0;
    for (b = 0; b < RSETS; b = b + 1) begin
      if ((pipe_v_s5_q && (pipe_rows_s5_q[ROW_W*b+:ROW_W] == pipe_rows_s4[ROW_W*b+:ROW_W])) ||
          (pipe_v_s6_q && (pipe_rows_s6_q[ROW_W*b+:ROW_W] == pipe_rows_s4[ROW_W*b+:ROW_W])) ||
          (pipe_v_s7_q && (pipe_rows_s7_q[ROW_W*b+:ROW_W] == pipe_rows_s4[ROW_W*b+:ROW_W])) ||
          (pipe_capture_s8_q &&
           (pipe_rows_s8_q[ROW_W*b+:ROW_W] == pipe_rows_s4[ROW_W*b+:ROW_W]))) begin
        pipe_raw_stall = 1'b1;
      end
      if (DEC && ((pipe_v_s5_q && xloc_hit(pipe_xloc_s5_q, b[0], pipe_rows_s4[ROW_W*b+:ROW_W])) ||
                  (pipe_v_s6_q && xloc_hit(pipe_xloc_s6_q, b[0], pipe_rows_s4[ROW_W*b+:ROW_W])) ||
                  (pipe_v_s7_q && xloc_hit(pipe_xloc_s7_q, b[0], pipe_rows_s4[ROW_W*b+:ROW_W]))))
      begin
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
    pipe_rptr_s5_q  <= pipe_rptr_s4;
    pipe_rptr_s6_q  <= pipe_rptr_s5_q;
    pipe_rptr_s7_q  <= pipe_rptr_s6_q;
    pipe_xloc_s5_q  <= pipe_xloc_s4;
    pipe_xloc_s6_q  <= pipe_xloc_s5_q;
    pipe_xloc_s7_q  <= pipe_xloc_s6_q;
  end

  assign op_i1     = pipe_op_i1_q;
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
  assign rptr_s7   = pipe_rptr_s7_q;
  assign raw_stall = pipe_raw_stall;

endmodule
