module tb_ram;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  wire [15:0] done;
  int         errors[16];

  tb_ram_1r1w_case #(
      .WIDTH(46),
      .DEPTH(1024)
  ) u_two_port_1024x46 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_1r1w_case #(
      .WIDTH(46),
      .DEPTH(128)
  ) u_two_port_128x46 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_1r1w_case #(
      .WIDTH(138),
      .DEPTH(32)
  ) u_two_port_32x138 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_1r1w_case #(
      .WIDTH(64),
      .DEPTH(64)
  ) u_two_port_64x64 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_1r1w_case #(
      .WIDTH(22),
      .DEPTH(16384)
  ) u_two_port_16384x22 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ram_1r1w_case #(
      .WIDTH(8),
      .DEPTH(16)
  ) u_two_port_16x8 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_ram_1r1w_case #(
      .WIDTH(512),
      .DEPTH(64)
  ) u_two_port_64x512 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_ram_1rw_case #(
      .WIDTH(288),
      .DEPTH(16384)
  ) u_one_port_16384x288 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_ram_1rw_case #(
      .WIDTH(288),
      .DEPTH(2048)
  ) u_one_port_2048x288 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  tb_ram_1rw_case #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_one_port_16x32 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  tb_ram_1rw_case #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_one_port_256x256 (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
  );

  tb_ram_1rw_case #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_one_port_256x32 (
      .clk   (clk),
      .done  (done[11]),
      .errors(errors[11])
  );

  tb_ram_1rw_case #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_one_port_128x64 (
      .clk   (clk),
      .done  (done[12]),
      .errors(errors[12])
  );

  tb_ram_1rw_case #(
      .WIDTH(512),
      .DEPTH(16)
  ) u_one_port_16x512 (
      .clk   (clk),
      .done  (done[13]),
      .errors(errors[13])
  );

  // Sixteen and nine rows of macros, with the write stage of the macro build
  tb_ram_1r1w_case #(
      .WIDTH(22),
      .DEPTH(2048)
  ) u_two_port_2048x22 (
      .clk   (clk),
      .done  (done[14]),
      .errors(errors[14])
  );

  tb_ram_1r1w_case #(
      .WIDTH(70),
      .DEPTH(1152)
  ) u_two_port_1152x70 (
      .clk   (clk),
      .done  (done[15]),
      .errors(errors[15])
  );

  // The macro build of the same test reports under its own name.
`ifdef SYNTHESIS
  localparam string TestName = "tb_ram_macro";
`else
  localparam string TestName = "tb_ram";
`endif

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[k]) total += errors[k];
    if (total == 0) $display("TEST PASSED %s", TestName);
    else $fatal(1, "%s: %0d errors", TestName, total);
    $finish;
  end

endmodule
