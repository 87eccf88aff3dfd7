// Directed S0 issue testbench for the passes and moves of the decoupled build.
module tb_sctl_issue_dec;

  localparam int DENT_W = 14;
  localparam int ROW_W = 10;
  localparam int SRC_DEMAND = 0;
  localparam int SRC_PASS = 2;
  localparam int SRC_RELOC = 3;
  localparam logic [2:0] PASS_INVAL = 3'd0;
  localparam logic [2:0] PASS_EVICT = 3'd1;

  // Op fields as the slice-control definitions place them.
  localparam int OP_WSLOT_LSB = 48;
  localparam int OP_WFULL_BIT = 53;
  localparam int OP_REF_LSB = 54;
  localparam int OP_SRC_LSB = 60;
  localparam int OP_SUB_LSB = 72;
  localparam int OP_DENT_LSB = 75;
  localparam int OP_AUX_LSB = 89;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic              xsl_req_valid = 1'b0;
  logic [      47:0] xsl_req = '0;
  logic              sl_req_credit;
  logic              mshr_pass_req = 1'b0;
  logic [       5:0] mshr_pass_idx = '0;
  logic [      31:0] mshr_pass_line = '0;
  logic              reloc_req = 1'b0;
  logic [       4:0] reloc_trk = '0;
  logic [      31:0] reloc_tag = '0;
  logic [       2:0] mshr_pass_sub = PASS_INVAL;
  logic [DENT_W-1:0] mshr_pass_dent = '0;
  logic [      14:0] mshr_pass_aux = '0;
  logic [      47:0] mshr_pass_reqw = '0;
  logic [       4:0] mshr_pass_wslot = '0;
  logic              mshr_pass_wfull = 1'b0;
  logic [DENT_W-1:0] reloc_dent = '0;
  logic [      14:0] reloc_aux = '0;
  logic              sdat_wbt_credit = 1'b0;
  logic              sdat_dop_credit = 1'b0;
  logic              take_pass;
  logic              take_replay;
  logic              take_demand;
  logic              take_reloc;
  logic              take_any;
  logic [     103:0] op_s0;
  logic [      31:0] tag_s0;

  // Two trackers leave one writeback credit.
  bslc_sctl_issue #(
      .BUILD      (1),
      .MSHRS      (64),
      .WBTS       (2),
      .RETRY_DEPTH(32),
      .ROW_W      (ROW_W),
      .DENT_W     (DENT_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .xsl_req_valid     (xsl_req_valid),
      .xsl_req           (xsl_req),
      .xsl_wfull         (1'b0),
      .sdat_in_wslot     (5'd0),
      .sl_req_credit     (sl_req_credit),
      .run_enable        (1'b1),
      .v_i1              (1'b0),
      .v_i2              (1'b0),
      .v_i3              (1'b0),
      .s4_count          (3'd0),
      .v_s5              (1'b0),
      .v_s6              (1'b0),
      .v_s7              (1'b0),
      .v_s8              (1'b0),
      .dopq_count        (5'd0),
      .mshr_pass_req     (mshr_pass_req),
      .mshr_pass_idx     (mshr_pass_idx),
      .mshr_pass_line    (mshr_pass_line),
      .retry_sel_valid   (1'b0),
      .retry_sel_slot    (5'd0),
      .retry_sel_req     (48'd0),
      .retry_sel_wslot   (5'd0),
      .retry_sel_wfull   (1'b0),
      .reloc_req         (reloc_req),
      .reloc_overdue     (1'b1),
      .reloc_capture     (1'b0),
      .reloc_trk         (reloc_trk),
      .reloc_tag         (reloc_tag),
      .reloc_part        (4'd3),
      .reloc_row         (10'd17),
      .mshr_pass_sub     (mshr_pass_sub),
      .mshr_pass_dent    (mshr_pass_dent),
      .mshr_pass_aux     (mshr_pass_aux),
      .mshr_pass_reqw    (mshr_pass_reqw),
      .mshr_pass_wslot   (mshr_pass_wslot),
      .mshr_pass_wfull   (mshr_pass_wfull),
      .reloc_dent        (reloc_dent),
      .reloc_aux         (reloc_aux),
      .wbt_pass_req      (1'b0),
      .wbt_pass_idx      (6'd0),
      .wbt_pass_line     (32'd0),
      .mnt_req           (1'b0),
      .mnt_kind          (3'd0),
      .mnt_tag           (32'd0),
      .mnt_row           ('0),
      .mnt_bank          (5'd0),
      .mnt_data          (1'b0),
      .mshr_ret_s8       (1'b0),
      .wbt_ret_s8        (1'b0),
      .dop_ret_s8        (2'd0),
      .retry_ret_s8      (1'b0),
      .mshr_release_count(2'd0),
      .sdat_wbt_credit   (sdat_wbt_credit),
      .sdat_dop_credit   (sdat_dop_credit),
      .take_pass         (take_pass),
      .take_replay       (take_replay),
      .take_demand       (take_demand),
      .take_reloc        (take_reloc),
      .take_any          (take_any),
      .op_s0             (op_s0),
      .tag_s0            (tag_s0)
  );

  int errors = 0;

  task automatic fail(string msg);
    errors++;
    $error("[%0t] %s", $time, msg);
  endtask

  task automatic expect_field(string name, logic [63:0] got, logic [63:0] want);
    if (got !== want) fail($sformatf("%s is %h, expected %h", name, got, want));
  endtask

  task automatic set_evict(int idx);
    mshr_pass_req   = 1'b1;
    mshr_pass_idx   = idx;
    mshr_pass_sub   = PASS_EVICT;
    mshr_pass_line  = 32'h1234_5678;
    mshr_pass_reqw  = {32'h1234_5678, 16'h9ab5};
    mshr_pass_wslot = 5'd21;
    mshr_pass_wfull = 1'b1;
    mshr_pass_dent  = 14'h2a5c;
    mshr_pass_aux   = {1'b1, 4'd7, 10'd613};
  endtask

  // MAIN
  initial begin
    string test_name;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    // Evict pass with credits: every field of the MSHR goes into the op.
    @(negedge clk);
    set_evict(37);
    #1;
    if (!take_pass) fail("evict pass not taken with credits");
    expect_field("source", op_s0[OP_SRC_LSB+:2], SRC_PASS);
    expect_field("reference", op_s0[OP_REF_LSB+:6], 37);
    expect_field("pass kind", op_s0[OP_SUB_LSB+:3], PASS_EVICT);
    expect_field("data entry", op_s0[OP_DENT_LSB+:DENT_W], 14'h2a5c);
    expect_field("own location", op_s0[OP_AUX_LSB+:15], {1'b1, 4'd7, 10'd613});
    expect_field("request", op_s0[47:0], {32'h1234_5678, 16'h9ab5});
    expect_field("write slot", op_s0[OP_WSLOT_LSB+:5], 21);
    expect_field("full line", op_s0[OP_WFULL_BIT], 1);
    expect_field("tag", tag_s0, 32'h1234_5678);

    // The pass took the only writeback credit, so the next evict pass waits,
    // and so does demand behind it.
    @(negedge clk);
    xsl_req_valid = 1'b1;
    xsl_req = {32'hcafe_0001, 16'h0000};
    @(negedge clk);
    xsl_req_valid = 1'b0;
    #1;
    if (take_pass) fail("evict pass taken without a writeback credit");
    if (take_demand) fail("demand taken past a waiting pass");

    // An invalidate pass needs no credit and carries only its line.
    mshr_pass_sub = PASS_INVAL;
    #1;
    if (!take_pass) fail("invalidate pass not taken");
    expect_field("pass kind", op_s0[OP_SUB_LSB+:3], PASS_INVAL);
    expect_field("request", op_s0[47:0], {32'h1234_5678, 16'h0000});
    expect_field("full line", op_s0[OP_WFULL_BIT], 0);

    // A returned credit lets the evict pass go.
    mshr_pass_sub   = PASS_EVICT;
    sdat_wbt_credit = 1'b1;
    @(negedge clk);
    sdat_wbt_credit = 1'b0;
    #1;
    if (!take_pass) fail("evict pass not taken after a returned credit");
    @(negedge clk);
    mshr_pass_req   = 1'b0;

    // Demand takes the credit back once returned, then a move of tracker 20.
    sdat_wbt_credit = 1'b1;
    @(negedge clk);
    sdat_wbt_credit = 1'b0;
    #1;
    if (!take_demand) fail("demand not taken");
    expect_field("source", op_s0[OP_SRC_LSB+:2], SRC_DEMAND);
    @(negedge clk);
    reloc_req = 1'b1;
    reloc_trk = 5'd20;
    reloc_tag = 32'h0bad_f00d;
    reloc_dent = 14'h1357;
    reloc_aux = {1'b1, 4'd8, 10'd17};
    sdat_wbt_credit = 1'b1;
    @(negedge clk);
    sdat_wbt_credit = 1'b0;
    #1;
    if (!take_reloc) fail("move not taken");
    expect_field("source", op_s0[OP_SRC_LSB+:2], SRC_RELOC);
    expect_field("tracker", op_s0[OP_REF_LSB+:6], {1'b0, 5'd20});
    expect_field("data entry", op_s0[OP_DENT_LSB+:DENT_W], 14'h1357);
    expect_field("source location", op_s0[OP_AUX_LSB+:15], {1'b1, 4'd8, 10'd17});
    expect_field("tag", tag_s0, 32'h0bad_f00d);
    @(negedge clk);
    reloc_req = 1'b0;

    if (!$value$plusargs("name=%s", test_name)) test_name = "sctl_issue_dec";
    if (errors == 0) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
