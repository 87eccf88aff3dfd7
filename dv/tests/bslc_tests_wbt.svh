// WRITEBACK-TRACKER LINE LOCK
// A dirty line is evicted, cleaned or clean-invalidated while memory holds
// back the B of its write, and requests for the line arrive during the hold.
// Each must wait for the B, so that no read of the line and no second write
// of it reaches memory while the first write is open. Memory runs in reorder
// mode, so a read sent early returns the old contents and a second write is
// applied ahead of the first, and the data checks catch either.
localparam int WBT_HOLD = 150;         // cycles the B stays held once the requests are in
localparam int WBT_TRAFFIC = 80;       // random transactions on other lines during a hold
// Full-line writes to evict one line. A decoupled miss draws its data entry
// over the whole slice, so there it takes about BANKS * ROWS of them.
localparam int WBT_EVICT_LIMIT = (BUILD == 1 ? 8 : 3) * BANKS * ROWS;
localparam int WBT_EVICT_BATCH = BUILD == 1 ? 32 : 8;
localparam int WBT_SLICES = 2;         // slices of the rounds
localparam int WBT_FILL = BANKS * ROWS;  // dirty lines in each of them before the rounds
localparam int WBT_LATENCY = 40;       // memory read and write latency of the rounds

// how the write of a round starts and what then meets it
localparam int WBT_EVICT_READ = 0;     // allocating read miss
localparam int WBT_EVICT_READ_NA = 1;  // non-allocating read miss
localparam int WBT_EVICT_AROUND = 2;   // two non-allocating write misses from two ports
localparam int WBT_EVICT_FULL = 3;     // full-line write that installs, then a second eviction
localparam int WBT_EVICT_PART = 4;     // partial write that fetches, then a second eviction
localparam int WBT_CLEAN = 5;          // read and write hits on the kept line, then an eviction
localparam int WBT_CLEAN_INV = 6;      // read miss and write-around of the removed line
localparam int WBT_CASES = 7;

int wbt_met;                  // requests that arrived while the write of their line was open
int wbt_second;               // second evictions with the B held

function automatic string wbt_case_name(int c);
  case (c)
    WBT_EVICT_READ: return "eviction, read miss";
    WBT_EVICT_READ_NA: return "eviction, non-allocating read miss";
    WBT_EVICT_AROUND: return "eviction, write-arounds";
    WBT_EVICT_FULL: return "eviction, full-line re-install";
    WBT_EVICT_PART: return "eviction, partial write re-install";
    WBT_CLEAN: return "clean, hits";
    default: return "clean-invalidate, read miss and write-around";
  endcase
endfunction

// A miss of this line can replace v. In the skewed build it shares the row
// of v in the bank of v, and in the decoupled build any line of the slice
// can draw the data entry of v.
function automatic la_t wbt_rival(la_t v, where_t w);
  la_t y;
  do y = rand_la(slice_of(v));
  while (y == v || (BUILD != 1 && idf_row(slot_key[cur_slot], tag_of(y), w.bank, ROWS) != w.row));
  return y;
endfunction

function automatic int wbt_next_write(la_t v, int start);
  for (int i = start; i < dn_log.size(); i++)
    if (dn_log[i].write && dn_log[i].id < WBTS && dn_log[i].addr[39:6] == v) return i;
  return -1;
endfunction

// Every upstream request done. Unlike wait_idle this ignores memory, whose B
// of a held line stays open.
task automatic wbt_wait_upstream(int limit = 20000);
  int start;
  bit busy;
  start = int'(cycle);
  do begin
    @(posedge clk);
    busy = live.size() > 0 || pending_cmds > 0;
    for (int p = 0; p < PORTS; p++) if (ar_q[p].size() || aw_q[p].size() || w_q[p].size()) busy = 1;
    if (int'(cycle) - start > limit) begin
      fail($sformatf("requests not finished after %0d cycles, %0d open", limit, live.size()));
      return;
    end
  end while (busy);
endtask

// Full-line writes that can replace v, until the writeback of v is on the
// bus. The index of its AW in dn_log is returned, -1 if v was not evicted.
task automatic wbt_evict(la_t v, output int aw, input int limit = WBT_EVICT_LIMIT);
  int start;
  int sent;
  where_t w;
  start = dn_log.size();
  sent = 0;
  aw = -1;
  snapshot();
  w = find_line(v);
  if (!w.found) return;
  while (sent < limit && aw < 0) begin
    for (int i = 0; i < WBT_EVICT_BATCH; i++)
      void'(wr(i % PORTS, 8'(i % 8), pa_of(wbt_rival(v, w)), 1, 5, INCR, CACHE_WBACK));
    sent += WBT_EVICT_BATCH;
    wbt_wait_upstream();
    aw = wbt_next_write(v, start);
  end
endtask

// requests for v while the B of its write is held
task automatic wbt_requests(int c, la_t v, int round, ref int reqs[$]);
  int p;
  p = round % PORTS;
  case (c)
    WBT_EVICT_READ: reqs.push_back(rd(p, 8'h10, pa_of(v), 1));
    WBT_EVICT_READ_NA: reqs.push_back(rd(p, 8'h10, pa_of(v), 1, 5, INCR, CACHE_WALLOC));
    WBT_EVICT_AROUND: begin
      reqs.push_back(wr(p, 8'h10, pa_of(v) + 8, 2, 3, INCR, CACHE_RALLOC));
      reqs.push_back(wr((p + 1) % PORTS, 8'h11, pa_of(v) + 40, 1, 3, INCR, CACHE_RALLOC));
    end
    WBT_EVICT_FULL: reqs.push_back(wr(p, 8'h10, pa_of(v), 1, 5, INCR, CACHE_WBACK));
    WBT_EVICT_PART: reqs.push_back(wr(p, 8'h10, pa_of(v) + 16, 1, 4, INCR, CACHE_WBACK));
    WBT_CLEAN: begin
      reqs.push_back(rd(p, 8'h10, pa_of(v), 1));
      reqs.push_back(wr((p + 1) % PORTS, 8'h11, pa_of(v) + 4, 3, 2, INCR, CACHE_WBACK));
    end
    default: begin
      reqs.push_back(rd(p, 8'h10, pa_of(v), 1));
      reqs.push_back(wr((p + 1) % PORTS, 8'h11, pa_of(v) + 36, 1, 3, INCR, CACHE_RALLOC));
    end
  endcase
endtask

function automatic bit wbt_all_done(int reqs[$]);
  foreach (reqs[i]) if (!txn[reqs[i]].done) return 0;
  return 1;
endfunction

// Hold the B of the write of v at dn_log index aw for WBT_HOLD cycles with
// traffic around, then check that memory saw nothing else of v and that no
// request for v completed in that time. A line that a request installed
// during the hold is evicted again at once, which only a faulty lock allows.
task automatic wbt_hold(int c, la_t v, int aw, la_t pool[$], int reqs[$], string what);
  longint unsigned t_end;
  int aw2;
  t_end = cycle + WBT_HOLD;
  rnd_traffic(pool, WBT_TRAFFIC);
  while (cycle < t_end && !wbt_all_done(reqs)) @(posedge clk);
  if (c == WBT_EVICT_FULL || c == WBT_EVICT_PART) begin
    where_t w;
    snapshot();
    w = find_line(v);
    if (w.found) begin
      wbt_evict(v, aw2, 512);
      if (aw2 >= 0) wbt_second++;
    end
  end
  while (cycle < t_end) @(posedge clk);

  for (int i = aw + 1; i < dn_log.size(); i++)
    if (dn_log[i].addr[39:6] == v && dn_log[i].id != MID_PASS)
      fail($sformatf("%s: %s of line %09x with ID %02x at %0d while the write at %0d waits for B",
                     what, dn_log[i].write ? "write" : "read", v, dn_log[i].id, dn_log[i].t,
                     dn_log[aw].t));
  foreach (reqs[i]) begin
    if (txn[reqs[i]].done)
      fail($sformatf("%s: request %0d for line %09x done at %0d while the write at %0d waits for B",
                     what, reqs[i], v, txn[reqs[i]].t_done, dn_log[aw].t));
    if (txn[reqs[i]].accepted) wbt_met++;
  end
  dn_b_hold.delete(v);
endtask

task automatic t_wbt_lock();
  la_t pool[$];
  la_t lines[$];
  int rounds;
  int evictions;
  int cleans;
  int ops;
  start_block();
  dn_log_en = 1;
  dn_reorder = 1;
  rnd_noalloc_pct = 10;
  rnd_pt_pct = 5;
  wbt_met = 0;
  wbt_second = 0;
  evictions = 0;
  cleans = 0;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = WBT_CASES;

  // The slices of the rounds are filled, so that nearly every miss there
  // replaces a valid line, and the lines of the rounds are among them.
  for (int i = 0; i < rounds; i++) lines.push_back(rand_la(i % WBT_SLICES));
  install_dirty(lines);
  for (int i = 0; i < WBT_FILL; i++) begin
    la_t l[$];
    for (int s = 0; s < WBT_SLICES; s++) l.push_back(rand_la(s));
    install_dirty(l);
  end
  for (int i = 0; i < 16 * SLICES; i++) pool.push_back(rand_la(i % SLICES));
  install_dirty(pool);
  wait_idle();
  set_backpressure(80);
  dn_jitter = 20;
  for (int m = 0; m < SLICES; m++) begin
    dn_rd_lat[m] = WBT_LATENCY;
    dn_wr_lat[m] = WBT_LATENCY;
  end
  $display("[%0d] wbt_lock: %0d dirty lines in each of %0d slices", cycle, WBT_FILL, WBT_SLICES);

  for (int round = 0; round < rounds; round++) begin
    int c;
    la_t v;
    int aw;
    int reqs[$];
    string what;
    mnt_req_t r;
    la_t none[$];
    where_t w;

    c = round % WBT_CASES;
    v = lines[round];
    what = $sformatf("round %0d (%s, slice %0d)", round, wbt_case_name(c), slice_of(v));

    // the line is dirty with data of its own, written again if traffic evicted it
    snapshot();
    w = find_line(v);
    if (!w.found || !w.dirty) begin
      void'(wr(round % PORTS, 8'h20, pa_of(v), 1, 5, INCR, CACHE_WBACK));
      wbt_wait_upstream();
    end

    // the write of v starts and memory holds its B
    dn_b_hold[v] = 1;
    if (c == WBT_CLEAN || c == WBT_CLEAN_INV) begin
      int first;
      first = dn_log.size();
      r = mnt_req(c == WBT_CLEAN ? MNT_CLEAN : MNT_CLEAN_INV, MNT_RANGE, 0, v, v);
      mnt_start(r, none);
      wait_dn_line(1, v, first, aw, 4000);
      if (aw >= 0) cleans++;
    end else begin
      wbt_evict(v, aw);
      if (aw >= 0) evictions++;
      else fail($sformatf("%s: line %09x not evicted by %0d full-line writes", what, v,
                          WBT_EVICT_LIMIT));
    end
    if (aw < 0) begin
      dn_b_hold.delete(v);
      wait_idle();
      continue;
    end
    $display("[%0d] %s: write of line %09x sent at %0d, B held", cycle, what, v, dn_log[aw].t);

    wbt_requests(c, v, round, reqs);
    wbt_hold(c, v, aw, pool, reqs, what);
    wbt_wait_upstream();
    if (c == WBT_CLEAN || c == WBT_CLEAN_INV) begin
      mnt_wait(r, 20000);
      reg_wr(REG_IRQ_STATUS, 32'h1 << IRQ_MNT_DONE);
    end

    // a second eviction of the re-installed or kept line, then a read miss
    // and a write-around that meet it
    if (c == WBT_EVICT_FULL || c == WBT_EVICT_PART || c == WBT_CLEAN) begin
      int second[$];
      dn_b_hold[v] = 1;
      wbt_evict(v, aw);
      if (aw < 0) begin
        fail($sformatf("%s: line %09x not evicted a second time", what, v));
        dn_b_hold.delete(v);
      end else begin
        evictions++;
        second.push_back(rd((round + 2) % PORTS, 8'h12, pa_of(v), 1));
        second.push_back(wr((round + 3) % PORTS, 8'h13, pa_of(v) + 24, 1, 2, INCR, CACHE_RALLOC));
        wbt_hold(WBT_EVICT_READ, v, aw, pool, second, {what, ", second eviction"});
      end
    end

    // the line reads back with every acknowledged byte, checked when it ends
    void'(rd((round + 1) % PORTS, 8'h14, pa_of(v), 1));
  end
  wait_idle();

  ops = 0;
  for (int m = 0; m < SLICES; m++) ops += int'(dn_reordered[m]);
  $display("wbt_lock: %0d rounds, %0d evictions and %0d cleans with the B held, %0d requests met an open write, %0d second evictions during a hold, %0d downstream transactions reordered",
           rounds, evictions, cleans, wbt_met, wbt_second, ops);
  if (wbt_met == 0) fail("no request for a line arrived while its write was open");
  finish_test("wbt_lock");
endtask

task automatic run_test_wbt(string name, output bit found);
  found = 1;
  case (name)
    "wbt_lock": t_wbt_lock();
    default: found = 0;
  endcase
endtask
