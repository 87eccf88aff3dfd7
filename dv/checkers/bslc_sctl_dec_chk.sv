module bslc_sctl_dec_chk #(
    parameter int ROW_W    = 10,
    parameter int DENT_W   = 14,
    parameter int ROWS     = 1024,
    parameter int S4_DEPTH = 5,
    parameter int BUILD    = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_busy,
    // S7 op and the stored words it read
    input logic                 v_s7,
    input logic [          1:0] src_s7,
    input logic [          2:0] sub_s7,
    input logic [         31:0] tag_s7,
    input logic [   DENT_W-1:0] dent_s7,
    input logic [         14:0] aux_s7,
    input logic                 capture_s7,
    input logic [          4:0] trk_s7,
    input logic [    ROW_W-1:0] op_row_s7,
    input logic [  2*ROW_W-1:0] rows_s8,
    input logic [          1:0] epoch_s7,
    input logic [      24*60-1:0] rdata_s7,
    // S8 commit
    input logic                 v_s8,
    input logic [          1:0] act_s8,
    input logic                 ecc_valid_s8,
    input logic [         23:0] tag_we_s8,
    input logic [      24*53-1:0] tag_entry_s8,
    input logic [   24*ROW_W-1:0] tag_waddr_s8,
    input logic                 rp_we_s8,
    input logic [   DENT_W-1:0] rp_waddr_s8,
    input logic [         15:0] rp_wdata_s8,
    // relocation capture result
    input logic                 cap_commit_s8,
    input logic                 cap_abandon_s8,
    // relocation pointer
    input logic                 trans_active,
    input logic [         10:0] reloc_ptr
);

  localparam int BANKS = 24;
  localparam int WAYS = 12;
  localparam int TE_W = 53;
  localparam int ST_W = 60;
  localparam logic [1:0] SRC_DEMAND = 2'd0;
  localparam logic [1:0] SRC_REPLAY = 2'd1;
  localparam logic [1:0] SRC_PASS = 2'd2;
  localparam logic [1:0] SRC_RELOC = 2'd3;
  localparam logic [2:0] PASS_EVICT = 3'd1;
  localparam logic [1:0] ACT_COMMIT = 2'd0;

  // Checks start two clocks after reset, because disable iff reads the
  // current value while the properties read sampled ones.
  logic chk_armed;
  logic chk_active;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed  <= 1'b0;
      chk_active <= 1'b0;
    end else begin
      chk_armed  <= 1'b1;
      chk_active <= chk_armed;
    end
  end

  // The decoupled file list must be read with BUILD 1, because the register
  // block reports the parameter and the data side builds by it.
  initial begin
    a_build :
    assert (BUILD == 1)
    else $error("%m: decoupled control elaborated with BUILD %0d", BUILD);
  end

  // HITS AT S7
  // A line may sit in at most one of the 24 banks of its two rows. The count
  // is taken on the stored words, so an op that read a tag error is excused
  // by the error it reports at S8.
  logic [4:0] hit_count_s7;

  always_comb begin
    hit_count_s7 = '0;
    for (int b = 0; b < BANKS; b++) begin
      logic [TE_W-1:0] entry;
      entry = rdata_s7[ST_W*b+:TE_W];
      if (entry[38] && entry[31:0] == tag_s7 && entry[36] == epoch_s7[b/WAYS])
        hit_count_s7 = hit_count_s7 + 5'd1;
    end
  end

  logic         lookup_s8;
  logic [4:0]   hit_count_s8;
  logic         evict_s8;
  logic [14:0]  aux_s8;
  logic [DENT_W-1:0] dent_s8;
  logic         move_s8;
  logic [4:0]   trk_s8;
  logic [ROW_W-1:0] op_row_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_s8  <= 1'b0;
      evict_s8   <= 1'b0;
      move_s8    <= 1'b0;
    end else begin
      lookup_s8  <= v_s7 && (src_s7 == SRC_DEMAND || src_s7 == SRC_REPLAY);
      evict_s8   <= v_s7 && src_s7 == SRC_PASS && sub_s7 == PASS_EVICT;
      move_s8    <= v_s7 && src_s7 == SRC_RELOC && !capture_s7;
    end
  end

  always_ff @(posedge clk) begin
    hit_count_s8 <= hit_count_s7;
    aux_s8       <= aux_s7;
    dent_s8      <= dent_s7;
    trk_s8       <= trk_s7;
    op_row_s8    <= op_row_s7;
  end

  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_active)
      lookup_s8 |-> hit_count_s8 <= 5'd1 || ecc_valid_s8)
  else $error("%m: a line is resident in %0d banks of its rows", $sampled(hit_count_s8));

  // WRITE ROWS
  // The RAW wait at S4 covers the rows an op read and the source row of a
  // move, so a commit may write a bank only there.
  logic [BANKS-1:0] write_outside_s8;
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [ROW_W-1:0] row;
      row = tag_waddr_s8[ROW_W*b+:ROW_W];
      write_outside_s8[b] = tag_we_s8[b] && row != rows_s8[ROW_W*(b/WAYS)+:ROW_W] &&
          !(move_s8 && int'(trk_s8) == b && row == op_row_s8);
    end
  end

  a_write_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_active)
      !init_busy |-> write_outside_s8 == '0)
  else $error("%m: tag write outside the rows that the RAW wait covers (banks %06h)",
              $sampled(write_outside_s8));

  // EVICT PASS
  // The own location of the MSHR is never the owner, so an evict pass may
  // rewrite it (a new data entry after a reverse-pointer error) but never
  // invalidate it.
  logic [4:0] own_bank_s8;
  assign own_bank_s8 = 5'(aux_s8[14] * WAYS + int'(aux_s8[13:10]));

  a_evict_keeps_own :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_active)
      v_s8 && evict_s8 && tag_we_s8[own_bank_s8] &&
      tag_waddr_s8[ROW_W*own_bank_s8+:ROW_W] == aux_s8[ROW_W-1:0] |->
      tag_entry_s8[TE_W*own_bank_s8+38])
  else $error("%m: evict pass invalidated its own tag location");

  // REVERSE-POINTER WRITES
  // A pointer is written only where the commit also writes the valid tag that
  // points back at its entry, or by an evict pass that records its own
  // location, whose tag the miss commit wrote.
  logic [4:0] rp_bank_s8;
  logic       rp_tag_written_s8;
  logic       rp_is_own_s8;
  assign rp_bank_s8 = 5'(rp_wdata_s8[14] * WAYS + int'(rp_wdata_s8[3:0]));

  always_comb begin
    logic [TE_W-1:0] entry;
    entry = tag_entry_s8[TE_W*rp_bank_s8+:TE_W];
    rp_tag_written_s8 = tag_we_s8[rp_bank_s8] &&
        tag_waddr_s8[ROW_W*rp_bank_s8+:ROW_W] == rp_wdata_s8[4+:ROW_W] && entry[38] &&
        entry[39+:DENT_W] == rp_waddr_s8;
    // The pointer is {valid, skew, row, way} and the own location {skew, way, row}.
    rp_is_own_s8 = evict_s8 && rp_wdata_s8[14] == aux_s8[14] &&
        rp_wdata_s8[3:0] == aux_s8[13:10] && rp_wdata_s8[13:4] == aux_s8[9:0] &&
        rp_waddr_s8 == dent_s8;
  end

  a_rptr_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_active)
      rp_we_s8 |-> v_s8 && act_s8 == ACT_COMMIT && rp_wdata_s8[15] &&
      (rp_tag_written_s8 || rp_is_own_s8))
  else $error("%m: reverse pointer %0h written without its owning tag", $sampled(rp_waddr_s8));

  // No commit writes a tag while the banks are cleared.
  a_no_write_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> tag_we_s8 == '0 && !rp_we_s8)
  else $error("%m: tag or pointer write during the clear after reset");

  // RELOCATION POINTER
  // The pointer steps by one, only at the commit of a completed capture, and
  // steps are further apart than an op can wait between I3 and S4, because
  // S4 picks between the rows for P and P + 1 only.
  localparam int S4_STAY_MAX = 1 + 5 * S4_DEPTH;
  logic step_s8;
  assign step_s8 = cap_commit_s8 && !cap_abandon_s8;

  a_ptr_step :
  assert property (@(posedge clk) disable iff (!rst_n) trans_active ##1 trans_active |->
      (reloc_ptr == $past(reloc_ptr)) || ((reloc_ptr == $past(reloc_ptr) + 1) && $past(step_s8)))
  else $error("%m: pointer moved from %0d to %0d without a completed capture", $past(reloc_ptr),
              reloc_ptr);

  a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reloc_ptr) <= ROWS)
  else $error("%m: pointer %0d past the last row", reloc_ptr);

  int unsigned since_step;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_step <= 1000;
    else if (step_s8) since_step <= 0;
    else if (since_step < 1000) since_step <= since_step + 1;
  end

  a_ptr_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) step_s8 |-> since_step > S4_STAY_MAX)
  else $error("%m: pointer stepped %0d cycles after the last step", since_step);

endmodule

`default_nettype none

bind bslc_sctl_dec bslc_sctl_dec_chk #(
    .ROW_W   (ROW_W),
    .DENT_W  (DENT_W),
    .ROWS    (ROWS),
    .S4_DEPTH(SCTL_S4_DEPTH),
    .BUILD   (BUILD)
) u_sctl_dec_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_busy       (u_core.sctl_init_busy_q),
    .v_s7            (sctl_v_s7),
    .src_s7          (sctl_op_s7[SCTL_OP_SRC_LSB+:2]),
    .sub_s7          (sctl_op_s7[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W]),
    .tag_s7          (sctl_op_s7[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W]),
    .dent_s7         (sctl_op_s7[SCTL_OP_DENT_LSB+:DENT_W]),
    .aux_s7          (sctl_op_s7[SCTL_OP_AUX_LSB+:SCTL_OP_AUX_W]),
    .capture_s7      (sctl_op_s7[SCTL_OP_CAPTURE_BIT]),
    .trk_s7          (sctl_op_s7[SCTL_OP_REF_LSB+:SCTL_DEC_TRK_W]),
    .op_row_s7       (sctl_op_s7[SCTL_OP_ROW_LSB+:ROW_W]),
    .rows_s8         (sctl_rows_s8),
    .epoch_s7        (sctl_epoch_s7),
    .rdata_s7        (sctl_rdata_s7),
    .v_s8            (sctl_v_s8),
    .act_s8          (sctl_act_s8),
    .ecc_valid_s8    (u_decide.dc_tag_suspect_q),
    .tag_we_s8       (sctl_tag_we_s8),
    .tag_entry_s8    (sctl_tag_entry_s8),
    .tag_waddr_s8    (sctl_tag_waddr_s8),
    .rp_we_s8        (sctl_rp_we_s8),
    .rp_waddr_s8     (sctl_rp_waddr_s8),
    .rp_wdata_s8     (sctl_rp_wdata_s8),
    .cap_commit_s8   (sctl_cap_commit_s8),
    .cap_abandon_s8  (sctl_cap_abandon_s8),
    .trans_active    (u_core.sctl_trans_q),
    .reloc_ptr       (reloc_ptr)
);

`default_nettype wire
