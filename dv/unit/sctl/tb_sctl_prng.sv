// Keyed random source across the carry from the low counter half into the high half.
module tb_sctl_prng;

  `include "bslc_idf.vh"

  localparam int BITS = 8;
  localparam int STEPS = 200;  // cycles run on each side of a wrap

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, text);
  endtask

  // DUT
  logic [ 127:0] key;
  logic          run = 1'b0;
  logic [BITS-1:0] bits;

  bslc_sctl_prng #(
      .BITS(BITS)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .prng_key (key),
      .prng_run (run),
      .prng_bits(bits)
  );

  // REFERENCE
  // A second cipher takes the block built from the model count, so the drawn
  // bits match only while the two halves step as one 62-bit count.
  logic [61:0] count = '0;
  logic        ref_valid;
  logic [63:0] ref_block;
  logic [BITS-1:0] ref_bits = '0;

  bslc_idf_cipher u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (key),
      .in_valid (run),
      .in_block ({count[61:32], BSLC_IDF_LANE_PRNG, count[31:0]}),
      .out_valid(ref_valid),
      .out_block(ref_block)
  );

  always @(posedge clk) begin
    if (rst_n && run) count <= count + 62'd1;
    if (rst_n && ref_valid) ref_bits <= ref_block[BITS-1:0];
  end

  // CHECKS
  int carries = 0;
  always @(negedge clk) begin
    if (rst_n) begin
      if ({dut.prng_high_q, dut.prng_low_q} !== count)
        fail($sformatf("counter %016x, model %016x", {dut.prng_high_q, dut.prng_low_q}, count));
      if (bits !== ref_bits) fail($sformatf("bits %02x, model %02x", bits, ref_bits));
    end
  end
  always @(posedge clk) if (rst_n && run && dut.prng_carry_q) carries++;

  // Runs with gaps from a count placed just below a wrap of the low half.
  // The count is placed just after a negative edge, away from the checks.
  task automatic run_across(input logic [29:0] high, input int duty);
    @(negedge clk);
    #1;
    dut.prng_high_q  = high;
    dut.prng_low_q   = 32'hFFFF_FFFF - 32'(STEPS / 2);
    dut.prng_carry_q = 1'b0;
    count = {high, dut.prng_low_q};
    for (int n = 0; n < STEPS; n++) begin
      run = ($urandom_range(99) < duty);
      @(negedge clk);
    end
    run = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  initial begin
    key = {$urandom, $urandom, $urandom, $urandom};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Low half wraps into a high half in the middle of its range
    run_across(30'($urandom), 100);
    run_across(30'($urandom), 60);

    // Both halves wrap, back to a count of zero
    run_across({30{1'b1}}, 80);
    if (count >= 62'(STEPS)) fail($sformatf("count %016x did not wrap", count));

    // The low half stalls at all ones and steps on with the next run
    @(negedge clk);
    #1;
    dut.prng_low_q = 32'hFFFF_FFFD;
    count = {dut.prng_high_q, 32'hFFFF_FFFD};
    for (int n = 0; n < 12; n++) begin
      run = n % 4 == 3;
      @(negedge clk);
    end
    run = 1'b0;
    repeat (20) @(negedge clk);

    $display("carries %0d", carries);
    if (carries < 4) fail($sformatf("only %0d carries into the high half", carries));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
