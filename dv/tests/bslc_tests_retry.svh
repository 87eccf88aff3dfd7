// RETRY HOLDER GENERATIONS
// A waiting request names its holder, an MSHR or an older retry entry of its
// line, together with the allocation it waited for. These tests make the
// holder free and at once allocated again for another line, while the
// request is still waiting, so that a wait keyed on the holder alone lasts
// as long as the new allocation.
localparam int RETRY_GEN_MSHR_LIMIT = 400;   // fill of x to the last R beat of its replay
localparam int RETRY_GEN_ENTRY_LIMIT = 300;  // last R beat of e1 to that of e2

// Offsets of the AR of e3 and of the B of v from the release of the fill of
// x, in cycles. Only the AR offsets 5 to 7 with a B at 12 or later reach the
// reused place today, so the sweep leaves room on both sides of them.
localparam int RETRY_GEN_E3_FIRST = -2;
localparam int RETRY_GEN_E3_STEPS = 16;
localparam int RETRY_GEN_B_FIRST = 6;
localparam int RETRY_GEN_B_STEP = 6;
localparam int RETRY_GEN_B_STEPS = 3;

task automatic release_holds();
  dn_rd_hold.delete();
  dn_b_hold.delete();
endtask

task automatic wait_done_until(int s, longint unsigned deadline);
  while (!txn[s].done && cycle < deadline) @(posedge clk);
endtask

// two lines whose rows meet in some bank under the current key
function automatic bit rows_meet(la_t a, la_t b);
  for (int k = 0; k < loop_banks; k++)
    if (idf_row(slot_key[cur_slot], tag_of(a), k, ROWS) ==
        idf_row(slot_key[cur_slot], tag_of(b), k, ROWS))
      return 1;
  return 0;
endfunction

// In each slice a read x2 of x waits for the MSHR of x while every other MSHR
// is held by a fill that memory holds back. The MSHR that the fill of x frees
// goes to one of 40 misses queued behind, so x2 is ready while that MSHR is
// busy again for another line, and must replay at the next MSHR freed. The
// misses queued behind fill in 100 cycles, so x2 must end within
// RETRY_GEN_MSHR_LIMIT cycles of the fill of x.
task automatic t_retry_gen_mshr();
  int worst;
  start_block();
  dn_log_en = 1;
  worst = 0;
  for (int s = 0; s < SLICES; s++) begin
    la_t x;
    la_t slow[$];
    la_t fast[$];
    int first;
    int ix;
    int x2;
    bit [7:0] m;
    longint unsigned freed;
    bit reused;

    x = rand_la(s);
    for (int i = 0; i < MSHRS - 1; i++) slow.push_back(rand_la(s));
    for (int i = 0; i < 40; i++) fast.push_back(rand_la(s));
    dn_rd_lat_line[x].push_back(300);
    foreach (slow[i]) dn_rd_hold[slow[i]] = 1;

    // x, then x2 behind it, then every other MSHR
    first = dn_log.size();
    void'(rd(0, 8'h00, pa_of(x), 1));
    wait_dn_line(0, x, first, ix);
    if (ix < 0) begin
      release_holds();
      break;
    end
    m = dn_log[ix].id;
    x2 = rd(0, 8'h01, pa_of(x), 1);
    wait_cycles(30);
    foreach (slow[i]) void'(rd(1 + i / 32, 8'(i % 8), pa_of(slow[i]), 1));
    wait_dn_reads(slow, first, slow.size());
    foreach (fast[i]) void'(rd(i < 32 ? 3 : 0, 8'(2 + i % 6), pa_of(fast[i]), 1));

    while (!dn_fill_done.exists(x) && cycle < dn_log[ix].t + 2000) @(posedge clk);
    if (!dn_fill_done.exists(x)) begin
      fail($sformatf("slice %0d: the fill of x %09x did not end", s, x));
      release_holds();
      break;
    end
    freed = dn_fill_done[x];
    wait_done_until(x2, freed + RETRY_GEN_MSHR_LIMIT);

    // the MSHR of x on a miss of another line while x2 waited
    reused = 0;
    for (int i = ix + 1; i < dn_log.size(); i++)
      if (dn_log[i].master == s && !dn_log[i].write && dn_log[i].id == m &&
          dn_log[i].addr[39:6] != x && dn_log[i].t > freed &&
          (!txn[x2].done || dn_log[i].t < txn[x2].t_data))
        reused = 1;
    if (!txn[x2].done)
      fail($sformatf("slice %0d: the read of x %09x waiting for MSHR %0d was not done %0d cycles after its fill",
                     s, x, m, RETRY_GEN_MSHR_LIMIT));
    if (!reused)
      fail($sformatf("slice %0d: MSHR %0d of x was not allocated to another line while the read of x waited",
                     s, m));

    foreach (slow[i]) dn_rd_hold.delete(slow[i]);
    wait_txn(x2, 20000);
    if (txn[x2].done) begin
      $display("retry_gen_mshr: slice %0d read of x done %0d cycles after the fill of x, MSHR %0d %s",
               s, txn[x2].t_done - freed, m, reused ? "reused meanwhile" : "not reused");
      if (int'(txn[x2].t_done - freed) > worst) worst = int'(txn[x2].t_done - freed);
    end
    dn_rd_lat_line.delete(x);
    wait_idle();
  end
  $display("retry_gen_mshr: longest wait %0d cycles after the fill, limit %0d", worst,
           RETRY_GEN_MSHR_LIMIT);
  finish_test("retry_gen_mshr");
endtask

// Every MSHR but one is held by fills that memory holds back. A
// non-allocating read holds x, a read e1 of x waits for it, a read e0 of v
// waits for the writeback tracker of a write-around of v, and a read e2 of x
// waits for e1. When the fill of x is let go, e1 takes one free MSHR and a
// read e3 of a held line z, whose row meets a row of x, takes the other and
// then waits in the retry FIFO, maybe in the place that e1 leaves. e0, older
// than e2, is let go by the B of v and takes the MSHR that e3 gives back, so
// e2 waits for an MSHR with its holder gone and its place perhaps reused.
// e2 must end within RETRY_GEN_ENTRY_LIMIT cycles of e1, not wait for z. The
// arrival of e3 and the B of v are swept against the fill of x, because e3
// must be admitted in the cycle or two between the replay of e1 and that of
// e2, and the ports do not show which place a retry entry takes.
task automatic t_retry_gen_entry();
  int worst;
  int contended;
  int late;
  start_block();
  dn_log_en = 1;
  worst = 0;
  contended = 0;
  late = 0;
  for (int c = 0; c < RETRY_GEN_E3_STEPS * RETRY_GEN_B_STEPS; c++) begin
    int d;
    int t;
    int s;
    la_t x;
    la_t v;
    la_t z;
    la_t blocker[$];
    int first;
    int ix;
    int e0;
    int e1;
    int e2;
    int e3;
    int i1;
    int i0;
    longint unsigned t0;
    longint unsigned t_end;

    d = RETRY_GEN_E3_FIRST + c % RETRY_GEN_E3_STEPS;
    t = RETRY_GEN_B_FIRST + RETRY_GEN_B_STEP * (c / RETRY_GEN_E3_STEPS);
    s = c % SLICES;
    x = rand_la(s);
    v = rand_la(s);
    do z = rand_la(s); while (!rows_meet(x, z));
    blocker.push_back(z);
    for (int i = 1; i < MSHRS - 2; i++) blocker.push_back(rand_la(s));
    dn_rd_hold[x] = 1;
    dn_rd_lat_line[x].push_back(60);
    dn_b_hold[v] = 1;
    foreach (blocker[i]) dn_rd_hold[blocker[i]] = 1;

    // x, e1, the write-around of v, e0, e2, then the blockers
    first = dn_log.size();
    void'(rd(0, 8'h00, pa_of(x), 1, 5, INCR, CACHE_WALLOC));
    wait_dn_line(0, x, first, ix);
    if (ix < 0) begin
      release_holds();
      break;
    end
    e1 = rd(0, 8'h01, pa_of(x), 1);
    wait_cycles(30);
    void'(wr(1, 8'h00, pa_of(v), 1, 5, INCR, CACHE_RALLOC));
    wait_dn_line(1, v, first, i0);
    if (i0 < 0) begin
      release_holds();
      break;
    end
    wait_cycles(10);
    e0 = rd(1, 8'h01, pa_of(v), 1);
    wait_cycles(30);
    e2 = rd(0, 8'h02, pa_of(x), 1);
    wait_cycles(30);
    foreach (blocker[i]) void'(rd(2 + i / 31, 8'(i % 8), pa_of(blocker[i]), 1));
    wait_dn_reads(blocker, first, blocker.size());
    wait_cycles(4);

    // the fill of x at t0, e3 at t0 + d and the B of v at t0 + t
    t0 = cycle + 16;
    t_end = t0 + longint'(d > t ? (d > 0 ? d : 0) : (t > 0 ? t : 0));
    e3 = 0;
    while (cycle <= t_end) begin
      if (cycle == t0) dn_rd_hold.delete(x);
      if (cycle == t0 + longint'(t)) dn_b_hold.delete(v);
      if (cycle == t0 + longint'(d)) e3 = rd(1, 8'h02, pa_of(z), 1);
      @(posedge clk);
    end
    wait_done_until(e1, t0 + 2000);
    if (!txn[e1].done) begin
      fail($sformatf("case %0d (e3 %0d, B %0d): e1 of x %09x not done", c, d, t, x));
      release_holds();
      break;
    end
    wait_done_until(e2, txn[e1].t_done + RETRY_GEN_ENTRY_LIMIT);

    // e0 fetched v while the fill of e1 was open, so e2 found no free MSHR
    i1 = find_dn_line(0, x, ix + 1);
    i0 = find_dn_line(0, v, first);
    if (i1 >= 0 && i0 >= 0 && dn_log[i0].t > dn_log[i1].t && dn_log[i0].t < txn[e1].t_done)
      contended++;
    if (!txn[e2].done) begin
      late++;
      fail($sformatf("case %0d (e3 %0d, B %0d): e2 of x %09x not done %0d cycles after e1",
                     c, d, t, x, RETRY_GEN_ENTRY_LIMIT));
    end

    foreach (blocker[i]) dn_rd_hold.delete(blocker[i]);
    dn_b_hold.delete(v);
    wait_txn(e2, 20000);
    if (txn[e2].done && int'(txn[e2].t_done - txn[e1].t_done) > worst)
      worst = int'(txn[e2].t_done - txn[e1].t_done);
    dn_rd_lat_line.delete(x);
    wait_idle();
  end
  $display("retry_gen_entry: %0d cases, %0d with e0 fetching during the fill of e1, %0d late, longest e1 to e2 %0d cycles, limit %0d",
           RETRY_GEN_E3_STEPS * RETRY_GEN_B_STEPS, contended, late, worst, RETRY_GEN_ENTRY_LIMIT);
  if (contended == 0) fail("e0 never took an MSHR while the fill of e1 was open");
  finish_test("retry_gen_entry");
endtask

task automatic run_test_retry(string name, output bit found);
  found = 1;
  case (name)
    "retry_gen_mshr": t_retry_gen_mshr();
    "retry_gen_entry": t_retry_gen_entry();
    default: found = 0;
  endcase
endtask
