// REKEY HELPERS
localparam bit [11:0] RK_RELOC_PERIOD = 12'h010;
localparam bit [11:0] RK_RELOC_PTR = 12'h014;
localparam bit [11:0] RK_EPOCH_COUNT = 12'h018;
localparam int RK_IRQ_EPOCH_DONE = 6;
localparam int RK_STATUS_INIT_DONE = 0;
localparam int RK_STATUS_EPOCH = 1;
localparam int RK_STATUS_TRANSITION = 2;
localparam int RK_STATUS_KEY_READY = 4;

la_t rk_hot [SLICES][$];     // lines each slice is read through to make accesses
int rk_hot_next [SLICES];
int rk_port;

task automatic rk_setup(int period, bit endless = 0);
  apb_wr(REG_CTRL, 32'h1);
  apb_wr(RK_RELOC_PERIOD, 32'(period));
  u_key.endless = endless;
  u_key.hold = endless;
  u_key.delay_cycles = 0;
  for (int m = 0; m < SLICES; m++) begin
    rk_hot[m].delete();
    for (int i = 0; i < 8; i++) rk_hot[m].push_back(rand_la(m));
  end
endtask

function automatic int rk_next_port();
  rk_port = (rk_port + 1) % PORTS;
  return rk_port;
endfunction

// one-beat reads of the hot lines of a slice, one access each
task automatic rk_access(int slice, int count);
  for (int i = 0; i < count; i++) begin
    la_t la;
    la = rk_hot[slice][rk_hot_next[slice]];
    rk_hot_next[slice] = (rk_hot_next[slice] + 1) % rk_hot[slice].size();
    void'(rd(rk_next_port(), 8'(i % 4), pa_of(la) + 32 * (i % 2), 0));
    if (i % 4 == 3) @(posedge clk);
  end
endtask

// hot lines of a slice that share no row in any bank, so that back-to-back
// accesses to them never wait for each other's tag writes
task automatic rk_disjoint_hot(int slice, int count);
  bit used [int];
  rk_hot[slice].delete();
  rk_hot_next[slice] = 0;
  while (rk_hot[slice].size() < count) begin
    la_t la;
    bit ok;
    la = rand_la(slice);
    ok = 1;
    for (int b = 0; b < loop_banks; b++)
      if (used.exists(b * ROWS + lookup_row(tag_of(la), b, 0, ROWS))) ok = 0;
    if (!ok) continue;
    for (int b = 0; b < loop_banks; b++) used[b * ROWS + lookup_row(tag_of(la), b, 0, ROWS)] = 1;
    rk_hot[slice].push_back(la);
  end
endtask

// one-beat reads of the hot lines of a slice under many IDs
task automatic rk_access_fast(int slice, int count);
  for (int i = 0; i < count; i++) begin
    void'(rd(rk_next_port(), 8'(i % 16), pa_of(rk_hot[slice][rk_hot_next[slice]]), 0));
    rk_hot_next[slice] = (rk_hot_next[slice] + 1) % rk_hot[slice].size();
    if (i % 4 == 3) @(posedge clk);
  end
endtask

// non-allocating read misses of fresh lines: accesses that leave the tags alone
task automatic rk_pace(int slice, int count);
  for (int i = 0; i < count; i++) begin
    la_t la;
    la = rand_la(slice);
    no_alloc[la] = 1;
    void'(rd(rk_next_port(), 8'h30 + 8'(i % 4), pa_of(la), 1, 5, INCR, CACHE_WALLOC));
  end
endtask

// accesses a slice still needs before it owes the target row count
function automatic int rk_need(int slice, int target);
  longint done;
  longint want;
  done = longint'(slice_access[slice] - access_base[slice]);
  want = longint'(target - rows_base[slice]) * longint'(period_base[slice]);
  return want > done ? int'(want - done) : 0;
endfunction

// make every slice in the mask owe the target rows, then wait for a quiet point
task automatic rk_advance(int mask, int target, bit pace = 0);
  int done;
  wait_reloc_quiet();
  done = epochs_done;
  for (int m = 0; m < SLICES; m++) begin
    if (!mask[m]) continue;
    if (pace) rk_pace(m, rk_need(m, target));
    else rk_access(m, rk_need(m, target));
  end
  wait_reloc_quiet();
  for (int m = 0; m < SLICES; m++)
    if (mask[m] && in_transition && epochs_done == done &&
        reloc_ptr[m] != (target < ROWS ? target : ROWS))
      fail($sformatf("slice %0d at pointer %0d after the accesses for row %0d", m, reloc_ptr[m],
                     target));
endtask

// offer a key and wait until its transition runs
task automatic rk_start(bit [127:0] key, int limit = 200);
  int start;
  int taken;
  taken = keys_taken.size();
  u_key.offer.push_back(key);
  start = int'(cycle);
  while (!in_transition || keys_taken.size() == taken) begin
    @(posedge clk);
    if (int'(cycle) - start > limit) begin
      fail($sformatf("no transition within %0d cycles of offering a key", limit));
      return;
    end
  end
endtask

// drive every slice to the last row and wait for the end of the transition
task automatic rk_finish(bit pace = 0, int limit = 20000);
  int done;
  int start;
  done = epochs_done;
  rk_advance(4'hF, ROWS, pace);
  start = int'(cycle);
  while (epochs_done == done) begin
    @(posedge clk);
    if (int'(cycle) - start > limit) begin
      fail($sformatf("the transition did not end within %0d cycles of the last row", limit));
      return;
    end
  end
endtask

// STATUS, RELOC_PTR and EPOCH_COUNT against the model at a quiet point
task automatic rk_check_regs(string what);
  bit [31:0] status;
  bit [31:0] ptr;
  bit [31:0] count;
  int low;
  wait_reloc_quiet();
  apb_rd(REG_STATUS, status);
  apb_rd(RK_RELOC_PTR, ptr);
  apb_rd(RK_EPOCH_COUNT, count);
  low = ROWS;
  foreach (reloc_ptr[m]) if (reloc_ptr[m] < low) low = reloc_ptr[m];
  if (!in_transition) low = 0;
  if (!status[RK_STATUS_INIT_DONE] || status[RK_STATUS_EPOCH] != cur_slot ||
      status[RK_STATUS_TRANSITION] != in_transition ||
      status[RK_STATUS_KEY_READY] != (rekey_en && !in_transition))
    fail($sformatf("%s: STATUS %08x, expected init done, epoch %0d, transition %0d, key ready %0d",
                   what, status, cur_slot, in_transition, rekey_en && !in_transition));
  if (ptr != 32'(low)) fail($sformatf("%s: RELOC_PTR %0d, expected %0d", what, ptr, low));
  if (count != 32'(epochs_done))
    fail($sformatf("%s: EPOCH_COUNT %0d, expected %0d", what, count, epochs_done));
endtask

// no readable register holds a word of a key taken, nor a 16-bit half of one
task automatic rk_key_sweep(string what);
  for (int a = 0; a < 4096; a += 4) begin
    bit [31:0] v;
    bit err;
    u_apb.read(12'(a), v, err);
    if (err) continue;
    foreach (keys_taken[k]) begin
      for (int j = 0; j < 4; j++)
        if (v == keys_taken[k][32*j+:32] && v != 0)
          fail($sformatf("%s: register %03x returns word %0d of key %0d", what, a, j, k));
      // halves with the top bit set cannot be counts or identifiers of this block
      for (int j = 0; j < 8; j++) begin
        bit [15:0] h;
        h = keys_taken[k][16*j+:16];
        if (h[15] && (v[15:0] == h || v[31:16] == h))
          fail($sformatf("%s: register %03x (%08x) holds bits %0d to %0d of key %0d", what, a, v,
                         16 * j + 15, 16 * j, k));
      end
    end
  end
endtask

// resident valid entries of one row of a slice in the current epoch, from the last snapshot
typedef struct {
  la_t la;
  int bank;
  bit dirty;
} rk_entry_t;

function automatic void rk_row_lines(int slice, int row, output rk_entry_t lines[$]);
  lines.delete();
  for (int b = 0; b < loop_banks; b++) begin
    bit [287:0] word;
    rk_entry_t e;
    word = 288'(tag_img[slice][b][row]);
    if (!word[38] || word[36] != cur_slot) continue;
    e.la = la_of(slice, word[31:0]);
    e.bank = b;
    e.dirty = word[37];
    lines.push_back(e);
  end
endfunction

// copies of a line in its slice, from the last snapshot
function automatic int rk_copies(la_t la);
  int n;
  int s;
  n = 0;
  s = slice_of(la);
  for (int b = 0; b < loop_banks; b++)
    for (int r = 0; r < ROWS; r++)
      if (tag_img[s][b][r][38] && tag_img[s][b][r][31:0] == tag_of(la)) n++;
  return n;
endfunction

// slice writes of a line in the downstream log from index start on
function automatic int rk_dn_writes_of(la_t la, int start);
  int n;
  n = 0;
  for (int i = start; i < dn_log.size(); i++)
    if (dn_log[i].write && dn_log[i].id != MID_PASS && dn_log[i].addr[39:6] == la) n++;
  return n;
endfunction

function automatic int rk_dn_reads_of(la_t la, int start);
  int n;
  n = 0;
  for (int i = start; i < dn_log.size(); i++)
    if (!dn_log[i].write && dn_log[i].id != MID_PASS && dn_log[i].addr[39:6] == la) n++;
  return n;
endfunction

// a word of an invalid tag entry as the block wrote it, from the last snapshot
function automatic tag_word_t rk_invalid_word();
  for (int m = 0; m < SLICES; m++)
    for (int b = 0; b < loop_banks; b++)
      for (int r = 0; r < ROWS; r++)
        if (!tag_img[m][b][r][38]) return tag_img[m][b][r];
  return '0;
endfunction

// fill a slice with lines, clean by read misses or dirty by full-line writes
task automatic rk_fill(int slice, int count, bit dirty);
  la_t l[$];
  for (int i = 0; i < count; i++) l.push_back(rand_la(slice));
  if (dirty) install_dirty(l);
  else install_clean(l);
  wait_idle(100 * count + 20000);
endtask

// REKEY UNDER RANDOM TRAFFIC
// Keys are offered all the time, so each transition follows the last one.
task automatic t_rekey_rnd();
  la_t pool[$];
  int mid_walks;
  int ops;
  start_block();
  rk_setup(2, 1);
  set_backpressure(60);
  for (int i = 0; i < 4 * BANKS * ROWS / 2; i++) pool.push_back(rand_la());
  for (int i = 0; i < 16; i++) pool.push_back(pool[i]);
  rnd_noalloc_pct = 10;
  rnd_pt_pct = 5;
  rnd_sparse_pct = 30;
  if (!$value$plusargs("OPS=%d", ops)) ops = 5000;
  mid_walks = 0;
  for (int round = 0; round < 10; round++) begin
    rnd_traffic(pool, ops / 10);
    if (round % 3 == 2) begin
      wait_idle();
      residency_walk();
      rk_check_regs($sformatf("quiet point %0d", round));
      if (in_transition) mid_walks++;
    end
  end
  wait_idle();
  set_backpressure(100);
  foreach (pool[i]) if (i % 4 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1));
  wait_idle();
  $display("rekey_rnd: %0d transitions, %0d keys taken, %0d walks inside a transition",
           epochs_done, keys_taken.size(), mid_walks);
  if (epochs_done < 3) fail($sformatf("only %0d transitions finished", epochs_done));
  if (mid_walks == 0) fail("no residency walk took place inside a transition");
  if (u_key.offered == 0) fail("no key was offered while a transition ran");
  finish_test("rekey_rnd");
endtask

// KEYS REFUSED DURING A TRANSITION, STATUS AND COUNTS
task automatic t_rekey_refuse();
  bit [127:0] k1;
  bit [127:0] k2;
  bit [31:0] v;
  int taken;
  // every 16-bit half has its top bit set, so the sweep can look for halves
  k1 = 128'h9A3C_E5F1_B72D_C8E4_F0A9_D15E_A1B7_C3D4;
  k2 = 128'hB1C2_D3E4_F5A6_8798_A9BA_CBDC_EDFE_8F90;
  start_block();
  rk_key_sweep("first key");
  apb_wr(RK_RELOC_PERIOD, 32'd8);
  apb_wr(REG_IRQ_ENABLE, 32'(1) << RK_IRQ_EPOCH_DONE);
  for (int m = 0; m < SLICES; m++)
    for (int i = 0; i < 8; i++) rk_hot[m].push_back(rand_la(m));

  // REKEY_EN clear: an offered key waits
  u_key.hold = 1;
  u_key.delay_cycles = 0;
  u_key.offer.push_back(k1);
  wait_cycles(300);
  if (keys_taken.size() != 1) fail("a key was taken with CTRL.REKEY_EN clear");
  apb_rd(REG_STATUS, v);
  if (v != 32'h1) fail($sformatf("STATUS %08x with REKEY_EN clear, expected 00000001", v));

  // set it, the key goes in and a second one is held back
  apb_wr(REG_CTRL, 32'h1);
  wait_cycles(10);
  if (keys_taken.size() != 2 || keys_taken[1] != k1) fail("the offered key was not taken");
  u_key.offer.push_back(k2);
  wait_cycles(10);
  if (!in_transition) fail("no transition after the key");
  rk_check_regs("transition start");
  apb_rd(REG_STATUS, v);
  if (v != 32'h5) fail($sformatf("STATUS %08x in the first transition, expected 00000005", v));
  wait_cycles(500);
  if (keys_taken.size() != 2) fail("a key was taken while a transition ran");

  // pointers, the lowest over the slices in RELOC_PTR
  rk_advance(4'hF, 16);
  rk_check_regs("pointers at 16");
  residency_walk();
  rk_key_sweep("inside the first transition");
  rk_advance(4'b0011, 40);
  rk_advance(4'b1100, 23);
  rk_check_regs("pointers at 40 and 23");
  apb_rd(RK_RELOC_PTR, v);
  if (v != 32'd23) fail($sformatf("RELOC_PTR %0d, the lowest pointer is 23", v));
  apb_rd(REG_IRQ_STATUS, v);
  if (v[RK_IRQ_EPOCH_DONE]) fail("EPOCH_DONE set before the transition ended");
  if (keys_taken.size() != 2) fail("a key was taken while a transition ran");

  // the end: the held key goes in at once and starts the next transition
  taken = keys_taken.size();
  rk_finish();
  wait_cycles(20);
  if (keys_taken.size() != taken + 1) fail("the held key was not taken after the transition");
  apb_rd(REG_IRQ_STATUS, v);
  if (!v[RK_IRQ_EPOCH_DONE]) fail($sformatf("IRQ_STATUS %08x after a transition", v));
  if (!irq) fail("irq low with EPOCH_DONE set and enabled");
  apb_wr(REG_IRQ_STATUS, 32'(1) << RK_IRQ_EPOCH_DONE);
  wait_cycles(3);
  if (irq) fail("irq high after EPOCH_DONE was cleared");
  rk_check_regs("second transition start");
  apb_rd(REG_STATUS, v);
  if (v != 32'h7) fail($sformatf("STATUS %08x in the second transition, expected 00000007", v));
  rk_key_sweep("inside the second transition");

  // second transition, no key offered after it
  u_key.hold = 0;
  rk_advance(4'hF, 31);
  residency_walk();
  rk_finish();
  wait_cycles(20);
  rk_check_regs("after two transitions");
  apb_rd(REG_STATUS, v);
  if (v != 32'h11) fail($sformatf("STATUS %08x after two transitions, expected 00000011", v));
  apb_rd(RK_EPOCH_COUNT, v);
  if (v != 32'd2) fail($sformatf("EPOCH_COUNT %0d after two transitions", v));
  apb_rd(REG_IRQ_STATUS, v);
  if (!v[RK_IRQ_EPOCH_DONE]) fail("EPOCH_DONE not set by the second transition");
  rk_key_sweep("after two transitions");
  finish_test("rekey_refuse");
endtask

// RESET IN THE MIDDLE OF A TRANSITION
task automatic t_rekey_reset();
  la_t pool[$];
  bit [31:0] v;
  int start;
  start_block();
  rk_setup(4);
  for (int i = 0; i < 512; i++) pool.push_back(rand_la());
  rk_start({$urandom, $urandom, $urandom, $urandom});
  set_backpressure(80);
  rnd_traffic(pool, 2000);
  start = int'(cycle);
  while (reloc_ptr[0] < 8 && int'(cycle) - start < 20000) @(posedge clk);
  if (!in_transition || reloc_ptr[0] < 8) fail("the transition did not reach row 8 under traffic");
  if (live.size() == 0) fail("no traffic open when reset was asserted");
  $display("[%0d] reset with %0d transactions open, pointers %0d %0d %0d %0d", cycle, live.size(),
           reloc_ptr[0], reloc_ptr[1], reloc_ptr[2], reloc_ptr[3]);
  #3;
  rst_n = 1'b0;
  #1;
  model_reset();
  keys_taken.delete();
  test_key = {$urandom, $urandom, $urandom, $urandom};
  u_key.offer.delete();
  u_key.offer.push_back(test_key);
  u_key.hold = 0;
  u_key.delay_cycles = 400;

  // nothing is accepted in reset
  for (int i = 0; i < 12; i++) begin
    @(posedge clk);
    if (s_axi_arready != 0 || s_axi_awready != 0 || s_axi_wready != 0 || s_axi_rvalid != 0 ||
        s_axi_bvalid != 0 || m_axi_bready != 0 || m_axi_rready != 0 || m_axi_arvalid != 0 ||
        m_axi_awvalid != 0 || m_axi_wvalid != 0 || key_ready || apb_pready || irq)
      fail("a READY or VALID output is high in reset");
  end
  @(negedge clk);
  rst_n = 1'b1;

  // back in initialization, waiting for a first key
  start = int'(cycle);
  while (keys_taken.size() == 0) begin
    @(posedge clk);
    if (s_axi_arready != 0 || s_axi_awready != 0 || s_axi_wready != 0)
      fail("upstream READY before the first key after reset");
    if (tap_trans) fail("a transition runs after reset");
    if (int'(cycle) - start == 100) begin
      apb_rd(REG_STATUS, v);
      if (v != 32'h10) fail($sformatf("STATUS %08x while waiting for the key after reset", v));
      apb_rd(RK_EPOCH_COUNT, v);
      if (v != 0) fail($sformatf("EPOCH_COUNT %0d after reset", v));
      apb_rd(RK_RELOC_PERIOD, v);
      if (v != 32'd64) fail($sformatf("RELOC_PERIOD %0d after reset", v));
    end
    if (int'(cycle) - start > 5000) begin
      fail("the first key after reset was never taken");
      break;
    end
  end
  wait_init();
  rk_check_regs("after reset");
  rnd_traffic(pool, 1500);
  wait_idle();
  foreach (pool[i]) void'(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1));
  finish_test("rekey_reset");
endtask

// RELOC_PERIOD OF 1, AND 0 ACTING AS 1
task automatic t_rekey_period1();
  int steps [4] = '{1, 5, 17, 40};
  start_block();
  rk_setup(1);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  foreach (steps[i]) begin
    rk_advance(4'hF, steps[i]);
    rk_check_regs($sformatf("period 1, pointer %0d", steps[i]));
  end
  rk_advance(4'b0001, 50);
  rk_check_regs("period 1, slice 0 ahead");
  residency_walk();
  rk_finish();
  rk_check_regs("period 1, end");
  apb_wr(RK_RELOC_PERIOD, 32'h0);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  for (int m = 0; m < SLICES; m++) rk_access(m, 10);
  wait_reloc_quiet();
  foreach (reloc_ptr[m])
    if (reloc_ptr[m] != 10)
      fail($sformatf("period 0: slice %0d at pointer %0d after 10 accesses", m, reloc_ptr[m]));
  rk_finish();
  rk_check_regs("period 0, end");
  finish_test("rekey_period1");
endtask

// RELOC_PERIOD AT ITS MAXIMUM
// One slice takes exactly one period of accesses, and the test stops there. The
// hot lines share no row, so the slice takes an access every cycle.
task automatic t_rekey_period_max();
  int slice;
  int n;
  start_block();
  rk_setup(16'hFFFF);
  slice = $urandom_range(3);
  for (int p = 0; p < PORTS; p++) max_rd_out[p] = 32;
  rk_start({$urandom, $urandom, $urandom, $urandom});
  u_key.hold = 1;
  u_key.offer.push_back({$urandom, $urandom, $urandom, $urandom});
  rk_disjoint_hot(slice, 16);
  n = 0;
  while (n < 65534) begin
    int chunk;
    chunk = 65534 - n < 2048 ? 65534 - n : 2048;
    rk_access_fast(slice, chunk);
    n += chunk;
    while (live.size() + pending_cmds > 4096) @(posedge clk);
  end
  wait_reloc_quiet();
  if (reloc_ptr[slice] != 0)
    fail($sformatf("period FFFF: pointer %0d after 65,534 accesses", reloc_ptr[slice]));
  rk_access(slice, 1);
  wait_reloc_quiet();
  if (reloc_ptr[slice] != 1)
    fail($sformatf("period FFFF: pointer %0d after 65,535 accesses", reloc_ptr[slice]));
  foreach (reloc_ptr[m])
    if (m != slice && reloc_ptr[m] != 0)
      fail($sformatf("period FFFF: slice %0d moved to pointer %0d", m, reloc_ptr[m]));
  rk_check_regs("period FFFF");
  if (keys_taken.size() != 2) fail("a key was taken while a transition ran");
  finish_test("rekey_period_max");
endtask

// REKEY_EN CLEARED IN THE MIDDLE OF A TRANSITION
task automatic t_rekey_en_clear();
  la_t pool[$];
  int taken;
  start_block();
  rk_setup(4, 1);
  for (int i = 0; i < 512; i++) pool.push_back(rand_la());
  wait_cycles(20);
  if (!in_transition) fail("no transition with REKEY_EN set and a key offered");
  rk_advance(4'hF, 20);
  apb_wr(REG_CTRL, 32'h0);
  rk_check_regs("REKEY_EN cleared");
  taken = keys_taken.size();
  rk_finish();
  rnd_traffic(pool, 600);
  wait_idle();
  wait_cycles(2000);
  if (keys_taken.size() != taken) fail("a key was taken after REKEY_EN was cleared");
  rk_check_regs("after the transition, REKEY_EN clear");
  if (epochs_done != 1) fail($sformatf("%0d transitions finished, expected 1", epochs_done));
  apb_wr(REG_CTRL, 32'h1);
  wait_cycles(20);
  if (keys_taken.size() != taken + 1 || !in_transition)
    fail("no new transition after REKEY_EN was set again");
  u_key.endless = 0;
  u_key.hold = 0;
  u_key.offer.delete();
  rnd_traffic(pool, 600);
  finish_test("rekey_en_clear");
endtask

// WRITEBACKS OF A SET OF LINES
// Every line of the set that has left the cache was dirty and is written back
// once, and a resident one is not written back, counting from log index start.
task automatic rk_check_writebacks(la_t lines[$], int start, string what);
  int bad;
  snapshot();
  bad = 0;
  foreach (lines[i]) begin
    int n;
    int copies;
    n = rk_dn_writes_of(lines[i], start);
    copies = rk_copies(lines[i]);
    if (copies > 1) fail($sformatf("%s: line %09x resident %0d times", what, lines[i], copies));
    if ((copies == 1 && n != 0) || (copies == 0 && n != 1)) begin
      if (bad < 8)
        fail($sformatf("%s: dirty line %09x %s, written back %0d times", what, lines[i],
                       copies ? "resident" : "gone", n));
      bad++;
    end
  end
endtask

function automatic void rk_slice_lines(int slice, output la_t lines[$], input bit dirty_only);
  lines.delete();
  for (int b = 0; b < loop_banks; b++)
    for (int r = 0; r < ROWS; r++)
      if (tag_img[slice][b][r][38] && (!dirty_only || tag_img[slice][b][r][37]))
        lines.push_back(la_of(slice, tag_img[slice][b][r][31:0]));
endfunction

// A DESTINATION PASS EVICTS A DIRTY LINE, WHICH IS WRITTEN WHILE ITS WRITEBACK LEAVES
// The slice is full of dirty lines, so moves evict. Each writeback's B is held
// back, and the line is written as soon as its writeback appears downstream:
// first with write-arounds, which keep evictions to the moves, then with
// allocating writes.
task automatic t_rekey_evict_pw();
  int slice;
  la_t start_lines[$];
  la_t victims[$];
  int victim_write[$];
  bit victim_alloc[$];
  bit is_victim[la_t];
  int log_start;
  int b_start;
  int seen;
  int proven;
  slice = 2;
  start_block();
  rk_setup(4);
  dn_log_en = 1;
  rk_fill(slice, 3 * BANKS * ROWS, 1);
  snapshot();
  rk_slice_lines(slice, start_lines, 1);
  $display("rekey_evict_pw: %0d dirty lines in slice %0d", start_lines.size(), slice);
  foreach (start_lines[i]) dn_b_delay[start_lines[i]] = 300;
  rk_start({$urandom, $urandom, $urandom, $urandom});
  log_start = dn_log.size();
  b_start = dn_b_log.size();
  seen = log_start;
  for (int step = 0; step < 6; step++) begin
    int steady;
    int start;
    rk_pace(slice, rk_need(slice, reloc_ptr[slice] + 1));
    steady = 0;
    start = int'(cycle);
    while (steady < 16) begin
      @(posedge clk);
      while (seen < dn_log.size()) begin
        dn_req_t d;
        la_t la;
        d = dn_log[seen++];
        la = d.addr[39:6];
        if (!d.write || d.master != slice || d.id == MID_PASS || d.id == MID_ERROUT) continue;
        if (is_victim.exists(la) || victims.size() >= 32) continue;
        is_victim[la] = 1;
        victims.push_back(la);
        victim_alloc.push_back(step >= 3);
        victim_write.push_back(wr(rk_next_port(), 8'h20 + 8'(victims.size() % 8), pa_of(la) + 8,
                                  2, 3, INCR, step >= 3 ? CACHE_WBACK : CACHE_RALLOC));
        expect_resp(victim_write[$], OKAY);
      end
      if (reloc_busy == 0 && all_done()) steady++;
      else steady = 0;
      if (int'(cycle) - start > 20000) begin
        fail("moves not finished after 20,000 cycles");
        break;
      end
    end
  end
  if (victims.size() == 0) fail("no destination pass evicted a dirty line");

  // each write arrived while the writeback of its line still waited for B
  proven = 0;
  foreach (victims[i]) begin
    for (int j = b_start; j < dn_b_log.size(); j++)
      if (dn_b_log[j].addr[39:6] == victims[i] && dn_b_log[j].id != MID_PASS) begin
        if (txn[victim_write[i]].t_addr < dn_b_log[j].t) proven++;
        break;
      end
  end
  $display("rekey_evict_pw: %0d lines evicted by moves and written, %0d of them before their B",
           victims.size(), proven);
  if (proven == 0) fail("no write reached an evicted line while its writeback waited for B");

  // writebacks: once per dirty line that left, and once more for a write-around
  snapshot();
  foreach (victims[i]) begin
    int n;
    int want;
    n = rk_dn_writes_of(victims[i], log_start);
    if (!victim_alloc[i]) want = 2;
    else want = rk_copies(victims[i]) ? 1 : 2;
    if (n != want)
      fail($sformatf("evicted line %09x written %0d times downstream, expected %0d", victims[i], n,
                     want));
    if (rk_copies(victims[i]) > 1) fail($sformatf("line %09x resident twice", victims[i]));
  end
  begin
    la_t others[$];
    foreach (start_lines[i]) if (!is_victim.exists(start_lines[i])) others.push_back(start_lines[i]);
    rk_check_writebacks(others, log_start, "moves with a full slice");
  end
  foreach (victims[i]) void'(rd(i % PORTS, 8'(i % 8), pa_of(victims[i]), 1));
  finish_test("rekey_evict_pw");
endtask

// PARTIAL WRITES TO LINES IN MOTION
// A flood of read hits keeps the slice busy, so the moves of a captured row
// wait behind demand. Mode 0 writes each captured line as soon as the pointer
// shows the capture, mode 1 as soon as its source entry is seen to go.
task automatic rk_motion_writes(string name, bit after_pass);
  int slice;
  la_t start_lines[$];
  int log_start;
  int hits;
  int trials;
  slice = 1;
  start_block();
  rk_setup(64);
  dn_log_en = 1;
  rk_fill(slice, BANKS * ROWS / 2, 1);
  snapshot();
  rk_slice_lines(slice, start_lines, 1);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  log_start = dn_log.size();
  hits = 0;
  trials = 0;
  for (int t = 0; t < 12 && reloc_ptr[slice] < ROWS - 4; t++) begin
    rk_entry_t lines[$];
    la_t flood[$];
    int p;
    int n;
    int start;
    longint unsigned t_cap;
    longint unsigned t_gone [int];
    int write_of [int];
    wait_reloc_quiet();
    snapshot();
    p = reloc_ptr[slice];
    rk_row_lines(slice, p, lines);
    for (int b = 0; b < loop_banks; b++)
      for (int r = p + 4; r < ROWS; r++)
        if (tag_img[slice][b][r][38] && tag_img[slice][b][r][36] == cur_slot && flood.size() < 64)
          flood.push_back(la_of(slice, tag_img[slice][b][r][31:0]));
    if (lines.size() == 0 || flood.size() == 0) begin
      rk_access(slice, rk_need(slice, p + 1));
      continue;
    end
    trials++;
    watch_tags(slice, p, p + 1);
    n = rk_need(slice, p + 2) + 96;
    for (int i = 0; i < n; i++)
      void'(rd(rk_next_port(), 8'(i % 4), pa_of(flood[i % flood.size()]) + 32 * (i % 2), 0));

    // the capture, then each source entry leaving
    start = int'(cycle);
    while (reloc_ptr[slice] == p && int'(cycle) - start < 10000) @(posedge clk);
    t_cap = cycle;
    if (reloc_ptr[slice] == p) fail($sformatf("row %0d not captured", p));
    while (write_of.size() < lines.size() && int'(cycle) - start < 10000) begin
      foreach (tag_events[e])
        foreach (lines[i])
          if (!t_gone.exists(i) && tag_events[e].t >= t_cap && tag_events[e].bank == lines[i].bank &&
              tag_events[e].row == p &&
              (!tag_events[e].word[38] || tag_events[e].word[31:0] != tag_of(lines[i].la)))
            t_gone[i] = tag_events[e].t;
      foreach (lines[i])
        if (!write_of.exists(i) && (!after_pass || t_gone.exists(i))) begin
          write_of[i] = wr(rk_next_port(), 8'h28 + 8'(i % 8), pa_of(lines[i].la), 0, 5, INCR,
                           CACHE_WBACK, 0, 1);
          expect_resp(write_of[i], OKAY);
        end
      @(posedge clk);
    end
    wait_reloc_quiet();
    foreach (tag_events[e])
      foreach (lines[i])
        if (!t_gone.exists(i) && tag_events[e].t >= t_cap && tag_events[e].bank == lines[i].bank &&
            tag_events[e].row == p &&
            (!tag_events[e].word[38] || tag_events[e].word[31:0] != tag_of(lines[i].la)))
          t_gone[i] = tag_events[e].t;
    watch_slice = -1;

    // where each write fell
    snapshot();
    foreach (lines[i]) begin
      where_t w;
      if (!write_of.exists(i)) continue;
      if (!t_gone.exists(i)) fail($sformatf("line %09x never left row %0d", lines[i].la, p));
      else if (!after_pass && txn[write_of[i]].done && txn[write_of[i]].t_done < t_gone[i]) hits++;
      else if (after_pass && txn[write_of[i]].t_addr <= t_gone[i] + 8) hits++;
      w = find_line(lines[i].la);
      if (rk_copies(lines[i].la) > 1)
        fail($sformatf("line %09x resident %0d times after its move", lines[i].la,
                       rk_copies(lines[i].la)));
      else if (w.found && w.bank == lines[i].bank && w.row == p)
        fail($sformatf("line %09x still at its source after the move", lines[i].la));
    end
  end
  $display("%s: %0d rows, %0d writes %s", name, trials, hits,
           after_pass ? "accepted within 8 cycles of the destination pass" :
           "answered between capture and destination pass");
  if (hits == 0) fail("the case did not take place");
  rk_check_writebacks(start_lines, log_start, name);
  foreach (start_lines[i]) if (i % 4 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(start_lines[i]), 1));
  finish_test(name);
endtask

task automatic t_rekey_pw_swap();
  rk_motion_writes("rekey_pw_swap", 0);
endtask

task automatic t_rekey_pw_after();
  rk_motion_writes("rekey_pw_after", 1);
endtask

// READS RACING A ROW CAPTURE
// The slice is brought one access short of owing the next row, then one access
// makes it owe the row. The reads of every line of that row follow it after a
// delay that grows from trial to trial, so some of them reach the tag pipeline
// just behind the capture pass. A period of 64 keeps the reads themselves from
// owing another row. A read of a resident line must hit or wait, and never
// fetch the line again.
// With fills set, the row's lines are replaced by fresh lines that have a
// current-key row in the captured row, read or written in full, so that their
// fills race the capture. None of them may stay behind in the captured row.
task automatic rk_capture_race(string name, int min_offset, int max_offset, bit all_dirty,
                               bit fills = 0);
  int slice;
  int trials;
  int lat_min;
  int lat_max;
  bit left_seen [int];
  slice = 0;
  start_block();
  rk_setup(64);
  dn_log_en = 1;
  if (all_dirty) rk_fill(slice, BANKS * ROWS / 2, 1);
  else begin
    rk_fill(slice, BANKS * ROWS / 4, 1);
    rk_fill(slice, BANKS * ROWS / 4, 0);
  end
  rk_start({$urandom, $urandom, $urandom, $urandom});
  trials = 0;
  lat_min = 1 << 30;
  lat_max = 0;
  for (int t = 0; t <= max_offset - min_offset && reloc_ptr[slice] < ROWS - 1; t++) begin
    rk_entry_t lines[$];
    int p;
    int log_start;
    int offset;
    int trigger;
    int start;
    wait_reloc_quiet();
    rk_pace(slice, rk_need(slice, reloc_ptr[slice] + 1) - 1);
    wait_reloc_quiet();
    snapshot();
    p = reloc_ptr[slice];
    rk_row_lines(slice, p, lines);
    if (fills) begin
      lines.delete();
      while (lines.size() < 16) begin
        rk_entry_t e;
        bit hit_row;
        e.la = rand_la(slice);
        e.dirty = lines.size() % 2;
        hit_row = 0;
        for (int b = 0; b < loop_banks; b++)
          if (idf_row(slot_key[cur_slot], tag_of(e.la), b, ROWS) == p) begin
            hit_row = 1;
            e.bank = b;
          end
        if (hit_row && rk_copies(e.la) == 0) lines.push_back(e);
      end
    end
    offset = min_offset + t;
    log_start = dn_log.size();
    start = int'(cycle);
    trigger = rd(rk_next_port(), 8'h30, pa_of(rand_la(slice)), 1, 5, INCR, CACHE_WALLOC);
    no_alloc[txn[trigger].addr[39:6]] = 1;
    wait_cycles(offset);
    foreach (lines[i]) begin
      if (fills && lines[i].dirty)
        expect_resp(wr(i % PORTS, 8'h10 + 8'(i / PORTS), pa_of(lines[i].la), 1), OKAY);
      else expect_resp(rd(i % PORTS, 8'h10 + 8'(i / PORTS), pa_of(lines[i].la), 1), OKAY);
      if (i % PORTS == PORTS - 1) @(posedge clk);
    end
    while (reloc_ptr[slice] == p && int'(cycle) - start < 5000) @(posedge clk);
    if (reloc_ptr[slice] == p) fail($sformatf("row %0d not captured", p));
    else if (txn[trigger].accepted) begin
      if (int'(cycle - txn[trigger].t_addr) < lat_min) lat_min = int'(cycle - txn[trigger].t_addr);
      if (int'(cycle - txn[trigger].t_addr) > lat_max) lat_max = int'(cycle - txn[trigger].t_addr);
    end
    wait_reloc_quiet();
    snapshot();
    trials++;
    for (int b = 0; b < loop_banks; b++)
      for (int r = 0; r < reloc_ptr[slice]; r++)
        if (tag_img[slice][b][r][38] && tag_img[slice][b][r][36] == cur_slot &&
            !left_seen.exists(b * ROWS + r)) begin
          left_seen[b * ROWS + r] = 1;
          fail($sformatf("%s: line %09x left at bank %0d row %0d behind the pointer %0d, accesses %0d cycles behind the trigger",
                         name, la_of(slice, tag_img[slice][b][r][31:0]), b, r, reloc_ptr[slice],
                         offset));
        end
    if (!fills) begin
      foreach (lines[i]) begin
        if (rk_copies(lines[i].la) != 1)
          fail($sformatf("%s: line %09x resident %0d times after reads %0d cycles behind the trigger",
                         name, lines[i].la, rk_copies(lines[i].la), offset));
        if (rk_dn_reads_of(lines[i].la, log_start) != 0)
          fail($sformatf("%s: %s line %09x fetched from memory by a read %0d cycles behind the trigger",
                         name, lines[i].dirty ? "dirty" : "clean", lines[i].la, offset));
      end
    end
    if (t % 8 == 7) residency_walk();
  end
  $display("%s: %0d rows, reads %0d to %0d cycles behind the trigger, capture %0d to %0d cycles after it",
           name, trials, min_offset, max_offset, lat_min, lat_max);
  if (trials < max_offset - min_offset) fail("fewer rows than read delays");
  finish_test(name);
endtask

task automatic t_rekey_ce4();
  rk_capture_race("rekey_ce4", 0, 47, 0);
endtask

task automatic t_rekey_fill_race();
  rk_capture_race("rekey_fill_race", 0, 47, 1, 1);
endtask

task automatic t_rekey_rv_capture();
  rk_capture_race("rekey_rv_capture", 12, 47, 1);
endtask

// CE-2: THE ONLY FREE CANDIDATE OF A MOVING LINE IS IN ITS SOURCE BANK
// The slice is full of clean lines. For a line of the next row whose candidates
// in the other banks are all valid, its source-bank candidate is made free by
// writing an invalid entry over a clean line there. The move must still leave
// the source bank. The occupancy counters are not compared, because the
// backdoor drops lines without them.
task automatic t_rekey_ce2();
  int slice;
  int trapped;
  int conclusive;
  tag_word_t empty;
  slice = 3;
  start_block();
  check_occupancy = 0;
  rk_setup(1);
  rk_fill(slice, 3 * BANKS * ROWS, 0);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  trapped = 0;
  conclusive = 0;
  for (int t = 0; t < 48 && trapped < 10 && reloc_ptr[slice] < ROWS - 1; t++) begin
    rk_entry_t lines[$];
    int p;
    int pick;
    int trap_row;
    where_t w;
    wait_reloc_quiet();
    snapshot();
    empty = rk_invalid_word();
    p = reloc_ptr[slice];
    rk_row_lines(slice, p, lines);
    pick = -1;
    foreach (lines[i]) begin
      bit [31:0] tag;
      bit ok;
      tag = tag_of(lines[i].la);
      ok = 1;
      for (int b = 0; b < loop_banks; b++)
        if (b != lines[i].bank && !tag_img[slice][b][lookup_row(tag, b, p + 1, ROWS)][38]) ok = 0;
      trap_row = idf_row(slot_key[!cur_slot], tag, lines[i].bank, ROWS);
      if (trap_row == p || (tag_img[slice][lines[i].bank][trap_row][38] &&
                            tag_img[slice][lines[i].bank][trap_row][37]))
        ok = 0;
      if (ok) begin
        pick = i;
        break;
      end
    end
    if (pick < 0 || empty[38]) begin
      rk_pace(slice, 1);
      continue;
    end
    if (tag_img[slice][lines[pick].bank][trap_row][38])
      write_tag(slice, lines[pick].bank, trap_row, empty);
    trapped++;
    rk_pace(slice, 1);
    wait_reloc_quiet();
    snapshot();
    w = find_line(lines[pick].la);
    if (w.found && w.bank == lines[pick].bank)
      fail($sformatf("CE-2: line %09x moved from bank %0d row %0d into bank %0d row %0d", 
                     lines[pick].la, lines[pick].bank, p, w.bank, w.row));
    if (w.found && !tag_img[slice][lines[pick].bank][trap_row][38]) conclusive++;
  end
  $display("rekey_ce2: %0d moves with a free candidate in the source bank, %0d left it free",
           trapped, conclusive);
  if (trapped < 4 || conclusive < 2) fail("the case did not take place often enough");
  finish_test("rekey_ce2");
endtask

// CE-3 IN THE DECOUPLED BUILD
// The twelve ways of a skew share a row. A line of row p whose row in the other
// skew is p + 1 has twelve candidates in the stopped row there, and eleven in
// the other ways of its new-key row N in its own skew. At two thirds occupancy
// both rows are seldom full, so before the key is offered the slice is given
// lines of its own for a few rows p: lines whose rows are N and p + 1 fill
// both rows, and then the line itself is installed at row p. Lines of row p
// that could also take the free entry in row p + 1 are dropped. Installs draw
// random data entries, so a row can lose a line to an evict pass, and the
// trial loop then finds no trap there.
localparam int RK_CE3_DEC_TRIALS = 7;

function automatic void rk_dec_rows(bit [127:0] key, la_t la, output int row [2]);
  bit [63:0] o;
  o = idf_lane(key, 0, tag_of(la));
  for (int k = 0; k < 2; k++) row[k] = int'(o[ROW_FIELD_W*k+:ROW_FIELD_W]) & (ROWS - 1);
endfunction

function automatic int rk_skew_valid(int slice, int skew, int row);
  int n;
  n = 0;
  for (int w = 0; w < DEC_WAYS; w++) if (tag_img[slice][DEC_WAYS*skew+w][row][38]) n++;
  return n;
endfunction

task automatic rk_ce3_dec_prepare(int slice, bit [127:0] key);
  int p [RK_CE3_DEC_TRIALS];
  int own [RK_CE3_DEC_TRIALS];         // skew of the line, the stopped row is in the other
  int new_row [RK_CE3_DEC_TRIALS];
  la_t line [RK_CE3_DEC_TRIALS];
  bit have [RK_CE3_DEC_TRIALS];
  la_t fill [RK_CE3_DEC_TRIALS][$];
  int need [RK_CE3_DEC_TRIALS];
  bit taken [2][int];
  int tries;
  int ready;
  tag_word_t empty;

  snapshot();
  empty = rk_invalid_word();
  for (int k = 0; k < RK_CE3_DEC_TRIALS; k++) begin
    p[k] = 3 + 8 * k;
    have[k] = 0;
    for (int j = 0; j < 2; j++) begin
      taken[j][p[k]] = 1;
      taken[j][p[k] + 1] = 1;
    end
  end

  // the lines, then the fillers of their two rows
  tries = 0;
  ready = 0;
  while (ready < RK_CE3_DEC_TRIALS && tries < 400000) begin
    la_t la;
    int r [2];
    bit used;
    where_t w;
    la = rand_la(slice);
    tries++;
    rk_dec_rows(slot_key[cur_slot], la, r);
    used = 0;
    for (int k = 0; k < RK_CE3_DEC_TRIALS && !used; k++) begin
      if (!have[k]) begin
        for (int a = 0; a < 2 && !used; a++) begin
          int n;
          if (r[a] != p[k] || r[1-a] != p[k] + 1) continue;
          n = idf_row(key, tag_of(la), DEC_WAYS * a, ROWS);
          w = find_line(la);
          if (n <= p[k] + 1 || taken[a].exists(n) || w.found) continue;
          used = 1;
          have[k] = 1;
          own[k] = a;
          new_row[k] = n;
          line[k] = la;
          taken[a][n] = 1;
          need[k] = 2 * DEC_WAYS + 4 - rk_skew_valid(slice, 1 - a, p[k] + 1) -
                    rk_skew_valid(slice, a, n);
          if (need[k] <= 0) ready++;
        end
      end else if (need[k] > 0 && r[own[k]] == new_row[k] && r[1-own[k]] == p[k] + 1) begin
        w = find_line(la);
        if (w.found) continue;
        used = 1;
        fill[k].push_back(la);
        need[k]--;
        if (need[k] == 0) ready++;
      end
    end
  end
  $display("rekey_ce3: %0d of %0d decoupled traps prepared from %0d lines tried", ready,
           RK_CE3_DEC_TRIALS, tries);
  for (int k = 0; k < RK_CE3_DEC_TRIALS; k++) if (have[k]) install_clean(fill[k]);
  wait_idle();

  // each line into its row p, which gets a free entry for it
  snapshot();
  for (int k = 0; k < RK_CE3_DEC_TRIALS; k++) begin
    bit free_way;
    if (!have[k]) continue;
    free_way = 0;
    for (int w = 0; w < DEC_WAYS; w++)
      if (!tag_img[slice][DEC_WAYS*own[k]+w][p[k]][38]) free_way = 1;
    if (!free_way) write_tag(slice, DEC_WAYS * own[k], p[k], empty);
    void'(rd(k % PORTS, 8'(k), pa_of(line[k]), 1));
  end
  wait_idle();

  // no other line of row p may take the free entry in row p + 1
  snapshot();
  for (int k = 0; k < RK_CE3_DEC_TRIALS; k++) begin
    if (!have[k]) continue;
    for (int b = 0; b < loop_banks; b++) begin
      bit [31:0] tag;
      int r [2];
      int stop;
      if (!tag_img[slice][b][p[k]][38] || tag_img[slice][b][p[k]][36] != cur_slot) continue;
      tag = tag_img[slice][b][p[k]][31:0];
      if (tag == tag_of(line[k])) continue;
      stop = 1 - own[k];
      if (b / DEC_WAYS == stop) begin
        if (idf_row(key, tag, DEC_WAYS * stop, ROWS) == p[k] + 1)
          write_tag(slice, b, p[k], empty);
      end else begin
        rk_dec_rows(slot_key[cur_slot], la_of(slice, tag), r);
        if (r[stop] == p[k] + 1) write_tag(slice, b, p[k], empty);
      end
    end
    $display("rekey_ce3: trap at row %0d, skew %0d, new-key row %0d, %0d and %0d of %0d ways valid",
             p[k], own[k], new_row[k], rk_skew_valid(slice, 1 - own[k], p[k] + 1),
             rk_skew_valid(slice, own[k], new_row[k]), DEC_WAYS);
  end
endtask

// CE-3: THE ONLY FREE CANDIDATE OF A MOVING LINE IS IN THE NEXT, STOPPED ROW
// Two rows are owed at once, so the next row is stopped while this row moves.
// The line must take the free entry there, and is captured again with that row.
task automatic t_rekey_ce3();
  int slice;
  int trapped;
  int placed;
  tag_word_t empty;
  bit [127:0] key;
  slice = 3;
  start_block();
  check_occupancy = 0;
  rk_setup(1);
  rk_fill(slice, 3 * BANKS * ROWS, 0);
  key = {$urandom, $urandom, $urandom, $urandom};
  if (BUILD == 1) rk_ce3_dec_prepare(slice, key);
  rk_start(key);
  trapped = 0;
  placed = 0;
  for (int t = 0; t < 60 && trapped < 8 && reloc_ptr[slice] < ROWS - 2; t++) begin
    rk_entry_t lines[$];
    int p;
    int pick;
    int stop_bank;
    bit [31:0] tag;
    bit seen;
    where_t w;
    wait_reloc_quiet();
    snapshot();
    empty = rk_invalid_word();
    p = reloc_ptr[slice];
    rk_row_lines(slice, p, lines);
    pick = -1;
    foreach (lines[i]) begin
      bit ok;
      tag = tag_of(lines[i].la);
      for (int b1 = 0; b1 < loop_banks && pick < 0; b1++) begin
        if (b1 == lines[i].bank || idf_row(slot_key[cur_slot], tag, b1, ROWS) != p + 1) continue;
        if (tag_img[slice][b1][p + 1][38] && tag_img[slice][b1][p + 1][37]) continue;
        ok = 1;
        for (int b = 0; b < loop_banks; b++)
          if (b != lines[i].bank && b != b1 &&
              !tag_img[slice][b][lookup_row(tag, b, p + 1, ROWS)][38])
            ok = 0;
        foreach (lines[j])
          if (j != i && lines[j].bank != b1 &&
              lookup_row(tag_of(lines[j].la), b1, p + 1, ROWS) == p + 1)
            ok = 0;
        if (ok) begin
          pick = i;
          stop_bank = b1;
        end
      end
      if (pick >= 0) break;
    end
    if (pick < 0 || empty[38]) begin
      rk_pace(slice, 1);
      continue;
    end
    tag = tag_of(lines[pick].la);
    if (tag_img[slice][stop_bank][p + 1][38]) write_tag(slice, stop_bank, p + 1, empty);
    trapped++;
    watch_tags(slice, p, p + 1);
    rk_pace(slice, 2);
    wait_reloc_quiet();
    watch_slice = -1;
    seen = 0;
    foreach (tag_events[e])
      if (tag_events[e].bank == stop_bank && tag_events[e].row == p + 1 &&
          tag_events[e].word[38] && tag_events[e].word[36] == cur_slot &&
          tag_events[e].word[31:0] == tag)
        seen = 1;
    if (!seen)
      fail($sformatf("CE-3: line %09x from bank %0d row %0d did not take the free entry in bank %0d row %0d",
                     lines[pick].la, lines[pick].bank, p, stop_bank, p + 1));
    else placed++;
    snapshot();
    w = find_line(lines[pick].la);
    if (w.found && w.row == p + 1 && w.bank == stop_bank && w.epoch == cur_slot)
      fail($sformatf("CE-3: line %09x left behind in row %0d after its capture", lines[pick].la,
                     p + 1));
    if (rk_copies(lines[pick].la) > 1)
      fail($sformatf("CE-3: line %09x resident twice", lines[pick].la));
  end
  $display("rekey_ce3: %0d moves whose only free candidate was in the stopped row, %0d took it",
           trapped, placed);
  if (trapped < 3) fail("the case did not take place often enough");
  finish_test("rekey_ce3");
endtask

// TRANSITIONS THAT BEGIN UNDER MISSES
// Allocating misses go to every slice, and a key follows them a few cycles
// later, so their fills meet the first row captures. Each transition is then
// driven to its end, where the monitor looks for lines left behind.
task automatic t_rekey_start_race();
  start_block();
  rk_setup(1);
  for (int k = 0; k < 12; k++) begin
    wait_reloc_quiet();
    for (int i = 0; i < 32; i++) begin
      la_t la;
      la = rand_la(i % SLICES);
      if (i % 2) void'(wr(i % PORTS, 8'(i % 8), pa_of(la), 1));
      else void'(rd(i % PORTS, 8'(i % 8), pa_of(la), 1));
      if (i % 8 == 7) @(posedge clk);
    end
    wait_cycles(2 * k);
    rk_start({$urandom, $urandom, $urandom, $urandom});
    rk_finish(1);
  end
  if (epochs_done != 12) fail($sformatf("%0d transitions finished, expected 12", epochs_done));
  finish_test("rekey_start_race");
endtask

// TWO LINES ON ONE ROW OF ONE BANK, ONE ON EACH SIDE OF THE POINTER
// The first line of a pair still uses its current-key row there and the second
// its next-key row, found with the model's IDF for pointers p and p + 1.
task automatic t_rekey_same_row();
  la_t first[$];
  la_t second[$];
  int bank[$];
  start_block();
  rk_setup(1);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  rk_advance(4'hF, 24);
  apb_wr(RK_RELOC_PERIOD, 32'hFFFF);
  wait_reloc_quiet();
  for (int s = 0; s < SLICES; s++) begin
    bit [31:0] owner [int];
    bit side [int];
    int p;
    int found;
    p = reloc_ptr[s];
    found = 0;
    while (found < 12) begin
      bit [31:0] tag;
      tag = tag_of(rand_la(s));
      for (int b = 0; b < loop_banks; b++) begin
        int old_row;
        int row;
        bit new_side;
        old_row = idf_row(slot_key[cur_slot], tag, b, ROWS);
        if (old_row >= p + 1) begin
          row = old_row;
          new_side = 0;
        end else if (old_row < p) begin
          row = idf_row(slot_key[!cur_slot], tag, b, ROWS);
          new_side = 1;
        end else continue;
        if (owner.exists(b * ROWS + row) && side[b * ROWS + row] != new_side &&
            owner[b * ROWS + row] != tag) begin
          first.push_back(la_of(s, new_side ? owner[b * ROWS + row] : tag));
          second.push_back(la_of(s, new_side ? tag : owner[b * ROWS + row]));
          bank.push_back(b);
          owner.delete(b * ROWS + row);
          found++;
          break;
        end
        owner[b * ROWS + row] = tag;
        side[b * ROWS + row] = new_side;
      end
    end
  end
  foreach (first[i]) begin
    addr_t x;
    addr_t y;
    x = pa_of(first[i]);
    y = pa_of(second[i]);
    case (i % 7)
      0, 1, 4: void'(wr(0, 0, x, 1));
      2, 5: begin
        void'(wr(0, 0, x, 1));
        void'(wr(1, 0, y, 1));
      end
      3: void'(wr(1, 0, y, 0, 5, INCR, CACHE_WBACK, 0, 1));
      default: ;
    endcase
    wait_idle();
    case (i % 7)
      0: begin
        void'(rd(0, 1, x, 1));
        void'(rd(1, 1, y, 1));
      end
      1: begin
        void'(wr(0, 1, x, 0, 5, INCR, CACHE_WBACK, 0, 1));
        void'(rd(1, 1, y, 1));
      end
      2: begin
        void'(wr(0, 1, x + 32, 0, 5, INCR, CACHE_WBACK, 0, 1));
        void'(wr(1, 1, y, 0, 5, INCR, CACHE_WBACK, 0, 1));
      end
      3: begin
        void'(rd(0, 1, x, 1));
        void'(rd(1, 1, y, 1));
      end
      4: begin
        void'(wr(0, 1, x, 1));
        void'(wr(1, 1, y, 1));
        void'(rd(2, 1, y, 1));
      end
      5: begin
        void'(rd(0, 1, x, 1));
        void'(wr(1, 1, y, 0, 5, INCR, CACHE_WBACK, 0, 1));
        void'(rd(2, 1, x, 1));
        void'(rd(3, 1, y, 1));
      end
      default: begin
        void'(rd(3, 1, x, 1));
        void'(rd(3, 2, y, 1));
        void'(wr(3, 1, x, 0, 5, INCR, CACHE_WBACK, 0, 1));
        void'(wr(3, 2, y, 0, 5, INCR, CACHE_WBACK, 0, 1));
      end
    endcase
    wait_idle();
    void'(rd(i % PORTS, 5, x, 1));
    void'(rd((i + 1) % PORTS, 5, y, 1));
    if (i % 12 == 11) residency_walk();
  end
  apb_wr(RK_RELOC_PERIOD, 32'h1);
  rk_finish();
  foreach (first[i]) begin
    void'(rd(i % PORTS, 6, pa_of(first[i]), 1));
    void'(rd((i + 2) % PORTS, 6, pa_of(second[i]), 1));
  end
  finish_test("rekey_same_row");
endtask

// SECDED ERRORS IN LINES IN MOTION
// Bits are flipped in a resident line of the current epoch, then the pointer is
// driven across its row, so the relocation read finds the error.
typedef struct {
  string what;
  bit dirty;
  int array;          // 0 tag, 1 data beat 0, 2 data beat 1
  int bits;
} rk_ecc_case_t;

task automatic t_rekey_ecc();
  rk_ecc_case_t cases [5];
  la_t lines[$];
  cases[0] = '{"data single clean", 0, 1, 1};
  cases[1] = '{"data single dirty", 1, 2, 1};
  cases[2] = '{"data double clean", 0, 2, 2};
  cases[3] = '{"data double dirty", 1, 1, 2};
  cases[4] = '{"tag single dirty", 1, 0, 1};
  start_block();
  rk_setup(1);
  apb_wr(REG_IRQ_ENABLE, 32'h7F);
  dn_log_en = 1;

  rk_start({$urandom, $urandom, $urandom, $urandom});
  foreach (cases[c]) begin
    la_t x;
    where_t w;
    int s;
    int d;
    int loc;
    int log_start;
    bit [287:0] mask;
    bit [31:0] v;
    int tries;

    // a line installed now at a current-key row ahead of the pointer
    s = c;
    if (c >= SLICES)
      for (int m = 0; m < SLICES; m++) if (reloc_ptr[m] < reloc_ptr[s % SLICES]) s = m;
    s = s % SLICES;
    tries = 0;
    do begin
      wait_reloc_quiet();
      x = rand_la(s);
      if (cases[c].dirty) void'(wr(c % PORTS, 8'(c), pa_of(x), 1));
      else void'(rd(c % PORTS, 8'(c), pa_of(x), 1));
      lines.push_back(x);
      wait_reloc_quiet();
      snapshot();
      w = find_line(x);
      tries++;
    end while ((!w.found || w.epoch != cur_slot || w.row < reloc_ptr[s]) && tries < 16);
    if (!w.found || w.epoch != cur_slot || w.row < reloc_ptr[s]) begin
      fail($sformatf("%s: no line installed ahead of the pointer", cases[c].what));
      continue;
    end
    loc = w.bank * ROWS + w.row;
    d = cases[c].array == 0 ? loc : w.dent;
    if (cases[c].array == 0) mask = 288'(1) << 7;
    else if (cases[c].bits == 1) mask = 288'(1) << (64 * c + 5);
    else mask = (288'(1) << (64 * c + 5)) | (288'(1) << (64 * c + 40));
    clear_ecc_log();
    flip_bits(s, cases[c].array, d, mask);
    log_start = dn_log.size();
    rk_advance(4'(1 << s), w.row + 1, 1);

    // the relocation read found it
    if (cases[c].array == 0)
      expect_ecc(cases[c].what, 1, 0, 0, 0, s, 15'({w.bank[4:0], 10'(w.row)}), 1, x);
    else if (cases[c].bits == 1)
      expect_ecc(cases[c].what, 1, 0, 0, 1, s, 15'(((cases[c].array - 1) << 14) | d), 1, x);
    else
      expect_ecc(cases[c].what, 0, 1, 1, 1, s, 15'(((cases[c].array - 1) << 14) | d), 1, x);
    if (cases[c].bits == 2 && !cases[c].dirty) begin
      bit found;
      found = 0;
      for (int i = log_start; i < dn_log.size(); i++)
        if (!dn_log[i].write && dn_log[i].id == MID_REFETCH && dn_log[i].addr[39:6] == x) found = 1;
      if (!found) fail($sformatf("%s: no refetch with ID 0x40", cases[c].what));
    end
    apb_rd(REG_IRQ_STATUS, v);
    if (cases[c].bits == 1 || !cases[c].dirty) begin
      if (!v[IRQ_ECC_CORR] || v[IRQ_ECC_UNCORR])
        fail($sformatf("%s: IRQ_STATUS %08x, expected ECC_CORR alone", cases[c].what, v));
    end

    // moved, and read back
    snapshot();
    w = find_line(x);
    if (!w.found) fail($sformatf("%s: line %09x not resident after its move", cases[c].what, x));
    else if (w.bank * ROWS + w.row == loc && w.epoch == cur_slot)
      fail($sformatf("%s: line %09x did not move", cases[c].what, x));
    if (cases[c].bits == 2 && cases[c].dirty) begin
      expect_resp(rd(0, 8'h21, pa_of(x), 1), SLVERR);
      wait_idle();
      apb_rd(REG_IRQ_STATUS, v);
      if (!v[IRQ_ECC_UNCORR])
        fail($sformatf("%s: IRQ_STATUS %08x after the SLVERR read", cases[c].what, v));
      expect_resp(wr(1, 8'h21, pa_of(x), 1), OKAY);
      wait_idle();
    end
    expect_resp(rd(2, 8'h22, pa_of(x), 1), OKAY);
    wait_idle();
  end
  rk_finish(1);
  foreach (lines[i]) void'(rd(i % PORTS, 8'h23, pa_of(lines[i]), 1));
  finish_test("rekey_ecc");
endtask

// DISPATCH
task automatic run_test_rekey(string name, output bit found);
  found = 1;
  case (name)
    "rekey_rnd": t_rekey_rnd();
    "rekey_refuse": t_rekey_refuse();
    "rekey_reset": t_rekey_reset();
    "rekey_period1": t_rekey_period1();
    "rekey_period_max": t_rekey_period_max();
    "rekey_en_clear": t_rekey_en_clear();
    "rekey_evict_pw": t_rekey_evict_pw();
    "rekey_pw_swap": t_rekey_pw_swap();
    "rekey_pw_after": t_rekey_pw_after();
    "rekey_same_row": t_rekey_same_row();
    "rekey_ecc": t_rekey_ecc();
    "rekey_ce2": t_rekey_ce2();
    "rekey_ce3": t_rekey_ce3();
    "rekey_ce4": t_rekey_ce4();
    "rekey_rv_capture": t_rekey_rv_capture();
    "rekey_fill_race": t_rekey_fill_race();
    "rekey_start_race": t_rekey_start_race();
    default: found = 0;
  endcase
endtask
