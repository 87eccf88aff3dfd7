module tb_secded;

  wire [3:0] done;
  int        errors[4];

  tb_secded_case #(
      .DATA_W (64),
      .CHECK_W(8)
  ) u_data (
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_secded_case #(
      .DATA_W (39),
      .CHECK_W(7)
  ) u_tag (
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_secded_case #(
      .DATA_W (16),
      .CHECK_W(6)
  ) u_rptr (
      .done  (done[2]),
      .errors(errors[2])
  );

  // Decoupled tag entry with its forward pointer.
  tb_secded_case #(
      .DATA_W (53),
      .CHECK_W(7)
  ) u_dec_tag (
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int total;
    wait (&done);
    total = errors[0] + errors[1] + errors[2] + errors[3];
    if (total == 0) $display("TEST PASSED tb_secded");
    else $fatal(1, "tb_secded: %0d errors", total);
    $finish;
  end

endmodule
