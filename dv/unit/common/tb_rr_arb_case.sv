module tb_rr_arb_case #(
    parameter int N = 4,
    parameter int CYCLES = 5000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic         rst_n;
  logic [N-1:0] req;
  logic         advance;
  wire  [N-1:0] grant;

  bslc_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  // MODEL
  // The requester after the last one granted with advance has priority.
  int last;

  function automatic logic [N-1:0] expected_grant();
    for (int k = 1; k <= N; k++) begin
      int index = (last + k) % N;
      if (req[index]) return N'(1) << index;
    end
    return '0;
  endfunction

  int grants = 0;
  int wraps = 0;

  initial begin
    logic [N-1:0] want;
    done = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    req = '0;
    advance = 1'b0;
    last = N - 1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int t = 0; t < CYCLES; t++) begin
      if (t % 1000 == 999) begin
        rst_n = 1'b0;
        last  = N - 1;
        @(negedge clk);
        rst_n = 1'b1;
      end
      req = N'({$urandom(), $urandom()});
      if ($urandom_range(3) == 0) req = '1;
      advance = ($urandom_range(3) != 0);
      #1;
      want = expected_grant();
      if (grant !== want) begin
        errors++;
        $error("%m: req %b last %0d grant %b, expected %b", req, last, grant, want);
      end
      @(negedge clk);
      if (advance && want != '0) begin
        for (int index = 0; index < N; index++) begin
          if (want[index]) begin
            if (index <= last) wraps++;
            last = index;
          end
        end
        grants++;
      end
    end
    if (grants == 0 || wraps == 0) begin
      errors++;
      $error("%m: coverage missed: %0d grants, %0d wraps", grants, wraps);
    end
    $display("%m: N %0d, %0d grants, %0d wraps", N, grants, wraps);
    done = 1'b1;
  end

endmodule
