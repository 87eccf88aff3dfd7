module tb_idf;

  localparam int MaxVectors = 4096;
  localparam int Latency = 3;
  localparam int SkewRows = 16;
  localparam int FieldW = 10;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle++;
  end

  // STIMULUS
  logic [127:0] key;
  logic         in_valid;
  logic [ 31:0] in_tag;
  logic [  1:0] in_lane;

  wire          cipher_valid;
  wire  [ 63:0] cipher_block;
  wire          skew_valid;
  wire  [159:0] skew_rows;
  wire          layout_valid;
  wire  [111:0] layout_rows;
  wire          dec_valid;
  wire  [ 19:0] dec_rows;

  bslc_idf_cipher u_cipher (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (key),
      .in_valid (in_valid),
      .in_block ({30'b0, in_lane, in_tag}),
      .out_valid(cipher_valid),
      .out_block(cipher_block)
  );

  bslc_idf #(
      .LANES   (3),
      .ROWS_OUT(16),
      .ROW_W   (10)
  ) u_idf_skew (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (key),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .out_valid(skew_valid),
      .out_rows (skew_rows)
  );

  bslc_idf #(
      .LANES   (3),
      .ROWS_OUT(16),
      .ROW_W   (7)
  ) u_idf_layout (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (key),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .out_valid(layout_valid),
      .out_rows (layout_rows)
  );

  bslc_idf #(
      .LANES   (1),
      .ROWS_OUT(2),
      .ROW_W   (10)
  ) u_idf_dec (
      .clk      (clk),
      .rst_n    (rst_n),
      .key      (key),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .out_valid(dec_valid),
      .out_rows (dec_rows)
  );

  // VECTORS
  typedef struct {
    logic [127:0] key;
    logic [1:0]   lane;
    logic [31:0]  tag;
    logic [63:0]  block;
    logic [9:0]   rows[SkewRows];
  } vector_t;

  vector_t vectors[$];

  task automatic load_vectors(input string path);
    int fd;
    int got;
    string header;
    vector_t entry;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    void'($fgets(header, fd));
    if (header.substr(0, 1) != "//") $fatal(1, "vector file lacks its header line");
    while (!$feof(
        fd
    ) && vectors.size() < MaxVectors) begin
      got = $fscanf(fd, "%h %h %h %h", entry.key, entry.lane, entry.tag, entry.block);
      if (got != 4) break;
      for (int b = 0; b < SkewRows; b++) begin
        got = $fscanf(fd, "%h", entry.rows[b]);
        if (got != 1) $fatal(1, "short row list in vector %0d", vectors.size());
      end
      vectors.push_back(entry);
    end
    $fclose(fd);
  endtask

  // SCOREBOARD
  typedef struct {
    int index;
    int due;
  } expect_t;

  expect_t pending[$];
  int errors;
  int compared;

  task automatic check_outputs(input vector_t v, input int index);
    logic [159:0] want_skew;
    logic [111:0] want_layout;
    logic [ 19:0] want_dec;
    for (int b = 0; b < SkewRows; b++) begin
      want_skew[b*FieldW+:FieldW] = v.rows[b];
      want_layout[b*7+:7] = v.rows[b][6:0];
    end
    want_dec = {v.rows[1], v.rows[0]};
    if (cipher_block !== v.block) begin
      errors++;
      $error("vector %0d: cipher block %h, expected %h", index, cipher_block, v.block);
    end
    if (skew_rows !== want_skew) begin
      errors++;
      $error("vector %0d: skewed rows %h, expected %h", index, skew_rows, want_skew);
    end
    if (layout_rows !== want_layout) begin
      errors++;
      $error("vector %0d: 7-bit rows %h, expected %h", index, layout_rows, want_layout);
    end
    if (dec_rows !== want_dec) begin
      errors++;
      $error("vector %0d: decoupled rows %h, expected %h", index, dec_rows, want_dec);
    end
    compared++;
  endtask

  // Outputs are sampled at the falling edge, between register updates.
  initial
    forever begin
      @(negedge clk);
      if ({cipher_valid, skew_valid, layout_valid, dec_valid} != {4{cipher_valid}}) begin
        errors++;
        $error("output valid flags disagree at cycle %0d", cycle);
      end
      if (cipher_valid) begin
        if (pending.size() == 0) begin
          errors++;
          $error("output valid with nothing in flight at cycle %0d", cycle);
        end else if (pending[0].due != cycle) begin
          errors++;
          $error("vector %0d left at cycle %0d, due at %0d", pending[0].index, cycle,
                 pending[0].due);
          void'(pending.pop_front());
        end else begin
          check_outputs(vectors[pending[0].index], pending[0].index);
          void'(pending.pop_front());
        end
      end else if (pending.size() != 0 && pending[0].due <= cycle) begin
        errors++;
        $error("vector %0d missing at cycle %0d", pending[0].index, cycle);
        void'(pending.pop_front());
      end
    end

  // DRIVER
  task automatic drive_idle();
    in_valid <= 1'b0;
    in_tag   <= $urandom();
    in_lane  <= 2'($urandom());
  endtask

  task automatic drain();
    while (pending.size() != 0) @(negedge clk);
    @(negedge clk);
  endtask

  // Keys change only while nothing is in flight, as the interface requires.
  task automatic run_pass(input int bubble_percent);
    logic [127:0] current_key;
    current_key = ~vectors[0].key;
    foreach (vectors[i]) begin
      if (vectors[i].key !== current_key) begin
        drive_idle();
        drain();
        current_key = vectors[i].key;
        key <= current_key;
        @(negedge clk);
      end
      while ($urandom_range(
          99
      ) < bubble_percent) begin
        drive_idle();
        @(negedge clk);
      end
      in_valid <= 1'b1;
      in_tag   <= vectors[i].tag;
      in_lane  <= vectors[i].lane;
      pending.push_back('{index: i, due: cycle + Latency});
      @(negedge clk);
    end
    drive_idle();
    drain();
  endtask

  // RESET WITH BLOCKS IN FLIGHT
  task automatic reset_in_flight();
    in_valid <= 1'b1;
    in_tag   <= vectors[0].tag;
    @(negedge clk);
    @(negedge clk);
    drive_idle();
    rst_n <= 1'b0;
    pending.delete();
    @(negedge clk);
    rst_n <= 1'b1;
    repeat (Latency + 2) begin
      @(negedge clk);
      if (cipher_valid || skew_valid || layout_valid || dec_valid) begin
        errors++;
        $error("a block survived reset at cycle %0d", cycle);
      end
    end
  endtask

  string vector_path;
  int streamed_cycles;

  initial begin
    errors = 0;
    compared = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", vector_path)) vector_path = "dv/tests/cases/idf_vectors.hex";
    load_vectors(vector_path);
    if (vectors.size() < 100) $fatal(1, "only %0d vectors in %s", vectors.size(), vector_path);
    key = vectors[0].key;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // Back to back within each key, then with random bubbles.
    streamed_cycles = cycle;
    run_pass(0);
    streamed_cycles = cycle - streamed_cycles;
    run_pass(30);
    reset_in_flight();

    if (compared != 2 * vectors.size()) begin
      errors++;
      $error("compared %0d outputs, expected %0d", compared, 2 * vectors.size());
    end
    $display("tb_idf: %0d vectors, %0d comparisons, first pass %0d cycles", vectors.size(),
             compared, streamed_cycles);
    if (errors == 0) $display("TEST PASSED tb_idf");
    else $fatal(1, "tb_idf: %0d errors", errors);
    $finish;
  end

endmodule
