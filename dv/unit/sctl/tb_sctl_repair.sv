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

  // Demands at S6 and commits at S8 keep the repeat limit out of these checks.
  logic                   limit_s7;

  bslc_sctl_decide_repair #(
      .BANKS     (BANKS),
      .RSETS     (RSETS),
      .ROW_W     (ROW_W),
      .TRACKERS  (BANKS),
      .TRK_W     (5),
      .MNT_BANK_W(5)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .op_s6        (104'd0),
      .rows_s6      (rows_s6),
      .retired_s7   (retired_s7),
      .repaired_s7  (repaired_s7),
      .limit_s7     (limit_s7),
      .valid_s8     (valid_s8),
      .act_s8       (2'd0),
      .retry_slot_s8(5'd0),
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
    if (limit_s7 !== 1'b0) fail("a demand is past the repeat limit");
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

// Repeat limit of the repair unit, with stuck tag locations that every pass
// reads with an error until the table retires them or the op excludes them.
module tb_sctl_repair_limit_harness #(
    parameter int    BANKS = 16,
    parameter int    RSETS = 16,
    parameter int    ROW_W = 6,
    parameter string NAME  = "skewed"
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  // Shared include files hold more constants than one bench uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bslc_cfg.vh"
  `include "bslc_req.vh"
  `include "bslc_sctl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SET_BANKS = BANKS / RSETS;
  localparam int LIMIT = 4;  // repeats before exclusions, from the specification
  localparam int OPS = 12;  // sources of the ops, one request each at a time
  localparam int REQUESTS = 1500;
  localparam int FAULTS = 14;  // stuck locations over the rows that the ops read

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $display("ERROR %0t %s: %s", $time, NAME, text);
  endtask

  // DUT
  logic                   rst_n = 1'b0;
  logic [          103:0] op_s6 = '0;
  logic [RSETS*ROW_W-1:0] rows_s6 = '0;
  logic [      BANKS-1:0] retired_s7;
  logic [      BANKS-1:0] repaired_s7;
  logic                   limit_s7;
  logic                   valid_s8 = 1'b0;
  logic [            1:0] act_s8 = SCTL_ACT_COMMIT;
  logic [            4:0] retry_slot_s8 = '0;
  logic [      BANKS-1:0] err_s8 = '0;
  logic                   upd_s8 = 1'b0;
  logic [            4:0] upd_bank_s8 = '0;
  logic [      ROW_W-1:0] upd_row_s8 = '0;
  logic                   upd_retire_s8 = 1'b0;

  bslc_sctl_decide_repair #(
      .BANKS     (BANKS),
      .RSETS     (RSETS),
      .ROW_W     (ROW_W),
      .TRACKERS  (BANKS),
      .TRK_W     (5),
      .MNT_BANK_W(5)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .op_s6        (op_s6),
      .rows_s6      (rows_s6),
      .retired_s7   (retired_s7),
      .repaired_s7  (repaired_s7),
      .limit_s7     (limit_s7),
      .valid_s8     (valid_s8),
      .act_s8       (act_s8),
      .retry_slot_s8(retry_slot_s8),
      .err_s8       (err_s8),
      .upd_s8       (upd_s8),
      .upd_bank_s8  (upd_bank_s8),
      .upd_row_s8   (upd_row_s8),
      .upd_retire_s8(upd_retire_s8)
  );

  // OP SOURCES
  // Each source issues its op with a fixed reference, so the unit must keep
  // their counts apart. Sources 0 and 1 are demands whose replays use the
  // retry slot in their reference.
  typedef struct {
    logic [1:0]  src;
    logic [2:0]  sub;
    logic [5:0]  ref_field;
    logic [31:0] tag;
    logic [4:0]  bank;
  } source_t;

  source_t sources[OPS];

  function automatic source_t make(input logic [1:0] src, input logic [2:0] sub,
                                   input logic [5:0] ref_field, input logic [31:0] tag,
                                   input logic [4:0] bank);
    source_t s;
    s.src = src;
    s.sub = sub;
    s.ref_field = ref_field;
    s.tag = tag;
    s.bank = bank;
    return s;
  endfunction

  function automatic logic [103:0] op_of(input source_t s, input bit first);
    logic [103:0] op;
    op = '0;
    op[SCTL_OP_SRC_LSB+:2] = (s.src == SCTL_SRC_REPLAY && first) ? SCTL_SRC_DEMAND : s.src;
    op[SCTL_OP_SUB_LSB+:SCTL_OP_SUB_W] = s.sub;
    op[SCTL_OP_REF_LSB+:SCTL_OP_REF_W] = s.ref_field;
    op[SCTL_OP_REQ_LSB+BSLC_REQ_TAG_LSB+:BSLC_TAG_W] = s.tag;
    op[SCTL_OP_AUX_LSB+:5] = s.bank;
    return op;
  endfunction

  // MODEL
  int              m_cnt[OPS];
  logic [BANKS-1:0] m_excl[OPS];
  bit              active[OPS];
  bit              first[OPS];
  int              round[OPS];  // tag-error repeats since the last wait
  int              fails[OPS];  // stuck banks under the rows of the op
  logic [RSETS*ROW_W-1:0] rows[OPS];
  int              fault_bank[FAULTS];
  int              fault_row[FAULTS];
  int              most = 0;
  int              excluded = 0;

  function automatic int row_of(input logic [RSETS*ROW_W-1:0] r, input int bank);
    return int'(r[ROW_W*(bank/SET_BANKS)+:ROW_W]);
  endfunction

  function automatic bit stuck(input logic [RSETS*ROW_W-1:0] r, input int bank);
    for (int f = 0; f < FAULTS; f++)
      if (fault_bank[f] == bank && fault_row[f] == row_of(r, bank)) return 1'b1;
    return 1'b0;
  endfunction

  task automatic start(input int k);
    active[k] = 1'b1;
    first[k]  = 1'b1;
    round[k]  = 0;
    fails[k]  = 0;
    for (int s = 0; s < RSETS; s++) rows[k][ROW_W*s+:ROW_W] = ROW_W'($urandom_range(3));
    for (int b = 0; b < BANKS; b++) if (stuck(rows[k], b)) fails[k]++;
  endtask

  // One pass of source k through S6, S7 and S8. The pass reports the lowest
  // stuck bank that it reads and that is neither retired nor excluded, and
  // the entry is invalidated where the decision would: at a repaired
  // location, or past the limit.
  task automatic pass(input int k);
    int err_bank;
    bit retire;
    bit wait_lock;
    logic [BANKS-1:0] stuck_vec;
    @(negedge clk);
    op_s6   = op_of(sources[k], first[k]);
    rows_s6 = rows[k];
    @(negedge clk);
    op_s6   = '0;
    rows_s6 = '0;
    if (limit_s7 !== (m_cnt[k] >= LIMIT))
      fail($sformatf("source %0d: limit %b after %0d repeats", k, limit_s7, m_cnt[k]));
    if ((retired_s7 & m_excl[k]) !== m_excl[k])
      fail($sformatf("source %0d: retired %h misses excluded banks %h", k, retired_s7, m_excl[k]));
    stuck_vec = '0;
    for (int b = 0; b < BANKS; b++) if (stuck(rows[k], b) && !retired_s7[b]) stuck_vec[b] = 1'b1;
    err_bank = -1;
    for (int b = BANKS - 1; b >= 0; b--) if (stuck_vec[b]) err_bank = b;
    retire = err_bank >= 0 && (repaired_s7[err_bank] || limit_s7);
    wait_lock = err_bank < 0 && $urandom_range(99) < 15;
    @(negedge clk);
    valid_s8      = 1'b1;
    err_s8        = stuck_vec;
    upd_s8        = err_bank >= 0;
    upd_bank_s8   = 5'(err_bank < 0 ? 0 : err_bank);
    upd_row_s8    = ROW_W'(err_bank < 0 ? 0 : row_of(rows[k], err_bank));
    upd_retire_s8 = retire;
    act_s8        = (err_bank >= 0 || wait_lock) ? SCTL_ACT_RETRY : SCTL_ACT_COMMIT;
    retry_slot_s8 = sources[k].ref_field[4:0];
    @(negedge clk);
    valid_s8      = 1'b0;
    err_s8        = '0;
    upd_s8        = 1'b0;
    upd_retire_s8 = 1'b0;
    first[k]      = 1'b0;

    if (err_bank >= 0) begin
      if (m_cnt[k] >= LIMIT && retire) begin
        m_excl[k][err_bank] = 1'b1;
        excluded++;
      end
      m_cnt[k] = (m_cnt[k] >= LIMIT) ? LIMIT : m_cnt[k] + 1;
      round[k]++;
      if (round[k] > most) most = round[k];
      if (round[k] > LIMIT + fails[k])
        fail($sformatf("source %0d: %0d repeats with %0d stuck banks", k, round[k], fails[k]));
    end else if (wait_lock) begin
      m_excl[k] = '0;
      round[k]  = 0;
    end else begin
      m_cnt[k]  = 0;
      m_excl[k] = '0;
      active[k] = 1'b0;
    end
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    sources[0]  = make(SCTL_SRC_REPLAY, 3'd0, 6'd7, 32'h100, 5'd0);
    sources[1]  = make(SCTL_SRC_REPLAY, 3'd0, 6'd31, 32'h101, 5'd0);
    sources[2]  = make(SCTL_SRC_PASS, SCTL_PASS_INVAL, 6'd5, 32'h102, 5'd0);
    sources[3]  = make(SCTL_SRC_PASS, SCTL_PASS_EVICT, 6'd63, 32'h103, 5'd0);
    sources[4]  = make(SCTL_SRC_PASS, SCTL_PASS_REDIRTY, 6'd5, 32'h104, 5'd0);
    sources[5]  = make(SCTL_SRC_RELOC, 3'd0, 6'd3, 32'h105, 5'd0);
    sources[6]  = make(SCTL_SRC_RELOC, 3'd0, 6'd32, 32'h106, 5'd0);
    sources[7]  = make(SCTL_SRC_PASS, SCTL_PASS_MNT_ROW, 6'd0, 32'h0, 5'd0);
    sources[8]  = make(SCTL_SRC_PASS, SCTL_PASS_MNT_ENTRY, 6'd1, 32'h0, 5'd2);
    sources[9]  = make(SCTL_SRC_PASS, SCTL_PASS_MNT_ENTRY, 6'd1, 32'h0, 5'(BANKS - 1));
    sources[10] = make(SCTL_SRC_PASS, SCTL_PASS_MNT_LINE, 6'd1, 32'h1234, 5'd0);
    sources[11] = make(SCTL_SRC_PASS, SCTL_PASS_MNT_LINE, 6'd1, 32'h5678, 5'd0);
    for (int k = 0; k < OPS; k++) begin
      m_cnt[k]  = 0;
      m_excl[k] = '0;
      active[k] = 1'b0;
    end
    // stuck locations in distinct banks of rows 0 to 3, more than the table holds
    for (int f = 0; f < FAULTS; f++) begin
      fault_bank[f] = (f * 5) % BANKS;
      fault_row[f]  = f % 4;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Source 0 alone: the first passes fill the table, then the limit takes over.
    start(0);
    while (active[0]) pass(0);

    // Sources side by side, each repeated until it commits
    for (int n = 0; n < REQUESTS; n++) begin
      int k;
      k = $urandom_range(OPS - 1);
      if (!active[k]) start(k);
      pass(k);
    end
    for (int k = 0; k < OPS; k++) while (active[k]) pass(k);

    $display("%s: at most %0d repeats between waits, %0d banks excluded", NAME, most, excluded);
    if (excluded == 0) fail("no pass reached the limit");
    done = 1'b1;
  end

endmodule

module tb_sctl_repair_limit;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic done_skewed;
  logic done_decoupled;
  int   errors_skewed;
  int   errors_decoupled;

  tb_sctl_repair_limit_harness #(
      .BANKS(16),
      .RSETS(16),
      .ROW_W(6),
      .NAME ("skewed")
  ) u_skewed (
      .clk   (clk),
      .done  (done_skewed),
      .errors(errors_skewed)
  );

  tb_sctl_repair_limit_harness #(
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
