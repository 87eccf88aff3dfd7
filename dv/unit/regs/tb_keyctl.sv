module tb_keyctl;

  localparam int NS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  // DUT SIGNALS
  logic key_valid;
  logic [127:0] key_data;
  wire key_ready;
  logic cfg_rekey_en;
  logic [NS-1:0] sl_init_done;
  logic [NS-1:0] sl_reloc_done;
  wire kc_key_valid;
  wire kc_key_slot;
  wire [127:0] kc_key;
  wire kc_epoch;
  wire kc_trans_active;
  wire [31:0] kc_epoch_count;
  wire kc_epoch_done;
  wire blk_init_done;

  bslc_keyctl u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .key_valid      (key_valid),
      .key_data       (key_data),
      .key_ready      (key_ready),
      .cfg_rekey_en   (cfg_rekey_en),
      .sl_init_done   (sl_init_done),
      .sl_reloc_done  (sl_reloc_done),
      .kc_key_valid   (kc_key_valid),
      .kc_key_slot    (kc_key_slot),
      .kc_key         (kc_key),
      .kc_epoch       (kc_epoch),
      .kc_trans_active(kc_trans_active),
      .kc_epoch_count (kc_epoch_count),
      .kc_epoch_done  (kc_epoch_done),
      .blk_init_done  (blk_init_done)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // SLICE MODELS
  // Each slice clears its tags for init_cycles[s] after reset, and reports
  // done from a flop reloc_cycles[s] cycles into a transition. A held slice
  // never reports done until it is released. With trans_late set the slices
  // see the transition flag a cycle late, as the slice control does.
  bit trans_late;
  logic trans_late_q;
  wire slice_trans = trans_late ? trans_late_q : kc_trans_active;
  int init_cycles[NS];
  int reloc_cycles[NS];
  bit reloc_hold[NS];
  int init_count[NS];
  int reloc_count[NS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trans_late_q  <= 1'b0;
      sl_init_done  <= '0;
      sl_reloc_done <= '0;
      for (int s = 0; s < NS; s++) begin
        init_count[s]  <= 0;
        reloc_count[s] <= 0;
      end
    end else begin
      trans_late_q <= kc_trans_active;
      for (int s = 0; s < NS; s++) begin
        if (init_count[s] < init_cycles[s]) init_count[s] <= init_count[s] + 1;
        sl_init_done[s] <= init_count[s] >= init_cycles[s];
        reloc_count[s] <= slice_trans ? reloc_count[s] + 1 : 0;
        sl_reloc_done[s] <= slice_trans && !reloc_hold[s] && reloc_count[s] >= reloc_cycles[s];
      end
    end
  end

  // REFERENCE MODEL
  // The model follows the key port and transition rules of the interface
  // specification and is compared with the outputs in every cycle.
  bit m_first_taken;
  bit m_epoch;
  bit m_trans;
  bit m_pending;  // a rekey load is in flight
  int unsigned m_count;
  bit m_load;
  bit m_slot;
  logic [127:0] m_key;
  bit m_ready_next;
  bit m_after_reset;
  int loads;
  int ends;
  int end_cycle;
  int ends_at_reset;

  function automatic void fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_first_taken <= 1'b0;
      m_epoch <= 1'b0;
      m_trans <= 1'b0;
      m_pending <= 1'b0;
      m_count <= 0;
      m_load <= 1'b0;
      m_slot <= 1'b0;
      m_ready_next <= 1'b0;
      m_after_reset <= 1'b1;
    end else begin
      bit take;
      bit finish;
      take = key_valid && key_ready;
      finish = m_trans && (&sl_reloc_done);

      // outputs of this cycle
      if (key_ready !== (m_after_reset ? 1'b0 : m_ready_next))
        fail($sformatf("key_ready %b, expected %b", key_ready, m_ready_next));
      if (kc_key_valid !== m_load) fail($sformatf("kc_key_valid %b, expected %b", kc_key_valid, m_load));
      if (m_load && (kc_key_slot !== m_slot || kc_key !== m_key))
        fail($sformatf("key loaded into slot %b, expected %b, or with the wrong value", kc_key_slot,
                       m_slot));
      if (kc_trans_active !== m_trans)
        fail($sformatf("kc_trans_active %b, expected %b", kc_trans_active, m_trans));
      if (kc_epoch !== m_epoch) fail($sformatf("kc_epoch %b, expected %b", kc_epoch, m_epoch));
      if (kc_epoch_count !== m_count)
        fail($sformatf("kc_epoch_count %0d, expected %0d", kc_epoch_count, m_count));
      if (kc_epoch_done !== finish) fail($sformatf("kc_epoch_done %b, expected %b", kc_epoch_done, finish));
      if (blk_init_done && !(m_first_taken && (&sl_init_done)))
        fail("blk_init_done before the first key and every slice");

      // state of the next cycle
      m_after_reset <= 1'b0;
      m_load <= take;
      if (take) begin
        m_key  <= key_data;
        m_slot <= m_first_taken ? !m_epoch : 1'b0;
        loads  <= loads + 1;
      end
      m_first_taken <= m_first_taken || take;
      m_pending <= take && m_first_taken;
      if (m_pending) m_trans <= 1'b1;
      if (finish) begin
        m_trans <= 1'b0;
        m_epoch <= !m_epoch;
        m_count <= m_count + 1;
        ends <= ends + 1;
        end_cycle <= cycle;
      end
      if (!m_first_taken) m_ready_next <= !take;
      else
        m_ready_next <= blk_init_done && cfg_rekey_en && !m_trans && !take && !m_load &&
            !m_pending;
    end
  end

  // ENTROPY SOURCE
  // Holds a key until it is taken, as the protocol requires.
  task automatic offer_key(input int delay = 0);
    repeat (delay) @(posedge clk);
    key_valid <= 1'b1;
    key_data  <= {$urandom, $urandom, $urandom, $urandom};
    do @(posedge clk); while (!key_ready);
    key_valid <= 1'b0;
    key_data  <= 'x;
  endtask

  // Keys back to back, VALID held high from one to the next. One call holds
  // them all, because Verilator does not keep the order of two nonblocking
  // writes of one variable in one time step across two calls of offer_key.
  task automatic offer_keys(input int count);
    key_valid <= 1'b1;
    for (int k = 0; k < count; k++) begin
      key_data <= {$urandom, $urandom, $urandom, $urandom};
      do @(posedge clk); while (!key_ready);
    end
    key_valid <= 1'b0;
    key_data  <= 'x;
  endtask

  task automatic wait_init(input int limit = 2000);
    int n;
    n = 0;
    while (!blk_init_done && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!blk_init_done) fail("initialization never ended");
  endtask

  // A key taken just before the call starts its transition two cycles later.
  task automatic wait_trans_end(input int limit = 5000);
    int n;
    n = 0;
    repeat (3) @(posedge clk);
    while (kc_trans_active && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (kc_trans_active) fail("transition never ended");
  endtask

  task automatic do_reset(input int init_max = 40);
    rst_n <= 1'b0;
    key_valid <= 1'b0;
    for (int s = 0; s < NS; s++) begin
      init_cycles[s] = $urandom_range(init_max);
      reloc_cycles[s] = $urandom_range(30);
      reloc_hold[s] = 1'b0;
    end
    repeat (3) @(posedge clk);
    ends_at_reset = ends;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // TESTS
  task automatic test_first_key();
    int start;
    cfg_rekey_en <= 1'b0;
    do_reset(60);
    // the port is open from the first cycle out of reset
    @(negedge clk);
    if (key_ready !== 1'b1) fail("key_ready low after reset release");
    repeat (20) @(posedge clk);
    if (blk_init_done) fail("initialization ended without a key");
    start = loads;
    offer_key(5);
    wait_init();
    repeat (50) @(posedge clk);
    if (loads != start + 1) fail("first key not loaded once");
    if (kc_trans_active || kc_epoch !== 1'b0 || kc_epoch_count !== 0)
      fail("the first key started a transition");
    if (key_ready) fail("key_ready high with REKEY_EN clear");

    // a key offered with rekeying off is never taken
    key_valid <= 1'b1;
    key_data  <= {4{32'hA5A5_5A5A}};
    repeat (100) @(posedge clk);
    if (loads != start + 1) fail("a key was taken with REKEY_EN clear");
    cfg_rekey_en <= 1'b1;
    do @(posedge clk); while (!key_ready);
    key_valid <= 1'b0;
    wait_trans_end();
    if (kc_epoch !== 1'b1 || kc_epoch_count !== 1) fail("one transition did not flip the epoch");
  endtask

  // Transitions whose slices finish in every order, with the last one alone.
  task automatic test_transitions();
    int first_ends;
    first_ends = ends;
    cfg_rekey_en <= 1'b1;
    for (int n = 0; n < 12; n++) begin
      for (int s = 0; s < NS; s++) reloc_cycles[s] = (n % 4 == 0) ? 0 : $urandom_range(60);
      offer_key($urandom_range(3));
      wait_trans_end();
    end
    if (ends != first_ends + 12) fail($sformatf("%0d transitions ended, expected 12", ends - first_ends));

    // a held slice keeps the transition open for as long as it is held
    for (int s = 0; s < NS; s++) begin
      for (int t = 0; t < NS; t++) begin
        reloc_hold[t]   = (t == s);
        reloc_cycles[t] = $urandom_range(20);
      end
      offer_key();
      repeat (200) @(posedge clk);
      if (!kc_trans_active) fail($sformatf("transition ended without slice %0d", s));
      reloc_hold[s] = 1'b0;
      wait_trans_end();
    end

    // back-to-back keys: the source offers the next one at once
    fork
      offer_keys(6);
      begin
        for (int n = 0; n < 6; n++) begin
          @(posedge clk iff kc_trans_active);
          for (int s = 0; s < NS; s++) reloc_cycles[s] = $urandom_range(8);
          wait_trans_end();
        end
      end
    join
    if (kc_epoch_count !== 32'(ends - ends_at_reset))
      fail($sformatf("EPOCH_COUNT %0d after %0d transitions", kc_epoch_count, ends - ends_at_reset));
  endtask

  // The count wraps at 32 bits, from a value placed near the top.
  task automatic test_count_wrap();
    cfg_rekey_en <= 1'b1;
    // the backdoor write is not a transition end, so its check is off meanwhile
    $assertoff(0, u_dut.u_keyctl_chk.a_epoch_only_at_end);
    @(negedge clk);
    u_dut.kc_epoch_count_q = 32'hFFFF_FFFF;
    m_count = 32'hFFFF_FFFF;
    repeat (2) @(posedge clk);
    $asserton(0, u_dut.u_keyctl_chk.a_epoch_only_at_end);
    for (int s = 0; s < NS; s++) reloc_cycles[s] = $urandom_range(10);
    offer_key();
    wait_trans_end();
    if (kc_epoch_count !== 32'd0) fail($sformatf("EPOCH_COUNT %h after the wrap", kc_epoch_count));
    ends_at_reset = ends;
  endtask

  // REKEY_EN cleared during a transition lets it finish and refuses the next key.
  task automatic test_rekey_off_mid();
    int start;
    cfg_rekey_en <= 1'b1;
    for (int s = 0; s < NS; s++) reloc_cycles[s] = 80 + $urandom_range(40);
    offer_key();
    @(posedge clk iff kc_trans_active);
    repeat (10) @(posedge clk);
    cfg_rekey_en <= 1'b0;
    start = ends;
    wait_trans_end();
    if (ends != start + 1) fail("transition did not finish after REKEY_EN was cleared");
    repeat (40) @(posedge clk);
    if (key_ready) fail("key_ready after a transition with REKEY_EN clear");
    cfg_rekey_en <= 1'b1;
    repeat (3) @(posedge clk);
    if (!key_ready) fail("key_ready low once REKEY_EN is set again");
    // toggling REKEY_EN while idle follows it a cycle later
    for (int n = 0; n < 20; n++) begin
      cfg_rekey_en <= $urandom_range(1);
      @(posedge clk);
    end
    cfg_rekey_en <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  // Reset during a transition returns to initialization and slot A.
  task automatic test_reset_mid();
    cfg_rekey_en <= 1'b1;
    for (int s = 0; s < NS; s++) reloc_cycles[s] = 200;
    offer_key();
    @(posedge clk iff kc_trans_active);
    repeat ($urandom_range(50)) @(posedge clk);
    do_reset();
    if (kc_trans_active || kc_epoch !== 1'b0 || kc_epoch_count !== 0 || blk_init_done)
      fail("state kept through reset");
    offer_key(3);
    wait_init();
    repeat (20) @(posedge clk);
    if (kc_trans_active || kc_epoch !== 1'b0) fail("first key after reset started a transition");
    // and the block rekeys again from there
    offer_key();
    wait_trans_end();
    if (kc_epoch !== 1'b1 || kc_epoch_count !== 1) fail("rekey after reset");
  endtask

  // Random key offers, REKEY_EN changes and slice timing, checked by the model.
  task automatic test_random();
    for (int n = 0; n < 3000; n++) begin
      @(posedge clk);
      if (!key_valid && $urandom_range(5) == 0) begin
        key_valid <= 1'b1;
        key_data  <= {$urandom, $urandom, $urandom, $urandom};
      end else if (key_valid && key_ready) begin
        key_valid <= 1'b0;
      end
      if ($urandom_range(40) == 0) cfg_rekey_en <= !cfg_rekey_en;
      if (!kc_trans_active)
        for (int s = 0; s < NS; s++) reloc_cycles[s] = $urandom_range(25);
    end
    key_valid <= 1'b0;
    cfg_rekey_en <= 1'b1;
    wait_trans_end();
  endtask

  // MAIN SEQUENCE
  initial begin
    key_valid = 1'b0;
    key_data = '0;
    cfg_rekey_en = 1'b0;
    loads = 0;
    ends = 0;
    ends_at_reset = 0;
    trans_late = 1'b0;
    end_cycle = 0;
    for (int s = 0; s < NS; s++) begin
      init_cycles[s]  = 10;
      reloc_cycles[s] = 10;
      reloc_hold[s]   = 1'b0;
    end
  end

  initial begin
    repeat (2) @(posedge clk);
    test_first_key();
    test_transitions();
    test_rekey_off_mid();
    test_count_wrap();
    test_reset_mid();
    test_random();
    trans_late = 1'b1;
    test_transitions();
    test_random();
    $display("%0d keys loaded, %0d transitions", loads, ends);
    if (ends < 30) fail("too few transitions ran");
    if (u_dut.u_keyctl_chk.fails != 0) fail("keyctl checker failed");
    if (errors == 0) $display("TEST PASSED tb_keyctl");
    else $fatal(1, "TEST FAILED tb_keyctl with %0d errors", errors);
    $finish;
  end

  initial begin
    #5_000_000;
    $fatal(1, "tb_keyctl watchdog");
  end

endmodule
