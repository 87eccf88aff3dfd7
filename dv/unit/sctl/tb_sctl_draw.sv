// Data-entry draw testbench with a model of the holders and the S7 and S8 ops.
module tb_sctl_draw_harness #(
    parameter int    DENT_W = 8,
    parameter string TEST   = "held"
) ();

  localparam int ENTRIES = 1 << DENT_W;
  localparam int MSHRS = 64;
  localparam int WBTS = 64;
  localparam int TRACKERS = 24;
  localparam int READY = 4;
  localparam int WATCHDOG = 5000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic                       draw_run = 1'b0;
  logic [         DENT_W-1:0] draw_random;
  logic [          MSHRS-1:0] mshr_dent_lock = '0;
  logic [   MSHRS*DENT_W-1:0] mshr_dent = '0;
  logic [           WBTS-1:0] wbt_dent_lock = '0;
  logic [    WBTS*DENT_W-1:0] wbt_dent = '0;
  logic [       TRACKERS-1:0] trk_dent_lock = '0;
  logic [TRACKERS*DENT_W-1:0] trk_dent = '0;
  logic [                1:0] draw_hold_valid_s8 = '0;
  logic [       2*DENT_W-1:0] draw_hold_dent_s8 = '0;
  logic [       TRACKERS-1:0] draw_cap_valid_s8 = '0;
  logic [TRACKERS*DENT_W-1:0] draw_cap_dent_s8 = '0;
  logic                       draw_valid_s7;
  logic [         DENT_W-1:0] draw_dent_s7;
  logic                       draw_seq_s7;
  logic                       draw_take_s8 = 1'b0;
  logic [              127:0] prng_key;

  bslc_sctl_prng #(
      .BITS(DENT_W)
  ) u_prng (
      .clk      (clk),
      .rst_n    (rst_n),
      .prng_key (prng_key),
      .prng_run (draw_run),
      .prng_bits(draw_random)
  );

  bslc_sctl_draw #(
      .DENT_W  (DENT_W),
      .MSHRS   (MSHRS),
      .WBTS    (WBTS),
      .TRACKERS(TRACKERS),
      .READY   (READY)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .draw_run          (draw_run),
      .draw_random       (draw_random),
      .mshr_dent_lock    (mshr_dent_lock),
      .mshr_dent         (mshr_dent),
      .wbt_dent_lock     (wbt_dent_lock),
      .wbt_dent          (wbt_dent),
      .trk_dent_lock     (trk_dent_lock),
      .trk_dent          (trk_dent),
      .draw_hold_valid_s8(draw_hold_valid_s8),
      .draw_hold_dent_s8 (draw_hold_dent_s8),
      .draw_cap_valid_s8 (draw_cap_valid_s8),
      .draw_cap_dent_s8  (draw_cap_dent_s8),
      .draw_valid_s7     (draw_valid_s7),
      .draw_dent_s7      (draw_dent_s7),
      .draw_seq_s7       (draw_seq_s7),
      .draw_take_s8      (draw_take_s8)
  );

  // KNOBS
  int     draw_percent = 60;  // S7 ops that want an entry
  int     commit_percent = 80;  // of those, S8 ops that commit
  int     fallback_percent = 10;  // S7 ops that reuse an entry without a draw
  int     capture_percent = 2;
  int     mshr_hold_min = 5;
  int     mshr_hold_max = 120;
  int     wbt_hold_max = 40;
  int     trk_hold_max = 60;
  int     random_target = 0;  // random draws to commit after the sequential pass

  // HOLDER MODEL
  // The model owns the tables that drive the DUT. Each table entry has a
  // release cycle, and the writeback entries leave in the order they came.
  bit     mshr_busy                                                              [   MSHRS];
  int     mshr_entry                                                             [   MSHRS];
  longint mshr_until                                                             [   MSHRS];
  int     wbt_fifo                                                               [       $];
  longint wbt_until                                                              [       $];
  bit     trk_busy                                                               [TRACKERS];
  int     trk_entry                                                              [TRACKERS];
  longint trk_until                                                              [TRACKERS];

  // S8 OP OF THE CURRENT CYCLE, AS DECIDED AT S7 ONE CYCLE EARLIER
  typedef enum int {
    OP_NONE,
    OP_DRAW,
    OP_FALLBACK,
    OP_CAPTURE
  } op_kind_t;
  op_kind_t s8_kind = OP_NONE;
  bit s8_commit = 1'b0;
  int s8_entry = 0;
  bit s8_seq = 1'b0;
  bit s8_no_mshr = 1'b0;  // a full-line write on a sequential entry takes no MSHR
  int s8_cap[$];
  op_kind_t s7_kind = OP_NONE;  // the S7 op of the last cycle, at S8 in this one
  bit s7_commit = 1'b0;
  int s7_entry = 0;
  bit s7_seq = 1'b0;
  bit s7_no_mshr = 1'b0;
  int s7_cap[$];

  // RESULTS
  int errors = 0;
  int seq_commits[ENTRIES];
  int seq_offered[ENTRIES];
  bit seq_returned[ENTRIES];  // offered to an op that did not commit
  int seq_gap = 0;  // lowest entry neither committed nor returned

  int rand_commits[ENTRIES];
  int seq_total = 0;
  int rand_total = 0;
  int offers = 0;
  int none_ready = 0;
  int kills_tried = 0;
  int seq_seen = 0;
  bit random_seen = 1'b0;
  longint last_take = 0;
  int recent[$];  // entries offered lately, likely still in a slot

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  function automatic bit held(int entry);
    for (int m = 0; m < MSHRS; m++) if (mshr_busy[m] && mshr_entry[m] == entry) return 1'b1;
    foreach (wbt_fifo[k]) if (wbt_fifo[k] == entry) return 1'b1;
    for (int t = 0; t < TRACKERS; t++) if (trk_busy[t] && trk_entry[t] == entry) return 1'b1;
    return 1'b0;
  endfunction

  // Entries that the S8 op of this cycle makes held.
  function automatic bit held_by_s8(int entry);
    if (!s8_commit) return 1'b0;
    if ((s8_kind == OP_FALLBACK || (s8_kind == OP_DRAW && !s8_no_mshr)) && s8_entry == entry)
      return 1'b1;
    if (s8_kind == OP_CAPTURE) foreach (s8_cap[k]) if (s8_cap[k] == entry) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int free_mshr();
    for (int m = 0; m < MSHRS; m++) if (!mshr_busy[m]) return m;
    return -1;
  endfunction

  function automatic int count_free_mshrs();
    int n = 0;
    for (int m = 0; m < MSHRS; m++) if (!mshr_busy[m]) n++;
    return n;
  endfunction

  // A victim's or a captured line's data entry: handed out before, owned by
  // a tag, held by nobody and not taken by the S8 op. Recently offered entries
  // come first, so that the reuse meets an entry that waits in a slot.
  function automatic bit reusable(int entry);
    return (seq_commits[entry] > 0 || rand_commits[entry] > 0) && !held(entry) &&
        !held_by_s8(entry);
  endfunction

  function automatic int pick_unheld();
    int entry;
    if (recent.size() > 0 && $urandom_range(1, 0) == 1) begin
      entry = recent[$urandom_range(recent.size()-1, 0)];
      if (reusable(entry)) return entry;
    end
    for (int tries = 0; tries < 64; tries++) begin
      entry = $urandom_range(ENTRIES - 1, 0);
      if (reusable(entry)) return entry;
    end
    return -1;
  endfunction

  // TABLE UPDATE BY THE S8 OP OF THE LAST CYCLE
  task automatic apply_s8_and_releases();
    int m;
    if (s8_commit) begin
      case (s8_kind)
        OP_DRAW: begin
          m = free_mshr();
          if (!s8_no_mshr && m < 0) fail("model has no MSHR for a committed draw");
          else if (!s8_no_mshr) begin
            mshr_busy[m]  = 1'b1;
            mshr_entry[m] = s8_entry;
            mshr_until[m] = cycle + $urandom_range(mshr_hold_max, mshr_hold_min);
          end
        end
        OP_FALLBACK: begin
          m = free_mshr();
          if (m >= 0) begin
            mshr_busy[m]  = 1'b1;
            mshr_entry[m] = s8_entry;
            mshr_until[m] = cycle + $urandom_range(mshr_hold_max, mshr_hold_min);
          end
          if (wbt_fifo.size() < WBTS) begin
            wbt_fifo.push_back(s8_entry);
            wbt_until.push_back(cycle + $urandom_range(wbt_hold_max, 1));
          end
        end
        OP_CAPTURE: begin
          foreach (s8_cap[k]) begin
            trk_busy[k]  = 1'b1;
            trk_entry[k] = s8_cap[k];
            trk_until[k] = cycle + $urandom_range(trk_hold_max, 2);
          end
        end
        default: ;
      endcase
    end

    for (int i = 0; i < MSHRS; i++) if (mshr_busy[i] && cycle >= mshr_until[i]) mshr_busy[i] = 1'b0;
    while (wbt_fifo.size() > 0 && cycle >= wbt_until[0]) begin
      void'(wbt_fifo.pop_front());
      void'(wbt_until.pop_front());
    end
    for (int t = 0; t < TRACKERS; t++) if (trk_busy[t] && cycle >= trk_until[t]) trk_busy[t] = 1'b0;
  endtask

  task automatic drive_tables();
    mshr_dent_lock = '0;
    wbt_dent_lock  = '0;
    trk_dent_lock  = '0;
    for (int m = 0; m < MSHRS; m++) begin
      mshr_dent_lock[m] = mshr_busy[m];
      mshr_dent[DENT_W*m+:DENT_W] = mshr_entry[m];
    end
    foreach (wbt_fifo[k]) begin
      wbt_dent_lock[k] = 1'b1;
      wbt_dent[DENT_W*k+:DENT_W] = wbt_fifo[k];
    end
    for (int t = 0; t < TRACKERS; t++) begin
      trk_dent_lock[t] = trk_busy[t];
      trk_dent[DENT_W*t+:DENT_W] = trk_entry[t];
    end
  endtask

  task automatic drive_s8();
    draw_take_s8       = (s8_kind == OP_DRAW) && s8_commit;
    draw_hold_valid_s8 = '0;
    draw_cap_valid_s8  = '0;
    if (s8_commit && (s8_kind == OP_FALLBACK || (s8_kind == OP_DRAW && !s8_no_mshr))) begin
      draw_hold_valid_s8[0]        = 1'b1;
      draw_hold_dent_s8[0+:DENT_W] = s8_entry;
    end
    if (s8_commit && s8_kind == OP_FALLBACK) begin
      draw_hold_valid_s8[1]             = 1'b1;
      draw_hold_dent_s8[DENT_W+:DENT_W] = s8_entry;
    end
    if (s8_commit && s8_kind == OP_CAPTURE) begin
      foreach (s8_cap[k]) begin
        draw_cap_valid_s8[k] = 1'b1;
        draw_cap_dent_s8[DENT_W*k+:DENT_W] = s8_cap[k];
      end
    end
  endtask

  // CHECK OF THE OFFER
  task automatic check_offer();
    if (!draw_valid_s7) return;
    offers++;
    if (held(draw_dent_s7))
      fail($sformatf("entry %0d offered while a holder has it", draw_dent_s7));
    if (held_by_s8(draw_dent_s7))
      fail($sformatf("entry %0d offered while the S8 op takes it", draw_dent_s7));
    if (s8_kind == OP_DRAW && s8_commit && s8_entry == draw_dent_s7)
      fail($sformatf("entry %0d offered to two ops at once", draw_dent_s7));
    if (draw_seq_s7) begin
      if (seq_commits[draw_dent_s7] != 0)
        fail($sformatf("sequential entry %0d offered after its commit", draw_dent_s7));
      if (seq_offered[draw_dent_s7] == 0) seq_seen++;
      seq_offered[draw_dent_s7]++;
    end else if (!random_seen) begin
      random_seen = 1'b1;
      if (seq_seen != ENTRIES)
        fail($sformatf("random draw after only %0d sequential entries", seq_seen));
    end
    recent.push_back(draw_dent_s7);
    if (recent.size() > 8) void'(recent.pop_front());
  endtask

  // S7 OP OF THIS CYCLE
  task automatic decide_s7();
    int roll = $urandom_range(99, 0);
    op_kind_t kind = OP_NONE;
    bit commit = 1'b0;
    int entry = 0;
    bit seq = 1'b0;
    bit no_mshr = 1'b0;
    int cap[$];

    // Free MSHRs are counted with the one the S8 op may take.
    if (roll < draw_percent && count_free_mshrs() > 1) begin
      if (draw_valid_s7) begin
        kind   = OP_DRAW;
        entry  = draw_dent_s7;
        seq    = draw_seq_s7;
        no_mshr = draw_seq_s7 && ($urandom_range(3, 0) == 0);
        commit = ($urandom_range(99, 0) < commit_percent);
      end else begin
        none_ready++;
      end
    end else if (roll < draw_percent + fallback_percent && count_free_mshrs() > 1) begin
      entry = pick_unheld();
      if (entry >= 0) begin
        kind   = OP_FALLBACK;
        commit = 1'b1;
        kills_tried++;
      end
    end else if (roll < draw_percent + fallback_percent + capture_percent) begin
      bit trackers_free = 1'b1;
      for (int t = 0; t < TRACKERS; t++) if (trk_busy[t]) trackers_free = 1'b0;
      if (trackers_free) begin
        for (int t = 0; t < TRACKERS; t++) begin
          int e = pick_unheld();
          bit dup = 1'b0;
          foreach (cap[k]) if (cap[k] == e) dup = 1'b1;
          if (e < 0 || dup || $urandom_range(3, 0) == 0) break;
          cap.push_back(e);
        end
        if (cap.size() > 0) begin
          kind   = OP_CAPTURE;
          commit = 1'b1;
        end
      end
    end

    // Results are counted when the op commits, one cycle later. Sequential
    // entries commit in pointer order, except that an entry whose op did not
    // commit may come after the ones behind it.
    if (s8_kind == OP_DRAW && !s8_commit && s8_seq) seq_returned[s8_entry] = 1'b1;
    if (s8_kind == OP_DRAW && s8_commit) begin
      last_take = cycle;
      if (s8_seq) begin
        while (seq_gap < ENTRIES && (seq_commits[seq_gap] != 0 || seq_returned[seq_gap])) seq_gap++;
        if (s8_entry > seq_gap)
          fail($sformatf("sequential entry %0d committed before entry %0d", s8_entry, seq_gap));
        seq_commits[s8_entry]++;
        seq_total++;
      end else begin
        rand_commits[s8_entry]++;
        rand_total++;
      end
    end

    s7_kind   = kind;
    s7_commit = commit;
    s7_entry  = entry;
    s7_seq    = seq;
    s7_no_mshr = no_mshr;
    s7_cap    = cap;
  endtask

  task automatic advance();
    s8_kind   = s7_kind;
    s8_commit = s7_commit;
    s8_entry  = s7_entry;
    s8_seq    = s7_seq;
    s8_no_mshr = s7_no_mshr;
    s8_cap    = s7_cap;
  endtask

  // SPREAD
  // The counts of the committed random draws must pass a chi-square test
  // against a uniform spread, with a limit of the mean plus five standard
  // deviations of the statistic (1,249 for 1,024 entries), and every entry must
  // be drawn at least once. Held entries are skipped, which the short holds of
  // this test spread evenly.
  task automatic check_spread();
    real expected = real'(rand_total) / ENTRIES;
    real chi = 0.0;
    real dof = ENTRIES - 1;
    real limit = dof + 5.0 * $sqrt(2.0 * dof);
    int  low = rand_total;
    int  high = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      chi += (rand_commits[e] - expected) * (rand_commits[e] - expected) / expected;
      if (rand_commits[e] < low) low = rand_commits[e];
      if (rand_commits[e] > high) high = rand_commits[e];
    end
    $display("random draws %0d over %0d entries: chi-square %0.1f (limit %0.1f), min %0d max %0d",
             rand_total, ENTRIES, chi, limit, low, high);
    if (chi > limit) fail($sformatf("chi-square %0.1f above %0.1f", chi, limit));
    if (low == 0) fail("an entry was never drawn");
  endtask

  // MAIN
  initial begin
    string test_name;
    prng_key = {$urandom, $urandom, $urandom, $urandom};
    case (TEST)
      "seq": begin
        commit_percent = 50;
        fallback_percent = 5;
        random_target = 2000;
      end
      "held": begin
        draw_percent = 70;
        fallback_percent = 20;
        capture_percent = 5;
        mshr_hold_min = 20;
        mshr_hold_max = 400;
        wbt_hold_max = 120;
        trk_hold_max = 200;
        random_target = 20000;
      end
      "spread": begin
        draw_percent = 70;
        commit_percent = 90;
        fallback_percent = 2;
        capture_percent = 1;
        mshr_hold_max = 60;
        random_target = 64 * ENTRIES;
      end
      default: fail($sformatf("unknown test %s", TEST));
    endcase

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    draw_run = 1'b1;

    while (rand_total < random_target && errors < 20) begin
      @(negedge clk);
      apply_s8_and_releases();
      advance();
      drive_tables();
      drive_s8();
      #1;
      check_offer();
      decide_s7();
      if (cycle - last_take > WATCHDOG) begin
        fail($sformatf("no draw committed for %0d cycles", WATCHDOG));
        break;
      end
    end

    // SEQUENTIAL PASS
    if (seq_total != ENTRIES)
      fail($sformatf("%0d sequential commits for %0d entries", seq_total, ENTRIES));
    for (int e = 0; e < ENTRIES; e++) begin
      if (seq_commits[e] != 1)
        fail($sformatf("entry %0d had %0d sequential commits", e, seq_commits[e]));
    end
    $display("offers %0d, no entry ready %0d, reuses of offered entries %0d", offers, none_ready,
             kills_tried);
    if (TEST == "spread") check_spread();
    if (!$value$plusargs("name=%s", test_name)) test_name = {"sctl_draw_", TEST};
    if (errors == 0) $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule

module tb_sctl_draw_seq;
  tb_sctl_draw_harness #(
      .DENT_W(9),
      .TEST  ("seq")
  ) u_harness ();
endmodule

module tb_sctl_draw_held;
  tb_sctl_draw_harness #(
      .DENT_W(7),
      .TEST  ("held")
  ) u_harness ();
endmodule

module tb_sctl_draw_full;
  tb_sctl_draw_harness #(
      .DENT_W(14),
      .TEST  ("seq")
  ) u_harness ();
endmodule

module tb_sctl_draw_spread;
  tb_sctl_draw_harness #(
      .DENT_W(10),
      .TEST  ("spread")
  ) u_harness ();
endmodule
