module tb_fifo;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  wire [3:0] done;
  int        errors[4];

  tb_fifo_case #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_case_4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_fifo_case #(
      .WIDTH(16),
      .DEPTH(1)
  ) u_case_1 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_fifo_case #(
      .WIDTH(12),
      .DEPTH(5)
  ) u_case_5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_fifo_case #(
      .WIDTH(48),
      .DEPTH(32)
  ) u_case_32 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    wait (&done);
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (total == 0) $display("TEST PASSED tb_fifo");
    else $fatal(1, "tb_fifo: %0d errors", total);
    $finish;
  end

endmodule
