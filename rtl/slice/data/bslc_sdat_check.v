// SECDED check of the array line and choice of old and new data at stage 2.
module bslc_sdat_check #(
    parameter PW_W = 92,
    parameter FR_W = 42
) (
    // ARRAY LINE
    input [287:0] ram0_rdata,
    input [287:0] ram1_rdata,

    // OP AND ITS SOURCES
    input            s2_valid,
    input [PW_W-1:0] s2_op,
    input [   511:0] rf_line,
    input [   511:0] fill_line,
    input [   575:0] fill_merge,
    input [FR_W-1:0] fill_record,
    input [   575:0] wdb_line,

    // RESULT
    output [     7:0] single,
    output [     7:0] double,
    output [     7:0] syndrome,
    output            beat,
    output            refetch,
    output            install,
    output [   511:0] old_line,
    output [   575:0] new_line,
    output [PW_W-1:0] op_out
);

  // verilator lint_off UNUSEDPARAM
  `include "bslc_cfg.vh"
  `include "bslc_sdat_defs.vh"
  // verilator lint_on UNUSEDPARAM

  integer i;

  // SECDED CHECK
  wire [511:0] corr;
  wire [7:0] single_raw;
  wire [7:0] double_raw;
  wire [63:0] syndrome_all;

  bslc_sdat_ldec u_ldec (
      .col0      (ram0_rdata),
      .col1      (ram1_rdata),
      .line      (corr),
      .err_single(single_raw),
      .err_double(double_raw),
      .syndrome  (syndrome_all)
  );

  wire ramrd = s2_op[BSLC_PW_RAMRD];
  wire [3:0] kind = s2_op[BSLC_DQ_KIND_LSB+:4];
  wire fill = s2_op[BSLC_PW_FILL];

  assign single = ramrd ? single_raw : 8'd0;
  assign double = ramrd ? double_raw : 8'd0;
  assign refetch = s2_valid && ramrd && !s2_op[BSLC_DQ_DIRTY_BIT] &&
                   (kind == BSLC_DOP_RD_HIT || kind == BSLC_DOP_WR_MERGE ||
                    kind == BSLC_DOP_SWAP_RD) && |double;
  assign install = fill && fill_record[BSLC_FR_INSTALL_BIT];

  // REPORTED WORD
  // The reported word is the lowest failing one, uncorrectable first, and
  // words 4 to 7 sit in beat 1.
  reg [7:0] syndrome_pick;

  always @(*) begin
    syndrome_pick = 8'd0;
    for (i = 7; i >= 0; i = i - 1) begin
      if (single[i]) syndrome_pick = syndrome_all[8*i+:8];
    end
    for (i = 7; i >= 0; i = i - 1) begin
      if (double[i]) syndrome_pick = syndrome_all[8*i+:8];
    end
  end

  assign syndrome = syndrome_pick;
  assign beat     = (|double) ? ~|double[3:0] : ~|single[3:0];

  // OLD AND NEW DATA
  reg [511:0] old_pick;
  reg [575:0] new_pick;

  always @(*) begin
    if (s2_op[BSLC_PW_REFILL]) old_pick = rf_line;
    else if (fill) old_pick = fill_line;
    else old_pick = corr;
    if (fill) new_pick = s2_op[BSLC_PW_MERGE] ? fill_merge : {64'd0, fill_merge[511:0]};
    else if (kind == BSLC_DOP_WR_FULL && s2_op[BSLC_PW_DOP])
      new_pick = {64'hFFFF_FFFF_FFFF_FFFF, wdb_line[511:0]};
    else if (s2_op[BSLC_PW_WDB]) new_pick = wdb_line;
    else new_pick = {64'd0, wdb_line[511:0]};
  end

  assign old_line = old_pick;
  assign new_line = new_pick;

  // FILL RECORD FIELDS
  reg [PW_W-1:0] op_pick;

  always @(*) begin
    op_pick = s2_op;
    if (fill) begin
      op_pick[BSLC_DQ_TAG_LSB+:32]  = fill_record[BSLC_FR_TAG_LSB+:32];
      op_pick[BSLC_DQ_PORT_LSB+:2]  = fill_record[BSLC_FR_PORT_LSB+:2];
      op_pick[BSLC_DQ_TOKEN_LSB+:7] = fill_record[BSLC_FR_TOKEN_LSB+:7];
    end
  end

  assign op_out = op_pick;

endmodule
