// Data-location lock testbench with random holder tables and its own expected holders.
module tb_sctl_dlock;

  localparam int DENT_W = 8;
  localparam int ENTRIES = 1 << DENT_W;
  localparam int BANKS = 24;
  localparam int MSHRS = 64;
  localparam int TRACKERS = 24;
  localparam int CYCLES = 20000;
  localparam logic [2:0] HOLD_MSHR = 3'd1;
  localparam logic [2:0] HOLD_TRK_FREE = 3'd5;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic [          MSHRS-1:0] mshr_dent_lock = '0;
  logic [          MSHRS-1:0] mshr_evict_pending = '0;
  logic [   MSHRS*DENT_W-1:0] mshr_dent = '0;
  logic [        MSHRS*2-1:0] mshr_gen = '0;
  logic [       TRACKERS-1:0] trk_dent_lock = '0;
  logic [TRACKERS*DENT_W-1:0] trk_dent = '0;
  logic [     TRACKERS*2-1:0] trk_gen = '0;
  logic                       dlock_alloc_valid_s8 = 1'b0;
  logic [                5:0] dlock_alloc_idx_s8 = '0;
  logic [         DENT_W-1:0] dlock_alloc_dent_s8 = '0;
  logic                       dlock_alloc_evict_s8 = 1'b0;
  logic                       dlock_alloc_new_s8 = 1'b0;
  logic [   BANKS*DENT_W-1:0] dlock_fptr_s7 = '0;
  logic [          BANKS-1:0] dent_held_s7;
  logic                       lk_hit_valid_s7 = 1'b0;
  logic [         DENT_W-1:0] lk_hit_dent_s7 = '0;
  logic                       dlock_hit_s8;
  logic [                2:0] dlock_kind_s8;
  logic [               10:0] dlock_idx_s8;
  logic [                1:0] dlock_gen_s8;

  bslc_sctl_dlock #(
      .BANKS   (BANKS),
      .DENT_W  (DENT_W),
      .MSHRS   (MSHRS),
      .TRACKERS(TRACKERS)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mshr_dent_lock      (mshr_dent_lock),
      .mshr_evict_pending  (mshr_evict_pending),
      .mshr_dent           (mshr_dent),
      .mshr_gen            (mshr_gen),
      .trk_dent_lock       (trk_dent_lock),
      .trk_dent            (trk_dent),
      .trk_gen             (trk_gen),
      .dlock_alloc_valid_s8(dlock_alloc_valid_s8),
      .dlock_alloc_idx_s8  (dlock_alloc_idx_s8),
      .dlock_alloc_dent_s8 (dlock_alloc_dent_s8),
      .dlock_alloc_evict_s8(dlock_alloc_evict_s8),
      .dlock_alloc_new_s8  (dlock_alloc_new_s8),
      .dlock_fptr_s7       (dlock_fptr_s7),
      .dent_held_s7        (dent_held_s7),
      .lk_hit_valid_s7     (lk_hit_valid_s7),
      .lk_hit_dent_s7      (lk_hit_dent_s7),
      .dlock_hit_s8        (dlock_hit_s8),
      .dlock_kind_s8       (dlock_kind_s8),
      .dlock_idx_s8        (dlock_idx_s8),
      .dlock_gen_s8        (dlock_gen_s8)
  );

  // MODEL
  // Every holder has its own data entry, as the draw guarantees, and an
  // allocation at S8 takes an entry that no holder has.
  int         errors = 0;
  int         hits_seen = 0;
  int         held_seen = 0;
  int         bypass_seen = 0;
  int         pool             [ENTRIES];
  bit         exp_hit;
  bit         exp_valid = 1'b0;
  logic [2:0] exp_kind;
  int         exp_idx;
  int         exp_gen;

  task automatic fail(string msg);
    errors++;
    $error("[%0t] %s", $time, msg);
  endtask

  function automatic int pick_dent(int roll);
    if (roll < 30) return mshr_dent[DENT_W*$urandom_range(MSHRS-1, 0)+:DENT_W];
    if (roll < 55) return trk_dent[DENT_W*$urandom_range(TRACKERS-1, 0)+:DENT_W];
    if (roll < 75) return dlock_alloc_dent_s8;
    return $urandom_range(ENTRIES - 1, 0);
  endfunction

  task automatic randomize_inputs();
    bit redraw;
    int m;
    pool.shuffle();
    for (int i = 0; i < MSHRS; i++) begin
      mshr_dent[DENT_W*i+:DENT_W] = pool[i];
      mshr_dent_lock[i] = ($urandom_range(2, 0) != 0);
      mshr_evict_pending[i] = mshr_dent_lock[i] && ($urandom_range(1, 0) == 1);
      mshr_gen[2*i+:2] = $urandom_range(3, 0);
    end
    for (int t = 0; t < TRACKERS; t++) begin
      trk_dent[DENT_W*t+:DENT_W] = pool[MSHRS+t];
      trk_dent_lock[t] = ($urandom_range(1, 0) == 1);
      trk_gen[2*t+:2] = $urandom_range(3, 0);
    end

    // A new allocation takes a free MSHR, a redraw one with its pass pending.
    dlock_alloc_valid_s8 = ($urandom_range(2, 0) == 0);
    redraw = ($urandom_range(1, 0) == 1);
    m = $urandom_range(MSHRS - 1, 0);
    for (int k = 0; k < MSHRS; k++) begin
      if (redraw ? mshr_evict_pending[(m+k)%MSHRS] : !mshr_dent_lock[(m+k)%MSHRS]) begin
        m = (m + k) % MSHRS;
        break;
      end
    end
    dlock_alloc_idx_s8   = m;
    dlock_alloc_dent_s8  = pool[MSHRS+TRACKERS];
    dlock_alloc_new_s8   = !redraw;
    dlock_alloc_evict_s8 = redraw || ($urandom_range(1, 0) == 1);
    if (!(redraw ? mshr_evict_pending[m] : !mshr_dent_lock[m])) dlock_alloc_valid_s8 = 1'b0;

    for (int b = 0; b < BANKS; b++) begin
      dlock_fptr_s7[DENT_W*b+:DENT_W] = pick_dent($urandom_range(99, 0));
    end
    lk_hit_valid_s7 = ($urandom_range(3, 0) != 0);
    lk_hit_dent_s7  = pick_dent($urandom_range(99, 0));
  endtask

  // EXPECTED
  task automatic check_held();
    for (int b = 0; b < BANKS; b++) begin
      bit held = 1'b0;
      int fptr = dlock_fptr_s7[DENT_W*b+:DENT_W];
      if (dlock_alloc_valid_s8 && dlock_alloc_evict_s8 && dlock_alloc_dent_s8 == fptr) held = 1'b1;
      for (int i = 0; i < MSHRS; i++) begin
        if (mshr_evict_pending[i] && mshr_dent[DENT_W*i+:DENT_W] == fptr) held = 1'b1;
      end
      if (held) held_seen++;
      if (dent_held_s7[b] !== held)
        fail($sformatf("bank %0d entry %0d held %0b, expected %0b", b, fptr, dent_held_s7[b], held
             ));
    end
  endtask

  task automatic expect_hit();
    exp_hit  = 1'b0;
    exp_kind = HOLD_MSHR;
    exp_idx  = 0;
    exp_gen  = 0;
    if (dlock_alloc_valid_s8 && dlock_alloc_dent_s8 == lk_hit_dent_s7) begin
      exp_hit = 1'b1;
      exp_idx = dlock_alloc_idx_s8;
      exp_gen = (mshr_gen[2*dlock_alloc_idx_s8+:2] + dlock_alloc_new_s8) % 4;
      bypass_seen++;
    end
    for (int i = 0; i < MSHRS && !exp_hit; i++) begin
      if (mshr_dent_lock[i] && mshr_dent[DENT_W*i+:DENT_W] == lk_hit_dent_s7) begin
        exp_hit = 1'b1;
        exp_idx = i;
        exp_gen = mshr_gen[2*i+:2];
      end
    end
    for (int t = 0; t < TRACKERS && !exp_hit; t++) begin
      if (trk_dent_lock[t] && trk_dent[DENT_W*t+:DENT_W] == lk_hit_dent_s7) begin
        exp_hit  = 1'b1;
        exp_kind = HOLD_TRK_FREE;
        exp_idx  = t;
        exp_gen  = trk_gen[2*t+:2];
      end
    end
    exp_hit = exp_hit && lk_hit_valid_s7;
  endtask

  task automatic check_hit();
    if (dlock_hit_s8 !== exp_hit) begin
      fail($sformatf("hit holder %0b, expected %0b", dlock_hit_s8, exp_hit));
    end else if (exp_hit) begin
      hits_seen++;
      if (dlock_kind_s8 !== exp_kind || dlock_idx_s8 !== exp_idx || dlock_gen_s8 !== exp_gen)
        fail($sformatf(
             "holder kind %0d index %0d generation %0d, expected %0d %0d %0d",
             dlock_kind_s8,
             dlock_idx_s8,
             dlock_gen_s8,
             exp_kind,
             exp_idx,
             exp_gen
             ));
    end
  endtask

  // MAIN
  initial begin
    string test_name;
    for (int e = 0; e < ENTRIES; e++) pool[e] = e;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CYCLES && errors < 20; c++) begin
      @(negedge clk);
      if (exp_valid) check_hit();
      randomize_inputs();
      #1;
      check_held();
      expect_hit();
      exp_valid = 1'b1;
    end
    $display("held banks %0d, held hits %0d, hits on the S8 allocation %0d", held_seen, hits_seen,
             bypass_seen);
    if (held_seen == 0 || hits_seen == 0 || bypass_seen == 0) fail("a case was never reached");
    if (!$value$plusargs("name=%s", test_name)) test_name = "sctl_dlock";
    if (errors == 0) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
