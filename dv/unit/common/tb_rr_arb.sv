module tb_rr_arb;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  wire [3:0] done;
  int        errors[4];

  tb_rr_arb_case #(
      .N(4)
  ) u_case_4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_rr_arb_case #(
      .N(1)
  ) u_case_1 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_rr_arb_case #(
      .N(5)
  ) u_case_5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_rr_arb_case #(
      .N(16)
  ) u_case_16 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    wait (&done);
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (total == 0) $display("TEST PASSED tb_rr_arb");
    else $fatal(1, "tb_rr_arb: %0d errors", total);
    $finish;
  end

endmodule
