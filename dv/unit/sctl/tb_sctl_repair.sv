// Tag repair table against a model of the rules of the interface specification.
module tb_sctl_repair_harness #(
    parameter int    BANKS = 16,
    parameter int    RSETS = 16,
    parameter int    ROW_W = 6,
    parameter string NAME  = "skewed"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ENTRIES = 4;
  localparam int SET_BANKS = BANKS / RSETS;
  localparam int RANDOM_OPS = 3000;

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] REPAIRED = 2'd1;
  localparam logic [1:0] RETIRED = 2'd2;

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $display("ERROR %0t %s: %s", $time, NAME, text);
  endtask

  // DUT
  logic                   rst_n = 1'b0;
  logic [RSETS*ROW_W-1:0] rows_s6 = '0;
  logic [      BANKS-1:0] retired_s7;
  logic [      BANKS-1:0] repaired_s7;
  logic                   valid_s8 = 1'b0;
  logic [      BANKS-1:0] err_s8 = '0;
  logic                   upd_s8 = 1'b0;
  logic [            4:0] upd_bank_s8 = '0;
  logic [      ROW_W-1:0] upd_row_s8 = '0;
  logic                   upd_retire_s8 = 1'b0;

  bslc_sctl_decide_repair #(
      .BANKS(BANKS),
      .RSETS(RSETS),
      .ROW_W(ROW_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rows_s6      (rows_s6),
      .retired_s7   (retired_s7),
      .repaired_s7  (repaired_s7),
      .valid_s8     (valid_s8),
      .err_s8       (err_s8),
      .upd_s8       (upd_s8),
      .upd_bank_s8  (upd_bank_s8),
      .upd_row_s8   (upd_row_s8),
      .upd_retire_s8(upd_retire_s8)
  );

  // MODEL
  logic [1:0] m_state[ENTRIES];
  int         m_bank [ENTRIES];
  int         m_row  [ENTRIES];
  int         reused = 0;  // errors recorded in a repaired entry
  int         dropped = 0;  // errors left out with four retired entries

  function automatic int find(input int bank, input int row);
    for (int e = 0; e < ENTRIES; e++)
      if (m_state[e] != FREE && m_bank[e] == bank && m_row[e] == row) return e;
    return -1;
  endfunction

  function automatic int row_of(input logic [RSETS*ROW_W-1:0] rows, input int bank);
    return int'(rows[ROW_W*(bank/SET_BANKS)+:ROW_W]);
  endfunction

  // Locations that the op reads: one row per row select
  function automatic logic [RSETS*ROW_W-1:0] random_rows();
    logic [RSETS*ROW_W-1:0] rows;
    for (int s = 0; s < RSETS; s++) rows[ROW_W*s+:ROW_W] = ROW_W'($urandom_range(3));
    return rows;
  endfunction

  // One op through S6, S7 and S8, alone in the pipeline. At S8 it reports
  // the error of bank err_bank (none when negative), and retire tells the
  // table that S7 invalidated the location, as the decision does for a
  // recorded location that fails again. A squashed op (valid low) frees
  // nothing.
  task automatic op(input logic [RSETS*ROW_W-1:0] rows, input int err_bank, input bit retire,
                    input bit valid = 1'b1);
    logic [BANKS-1:0] want_retired;
    logic [BANKS-1:0] want_repaired;
    int at;
    int row;
    at = -1;
    want_retired  = '0;
    want_repaired = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (m_state[e] != FREE && row_of(rows, m_bank[e]) == m_row[e]) begin
        if (m_state[e] == RETIRED) want_retired[m_bank[e]] = 1'b1;
        if (m_state[e] == REPAIRED) want_repaired[m_bank[e]] = 1'b1;
      end
    end

    // S6
    @(negedge clk);
    rows_s6 = rows;
    @(negedge clk);
    // S7
    rows_s6 = '0;
    if (retired_s7 !== want_retired || repaired_s7 !== want_repaired)
      fail($sformatf("S7 retired %h repaired %h, model %h %h", retired_s7, repaired_s7,
                     want_retired, want_repaired));
    @(negedge clk);
    // S8
    valid_s8      = valid;
    err_s8        = '0;
    upd_s8        = err_bank >= 0;
    upd_bank_s8   = 5'(err_bank < 0 ? 0 : err_bank);
    upd_row_s8    = ROW_W'(err_bank < 0 ? 0 : row_of(rows, err_bank));
    upd_retire_s8 = retire;
    if (err_bank >= 0) err_s8[err_bank] = 1'b1;
    @(negedge clk);
    valid_s8      = 1'b0;
    err_s8        = '0;
    upd_s8        = 1'b0;
    upd_retire_s8 = 1'b0;

    // Model of the same commit: the reported location first, then the
    // repaired locations the op read without an error.
    if (err_bank >= 0) begin
      row = row_of(rows, err_bank);
      at  = find(err_bank, row);
      if (at >= 0) begin
        if (retire) m_state[at] = RETIRED;
      end else begin
        for (int e = 0; e < ENTRIES && at < 0; e++) if (m_state[e] == FREE) at = e;
        if (at < 0) begin
          for (int e = 0; e < ENTRIES && at < 0; e++) if (m_state[e] == REPAIRED) at = e;
          if (at >= 0) reused++;
        end
        if (at >= 0) begin
          m_state[at] = retire ? RETIRED : REPAIRED;
          m_bank[at]  = err_bank;
          m_row[at]   = row;
        end else begin
          dropped++;
        end
      end
    end
    if (valid) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (e != at && m_state[e] == REPAIRED && row_of(rows, m_bank[e]) == m_row[e] &&
            m_bank[e] != err_bank)
          m_state[e] = FREE;
      end
    end
    compare();
  endtask

  task automatic compare();
    for (int e = 0; e < ENTRIES; e++) begin
      if (dut.rep_state_q[2*e+:2] !== m_state[e])
        fail($sformatf("entry %0d state %0d, model %0d", e, dut.rep_state_q[2*e+:2], m_state[e]));
      else if (m_state[e] != FREE &&
               (int'(dut.rep_bank_q[5*e+:5]) != m_bank[e] ||
                int'(dut.rep_row_q[ROW_W*e+:ROW_W]) != m_row[e]))
        fail($sformatf("entry %0d holds bank %0d row %0d, model %0d %0d", e,
                       dut.rep_bank_q[5*e+:5], dut.rep_row_q[ROW_W*e+:ROW_W], m_bank[e], m_row[e]));
    end
  endtask

  // Rows that put location (bank, row) under the op, the others elsewhere
  function automatic logic [RSETS*ROW_W-1:0] rows_at(input int bank, input int row);
    logic [RSETS*ROW_W-1:0] rows;
    for (int s = 0; s < RSETS; s++) rows[ROW_W*s+:ROW_W] = ROW_W'(s == bank / SET_BANKS ? row : row + 8);
    return rows;
  endfunction

  int banks[5];

  initial begin
    done   = 1'b0;
    errors = 0;
    foreach (m_state[e]) m_state[e] = FREE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Four errors fill the table, the fifth takes the lowest repaired entry
    for (int n = 0; n < 5; n++) banks[n] = (n * SET_BANKS + n) % BANKS;
    for (int n = 0; n < 5; n++) op(rows_at(banks[n], 1), banks[n], 1'b0, 1'b0);
    if (reused != 1) fail($sformatf("%0d errors reused a repaired entry, expected 1", reused));

    // The location whose entry was taken is recorded again, in entry 1
    op(rows_at(banks[0], 1), banks[0], 1'b0, 1'b0);

    // A recorded location that fails again is retired
    op(rows_at(banks[2], 1), banks[2], 1'b1);

    // A clean read of a repaired location frees its entry, a retired one stays
    op(rows_at(banks[3], 1), -1, 1'b0);
    op(rows_at(banks[2], 1), -1, 1'b0);

    // Four retired entries, then an error that is not recorded
    for (int n = 0; n < 4; n++) begin
      op(rows_at(banks[n], 2), banks[n], 1'b0, 1'b0);
      op(rows_at(banks[n], 2), banks[n], 1'b1, 1'b0);
    end
    op(rows_at(banks[4], 3), banks[4], 1'b0, 1'b0);
    if (dropped == 0) fail("no error was left out with four retired entries");

    // Random ops from a fresh table. A recorded location that fails again is
    // retired, and a new one now and then, as after an invalidating error.
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    foreach (m_state[e]) m_state[e] = FREE;
    for (int n = 0; n < RANDOM_OPS; n++) begin
      logic [RSETS*ROW_W-1:0] rows;
      int err_bank;
      int at;
      rows = random_rows();
      err_bank = ($urandom_range(99) < 40) ? int'($urandom_range(BANKS - 1)) : -1;
      at = err_bank >= 0 ? find(err_bank, row_of(rows, err_bank)) : -1;
      op(rows, err_bank, at >= 0 ? (m_state[at] == REPAIRED && $urandom_range(1)) :
         ($urandom_range(7) == 0), $urandom_range(99) < 70);
      // a table of retired entries only would end the random phase early
      if (n % 500 == 499) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        foreach (m_state[e]) m_state[e] = FREE;
      end
    end

    $display("%s: %0d errors in a repaired entry, %0d left out", NAME, reused, dropped);
    done = 1'b1;
  end

endmodule

module tb_sctl_repair;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic done_skewed;
  logic done_decoupled;
  int   errors_skewed;
  int   errors_decoupled;

  tb_sctl_repair_harness #(
      .BANKS(16),
      .RSETS(16),
      .ROW_W(6),
      .NAME ("skewed")
  ) u_skewed (
      .clk   (clk),
      .done  (done_skewed),
      .errors(errors_skewed)
  );

  tb_sctl_repair_harness #(
      .BANKS(24),
      .RSETS(2),
      .ROW_W(6),
      .NAME ("decoupled")
  ) u_decoupled (
      .clk   (clk),
      .done  (done_decoupled),
      .errors(errors_decoupled)
  );

  initial begin
    wait (done_skewed && done_decoupled);
    if (errors_skewed + errors_decoupled == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors_skewed + errors_decoupled);
    $finish;
  end

  initial begin
    #10_000_000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
