module tb_secded_case #(
    parameter int DATA_W = 64,
    parameter int CHECK_W = 8,
    parameter int RANDOM_WORDS = 200,
    parameter int PAIR_WORDS = 4
) (
    output logic done,
    output int   errors
);

  localparam int HamW = CHECK_W - 1;
  localparam int CodeW = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] data;
  wire  [CHECK_W-1:0] check;
  logic [ DATA_W-1:0] stored_data;
  logic [CHECK_W-1:0] stored_check;
  wire  [ DATA_W-1:0] data_corr;
  wire                err_single;
  wire                err_double;
  wire  [CHECK_W-1:0] syndrome;

  bslc_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data (data),
      .check(check)
  );

  bslc_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data      (stored_data),
      .check     (stored_check),
      .data_corr (data_corr),
      .err_single(err_single),
      .err_double(err_double),
      .syndrome  (syndrome)
  );

  // REFERENCE CODE
  // Codeword positions 1..DATA_W+HamW with check bit i at position 2**i and
  // the data bits in order at the other positions.
  int position_of[DATA_W];

  function automatic void place_data();
    int next = 0;
    for (int p = 1; next < DATA_W; p++) begin
      if ((p & (p - 1)) != 0) begin
        position_of[next] = p;
        next++;
      end
    end
  endfunction

  function automatic logic [CHECK_W-1:0] reference_check(logic [DATA_W-1:0] value);
    int syndrome_sum = 0;
    logic [CHECK_W-1:0] result;
    for (int j = 0; j < DATA_W; j++) if (value[j]) syndrome_sum ^= position_of[j];
    result[HamW-1:0] = HamW'(syndrome_sum);
    result[HamW] = ^{value, result[HamW-1:0]};
    return result;
  endfunction

  // Expected syndrome of a flip of bit k of the stored word {check, data}.
  function automatic logic [CHECK_W-1:0] flip_syndrome(int k);
    if (k < DATA_W) return {1'b1, HamW'(position_of[k])};
    if (k < DATA_W + HamW) return {1'b1, HamW'(1 << (k - DATA_W))};
    return {1'b1, {HamW{1'b0}}};
  endfunction

  // Position of bit k of the stored word {check, data}; the overall parity bit has none.
  function automatic int stored_position(int k);
    if (k < DATA_W) return position_of[k];
    if (k < DATA_W + HamW) return 1 << (k - DATA_W);
    return 0;
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value = '0;
    repeat ((DATA_W + 31) / 32) value = DATA_W'({value, $urandom()});
    return value;
  endfunction

  int singles = 0;
  int doubles = 0;
  int triples = 0;

  task automatic apply(input logic [CodeW-1:0] word);
    {stored_check, stored_data} = word;
    #1;
  endtask

  task automatic check_word(input logic [DATA_W-1:0] value, input bit all_pairs);
    logic [CodeW-1:0] clean;
    data = value;
    #1;
    if (check !== reference_check(value)) begin
      errors++;
      $error("%m: check %h for data %h, expected %h", check, value, reference_check(value));
    end
    clean = {check, value};

    apply(clean);
    if (err_single || err_double || syndrome !== '0 || data_corr !== value) begin
      errors++;
      $error("%m: clean word %h flagged %b%b syndrome %h", clean, err_single, err_double, syndrome);
    end

    for (int k = 0; k < CodeW; k++) begin
      apply(clean ^ (CodeW'(1) << k));
      if (!err_single || err_double || data_corr !== value || syndrome !== flip_syndrome(k)) begin
        errors++;
        $error("%m: flip of bit %0d in %h: single %b double %b syndrome %h corrected %h", k, clean,
               err_single, err_double, syndrome, data_corr);
      end
      singles++;
    end

    for (int k = 0; k < CodeW; k++) begin
      for (int m = k + 1; m < CodeW; m++) begin
        if (!all_pairs && $urandom_range(CodeW - 1) != 0) continue;
        apply(clean ^ (CodeW'(1) << k) ^ (CodeW'(1) << m));
        if (err_single || !err_double) begin
          errors++;
          $error("%m: flips of bits %0d and %0d in %h: single %b double %b", k, m, clean,
                 err_single, err_double);
        end
        doubles++;
      end
    end

    // Three flips give odd parity. The decoder reports an uncorrectable error
    // when their syndrome points past the last position and a single one otherwise.
    for (int n = 0; n < CodeW; n++) begin
      int k = $urandom_range(CodeW - 1);
      int m = (k + 1 + $urandom_range(CodeW - 2)) % CodeW;
      int q = 0;
      int sum;
      bit past_end;
      do q = $urandom_range(CodeW - 1); while (q == k || q == m);
      sum = stored_position(k) ^ stored_position(m) ^ stored_position(q);
      past_end = (sum > DATA_W + HamW);
      apply(clean ^ (CodeW'(1) << k) ^ (CodeW'(1) << m) ^ (CodeW'(1) << q));
      if (err_single !== !past_end || err_double !== past_end || syndrome !== {1'b1, HamW'(sum)}) begin
        errors++;
        $error("%m: flips of bits %0d, %0d and %0d in %h: single %b double %b syndrome %h", k, m,
               q, clean, err_single, err_double, syndrome);
      end
      triples++;
    end
  endtask

  initial begin
    logic [DATA_W-1:0] value;
    done   = 1'b0;
    errors = 0;
    place_data();
    check_word('0, 1'b1);
    check_word('1, 1'b1);
    for (int w = 0; w < PAIR_WORDS; w++) begin
      value = random_data();
      check_word(value, 1'b1);
    end
    for (int j = 0; j < DATA_W; j++) check_word(DATA_W'(1) << j, 1'b0);
    for (int w = 0; w < RANDOM_WORDS; w++) begin
      value = random_data();
      check_word(value, 1'b0);
    end
    $display("%m: (%0d,%0d) %0d single, %0d double and %0d triple errors checked", CodeW, DATA_W,
             singles, doubles, triples);
    done = 1'b1;
  end

endmodule
