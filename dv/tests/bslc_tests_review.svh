// MEMORY MODEL ACCESS
// A hierarchical name cannot take a variable generate index, so each knob goes
// through a case over the four memory models.
task automatic mem_hold(int m, bit on);
  case (m)
    0: g_mst[0].u_mem.r_hold = on;
    1: g_mst[1].u_mem.r_hold = on;
    2: g_mst[2].u_mem.r_hold = on;
    default: g_mst[3].u_mem.r_hold = on;
  endcase
endtask

task automatic mem_interleave(int m, int pct);
  case (m)
    0: g_mst[0].u_mem.r_interleave_pct = pct;
    1: g_mst[1].u_mem.r_interleave_pct = pct;
    2: g_mst[2].u_mem.r_interleave_pct = pct;
    default: g_mst[3].u_mem.r_interleave_pct = pct;
  endcase
endtask

task automatic mem_log_start(int m);
  case (m)
    0: begin
      g_mst[0].u_mem.r_log.delete();
      g_mst[0].u_mem.r_log_en = 1;
    end
    1: begin
      g_mst[1].u_mem.r_log.delete();
      g_mst[1].u_mem.r_log_en = 1;
    end
    2: begin
      g_mst[2].u_mem.r_log.delete();
      g_mst[2].u_mem.r_log_en = 1;
    end
    default: begin
      g_mst[3].u_mem.r_log.delete();
      g_mst[3].u_mem.r_log_en = 1;
    end
  endcase
endtask

typedef struct {
  la_t la;
  int beat;
} dn_beat_t;

// R beats sent by memory model m since mem_log_start, slice reads only
task automatic mem_log_take(int m, output dn_beat_t beats[$]);
  beats.delete();
  case (m)
    0: begin
      foreach (g_mst[0].u_mem.r_log[i])
        if (g_mst[0].u_mem.r_log[i].id != MID_PASS)
          beats.push_back('{g_mst[0].u_mem.r_log[i].addr[39:6], g_mst[0].u_mem.r_log[i].beat});
      g_mst[0].u_mem.r_log_en = 0;
    end
    1: begin
      foreach (g_mst[1].u_mem.r_log[i])
        if (g_mst[1].u_mem.r_log[i].id != MID_PASS)
          beats.push_back('{g_mst[1].u_mem.r_log[i].addr[39:6], g_mst[1].u_mem.r_log[i].beat});
      g_mst[1].u_mem.r_log_en = 0;
    end
    2: begin
      foreach (g_mst[2].u_mem.r_log[i])
        if (g_mst[2].u_mem.r_log[i].id != MID_PASS)
          beats.push_back('{g_mst[2].u_mem.r_log[i].addr[39:6], g_mst[2].u_mem.r_log[i].beat});
      g_mst[2].u_mem.r_log_en = 0;
    end
    default: begin
      foreach (g_mst[3].u_mem.r_log[i])
        if (g_mst[3].u_mem.r_log[i].id != MID_PASS)
          beats.push_back('{g_mst[3].u_mem.r_log[i].addr[39:6], g_mst[3].u_mem.r_log[i].beat});
      g_mst[3].u_mem.r_log_en = 0;
    end
  endcase
endtask

// pass-through beats between two slice beats in the log of model m
function automatic int mem_log_mixed(int m);
  int n;
  bit slice_seen;
  bit pass_after;
  n = 0;
  slice_seen = 0;
  pass_after = 0;
  case (m)
    0: foreach (g_mst[0].u_mem.r_log[i]) begin
      if (g_mst[0].u_mem.r_log[i].id == MID_PASS) pass_after = slice_seen;
      else begin
        if (pass_after) n++;
        slice_seen = 1;
        pass_after = 0;
      end
    end
    1: foreach (g_mst[1].u_mem.r_log[i]) begin
      if (g_mst[1].u_mem.r_log[i].id == MID_PASS) pass_after = slice_seen;
      else begin
        if (pass_after) n++;
        slice_seen = 1;
        pass_after = 0;
      end
    end
    2: foreach (g_mst[2].u_mem.r_log[i]) begin
      if (g_mst[2].u_mem.r_log[i].id == MID_PASS) pass_after = slice_seen;
      else begin
        if (pass_after) n++;
        slice_seen = 1;
        pass_after = 0;
      end
    end
    default: foreach (g_mst[3].u_mem.r_log[i]) begin
      if (g_mst[3].u_mem.r_log[i].id == MID_PASS) pass_after = slice_seen;
      else begin
        if (pass_after) n++;
        slice_seen = 1;
        pass_after = 0;
      end
    end
  endcase
  return n;
endfunction

// reads held in model m whose latency has run out
function automatic int mem_ready_reads(int m);
  int n;
  n = 0;
  case (m)
    0: foreach (g_mst[0].u_mem.rd_pend[i]) if (g_mst[0].u_mem.rd_pend[i].t_ready <= cycle) n++;
    1: foreach (g_mst[1].u_mem.rd_pend[i]) if (g_mst[1].u_mem.rd_pend[i].t_ready <= cycle) n++;
    2: foreach (g_mst[2].u_mem.rd_pend[i]) if (g_mst[2].u_mem.rd_pend[i].t_ready <= cycle) n++;
    default:
      foreach (g_mst[3].u_mem.rd_pend[i]) if (g_mst[3].u_mem.rd_pend[i].t_ready <= cycle) n++;
  endcase
  return n;
endfunction

task automatic mem_wait_ready(int m, int count, string what);
  int start;
  start = int'(cycle);
  while (mem_ready_reads(m) < count) begin
    @(posedge clk);
    if (int'(cycle) - start > 800) begin
      fail($sformatf("%s: %0d of %0d reads ready at memory %0d after 800 cycles", what,
                     mem_ready_reads(m), count, m));
      return;
    end
  end
endtask

function automatic bit resident(la_t la);
  where_t w;
  w = find_line(la);
  return w.found;
endfunction

// REGISTERS OF THE REVIEW CASES
localparam int STATUS_TRANSITION = 2;

// DOWNSTREAM R INTERLEAVING
// Two slice reads are held at memory until both are ready, then sent as beat 0
// of one, beat 0 of the other and both second beats.
task automatic interleave_pair(int m, int kind);
  la_t a;
  la_t b;
  int sa;
  int sb;
  bit [31:0] reads0;
  dn_beat_t beats[$];
  string what;
  what = $sformatf("interleave pair on master %0d, kind %0d", m, kind);
  a = rand_la(m);
  do b = rand_la(m); while (b == a);
  mem_hold(m, 1);
  mem_interleave(m, 100);
  mem_log_start(m);
  case (kind)
    0: begin
      sa = rd(0, 8'h11, pa_of(a), 1);
      sb = rd(1, 8'h12, pa_of(b), 1);
    end
    1: begin
      sa = wr(2, 8'h13, pa_of(a), 1, 5, INCR, CACHE_WBACK, 0, 1);
      wstrb[sa][1][31] = 1'b0;
      sb = rd(3, 8'h14, pa_of(b), 1);
    end
    default: begin
      sa = rd(0, 8'h15, pa_of(a), 1);
      sb = rd(0, 8'h16, pa_of(b), 1, 5, INCR, CACHE_WALLOC);
      no_alloc[b] = 1;
    end
  endcase
  expect_resp(sa, OKAY);
  expect_resp(sb, OKAY);
  mem_wait_ready(m, 2, what);
  mem_hold(m, 0);
  wait_idle();
  mem_log_take(m, beats);
  mem_interleave(m, -1);
  if (beats.size() != 4 || beats[0].beat != 0 || beats[1].beat != 0 || beats[0].la == beats[1].la ||
      beats[2].la != beats[0].la || beats[2].beat != 1 || beats[3].la != beats[1].la ||
      beats[3].beat != 1)
    fail($sformatf("%s: memory did not send the beats as A0 B0 A1 B1 (%0d beats)", what,
                   beats.size()));

  // the allocated lines now hit
  snapshot();
  if (!resident(a)) fail($sformatf("%s: line %09x not installed", what, a));
  if (kind != 2 && !resident(b)) fail($sformatf("%s: line %09x not installed", what, b));
  if (kind == 2 && resident(b)) fail($sformatf("%s: non-allocating line %09x installed", what, b));
  reads0 = dn_reads();
  expect_resp(rd(1, 8'h17, pa_of(a), 1), OKAY);
  if (kind != 2) expect_resp(rd(2, 8'h18, pa_of(b), 1), OKAY);
  wait_idle();
  if (dn_reads() != reads0) fail($sformatf("%s: a read of an installed line went to memory", what));
endtask

task automatic t_dn_interleave();
  la_t lines[$];
  la_t page;
  int m;
  start_block();
  for (int round = 0; round < 12; round++) interleave_pair(round % SLICES, round / SLICES);

  // sixteen fills of one slice, every beat moving to another read
  m = 2;
  for (int i = 0; i < 16; i++) lines.push_back(rand_la(m));
  mem_hold(m, 1);
  mem_interleave(m, 100);
  foreach (lines[i]) begin
    if (i % 3 == 2) begin
      int s;
      s = wr(i % PORTS, 8'(i), pa_of(lines[i]), 1, 5, INCR, CACHE_WBACK, 0, 1);
      wstrb[s][0][5] = 1'b0;
    end else void'(rd(i % PORTS, 8'(i), pa_of(lines[i]), 1));
  end
  mem_wait_ready(m, 16, "sixteen fills");
  mem_hold(m, 0);
  wait_idle();
  mem_interleave(m, -1);
  foreach (lines[i]) void'(rd((i + 1) % PORTS, 8'(i), pa_of(lines[i]), 1));
  wait_idle();

  // fills interleaved with an 8-beat pass-through read on the same master
  m = 1;
  page = pt_la() & ~34'h3;
  for (int i = 0; i < 4; i++) no_alloc[page + i] = 1;
  mem_log_start(m);
  mem_hold(m, 1);
  mem_interleave(m, 100);
  void'(rd(m, 8'h20, pa_of(page), 7, 5, INCR, CACHE_NOALLOC));
  lines.delete();
  for (int i = 0; i < 3; i++) begin
    lines.push_back(rand_la(m));
    void'(rd((m + 1 + i) % PORTS, 8'h21, pa_of(lines[i]), 1));
  end
  mem_wait_ready(m, 4, "fills beside a pass-through read");
  mem_hold(m, 0);
  wait_idle();
  if (mem_log_mixed(m) == 0) fail("no fill beat was sent between pass-through beats");
  mem_interleave(m, -1);
  foreach (lines[i]) void'(rd(m, 8'h22, pa_of(lines[i]), 1));
  finish_test("dn_interleave");
endtask

// reads of resident lines spread over the ports, enough to back up the data
// pipeline of their slice
task automatic flood_reads(la_t lines[$], int count, bit [7:0] id, int skip_port = -1);
  int p;
  p = 0;
  for (int i = 0; i < count; i++) begin
    p = (p + 1) % PORTS;
    if (p == skip_port) p = (p + 1) % PORTS;
    void'(rd(p, id + 8'(i % 4), pa_of(lines[$urandom_range(lines.size() - 1)]), 1));
  end
endtask

// CORRECTION WRITE-BACK AGAINST A NEWER LINE
// Every candidate location of a full-line write miss holds a dirty line with a
// single-bit data error, so whichever victim is drawn has one. Mode 0 runs the
// write alone, mode 1 puts read hits of the slice right behind it and mode 2
// issues it into a data pipeline that read hits have backed up.
task automatic corr_wb_round(int s, int round, ref bit flipped[int]);
  la_t n;
  la_t cand[BANKS];
  int tries;
  bit ok;
  int victim;
  int sn;
  int e;
  bit [31:0] v;
  string seen;
  e = (keys_taken.size() - 1) % 2;
  tries = 0;
  do begin
    n = rand_la(s);
    snapshot();
    ok = !resident(n);
    for (int b = 0; b < loop_banks && ok; b++) begin
      int r;
      bit [45:0] word;
      r = idf_row(slot_key[e], tag_of(n), b, ROWS);
      word = tag_img[s][b][r];
      if (!word[38] || !word[37] || flipped.exists(b * ROWS + r)) ok = 0;
      else cand[b] = la_of(s, word[31:0]);
    end
    tries++;
  end while (!ok && tries < 500);
  if (!ok) begin
    fail($sformatf("correction write-back round %0d: no line with 16 dirty candidates", round));
    return;
  end

  clear_ecc_log();
  for (int b = 0; b < BANKS; b++) begin
    int d;
    d = b * ROWS + idf_row(slot_key[e], tag_of(n), b, ROWS);
    flipped[d] = 1;
    flip_bits(s, 1 + round % 2, d, 288'(1) << (64 * (round % 4) + $urandom_range(63)));
  end
  // resident lines of the slice away from the candidates, for the read hits
  begin
    la_t others[$];
    bit [45:0] word;
    for (int b = 0; b < loop_banks; b++)
      for (int r = 0; r < loop_rows; r++) begin
        word = tag_img[s][b][r];
        if (word[38] && !flipped.exists(b * ROWS + r)) others.push_back(la_of(s, word[31:0]));
      end
    dn_log.delete();
    if (round % 3 == 2) begin
      flood_reads(others, 96, 8'h34);
      wait_cycles(40);
    end
    sn = wr(round % PORTS, 8'h30, pa_of(n), 1);
    expect_resp(sn, OKAY);
    if (round % 3 != 0) begin
      for (int i = 0; i < 1000 && !txn[sn].accepted; i++) @(posedge clk);
      flood_reads(others, 48, 8'h38);
    end
  end
  wait_idle();

  snapshot();
  if (!resident(n)) fail($sformatf("correction write-back round %0d: line %09x not installed", round, n));
  victim = -1;
  for (int b = 0; b < BANKS; b++) begin
    if (resident(cand[b])) continue;
    if (victim >= 0)
      fail($sformatf("correction write-back round %0d: lines %09x and %09x both left", round,
                     cand[victim], cand[b]));
    victim = b;
  end
  if (victim < 0) begin
    fail($sformatf("correction write-back round %0d: no candidate of %09x was evicted", round, n));
    return;
  end

  // the victim's corrected data reached memory, the new line holds the write
  begin
    bit written;
    written = 0;
    foreach (dn_log[i]) if (dn_log[i].write && dn_log[i].addr[39:6] == cand[victim]) written = 1;
    if (!written)
      fail($sformatf("correction write-back round %0d: dirty victim %09x not written back", round,
                     cand[victim]));
  end
  for (int k = 0; k < LINE_BYTES; k++) begin
    if (!final_ok({cand[victim], k[5:0]}, mem_line(cand[victim])[8*k+:8], seen)) begin
      fail($sformatf("correction write-back round %0d: victim %09x byte %0d in memory %02x, allowed %s",
                     round, cand[victim], k, mem_line(cand[victim])[8*k+:8], seen));
      break;
    end
  end
  apb_rd(REG_IRQ_STATUS, v);
  if (!v[IRQ_ECC_CORR])
    fail($sformatf("correction write-back round %0d: IRQ_STATUS %08x lacks ECC_CORR", round, v));
  expect_resp(rd((round + 1) % PORTS, 8'h31, pa_of(n), 1), OKAY);
  expect_resp(rd((round + 2) % PORTS, 8'h32, pa_of(cand[victim]), 1), OKAY);
  wait_idle();
endtask

task automatic t_corr_wb();
  la_t pool[$];
  bit flipped[int];
  int s;
  start_block();
  dn_log_en = 1;
  s = 1;
  for (int i = 0; i < 2 * BANKS * ROWS; i++) pool.push_back(rand_la(s));
  install_dirty(pool);
  wait_idle();
  for (int round = 0; round < 9; round++) corr_wb_round(s, round, flipped);
  finish_test("corr_wb");
endtask

// CLEAN LINE REFETCH AGAINST A FULL-LINE WRITE
// The read's data op finds the double flip and the line is refetched while the
// full-line write waits behind it. Memory answers the refetch after 300 cycles,
// so a refetch landing over the write would leave stale data. Read hits of the
// slice run beside the pair in modes 1 and 2 as in corr_wb.
task automatic t_refetch_full();
  la_t warm [SLICES][$];
  start_block();
  dn_log_en = 1;
  for (int sl = 0; sl < SLICES; sl++) begin
    for (int i = 0; i < 64; i++) warm[sl].push_back(rand_la(sl));
    install_clean(warm[sl]);
  end
  wait_idle();
  foreach (dn_rd_lat[m]) dn_rd_lat[m] = 300;
  for (int round = 0; round < 12; round++) begin
    la_t x;
    where_t w;
    int s0;
    int s1;
    int p0;
    int p1;
    int first;
    bit refetched;
    x = rand_la();
    void'(rd(0, 1, pa_of(x), 1));
    wait_idle();
    locate(x, w);
    clear_ecc_log();
    flip_bits(slice_of(x), 1 + round % 2, w.dent,
              (288'(1) << (64 * (round % 4) + 3)) | (288'(1) << (64 * (round % 4) + 40)));
    first = dn_log.size();
    // the read must reach the slice first, so with traffic beside it both
    // requests come from one port and the reads from the others
    p0 = round % PORTS;
    p1 = round % 3 == 0 && round % 2 ? (p0 + 1) % PORTS : p0;
    if (round % 3 == 2) begin
      flood_reads(warm[slice_of(x)], 96, 8'h44, p0);
      wait_cycles(40);
    end
    s0 = rd(p0, 8'h40, pa_of(x), 1);
    expect_resp(s0, OKAY);
    for (int i = 0; i < 1000 && !txn[s0].accepted; i++) @(posedge clk);
    wait_cycles(round % 4);
    s1 = wr(p1, 8'h41, pa_of(x), 1);
    expect_resp(s1, OKAY);
    if (round % 3 == 1) flood_reads(warm[slice_of(x)], 48, 8'h48, p0);
    wait_idle();
    refetched = 0;
    for (int i = first; i < dn_log.size(); i++)
      if (!dn_log[i].write && dn_log[i].id == MID_REFETCH && dn_log[i].addr[39:6] == x) refetched = 1;
    if (!refetched) fail($sformatf("refetch round %0d: no refetch of %09x took place", round, x));
    expect_resp(rd((p1 + 1) % PORTS, 8'h42, pa_of(x), 1), OKAY);
    wait_idle();
  end
  foreach (dn_rd_lat[m]) dn_rd_lat[m] = 100;
  finish_test("refetch_full");
endtask

// PASS-THROUGH READS BESIDE A CACHEABLE READ ON ONE PORT
// Port 0 keeps 31 pass-through reads of 8 beats open, 124 of the 128 reorder
// lines, and one cacheable read. Once a pass-through read has sent its last
// beat, R may turn to the cacheable read, so a fair port makes it wait for at
// most two of them (16 beats). A miss also waits at memory behind at most eight
// pass-through bursts (64 beats) and the 100-cycle latency. With the 24-cycle
// hit latency and pipeline slack this gives the bound of 300 cycles. Ports 1 to
// 3 read hits of slice 0 throughout, first without the pass-through reads to
// set their rate.
localparam int PT_BLOCK_BOUND = 300;
localparam int PT_BLOCK_OPEN = 31;
localparam int PT_OTHER_GAP = 200;      // cycles between two completions of one port
localparam int PT_OTHER_SHARE = 50;     // percent of the rate without pass-through reads
localparam int PT_STREAM_BUSY = 70;     // percent of cycles with a beat on master 0 R

bit pt_stream_on;
bit pt_other_on;
int pt_stream_open;
longint unsigned pt_stream_reads;
longint unsigned pt_other_done [PORTS];
longint unsigned pt_other_gap [PORTS];

task automatic pt_stream();
  int open[$];
  int n;
  n = 0;
  while (pt_stream_on) begin
    for (int i = open.size() - 1; i >= 0; i--) if (txn[open[i]].done) open.delete(i);
    while (open.size() < PT_BLOCK_OPEN) begin
      la_t page;
      page = pt_la() & ~34'h3;
      for (int i = 0; i < 4; i++) no_alloc[page + i] = 1;
      open.push_back(rd(0, 8'h20 + 8'(n % 8), pa_of(page), 7, 5, INCR,
                        n % 2 ? CACHE_DEVICE : CACHE_NOALLOC));
      n++;
      pt_stream_reads++;
    end
    pt_stream_open = open.size();
    @(posedge clk);
  end
endtask

// one port reading resident lines, 8 open
task automatic pt_other(int p, la_t hot[$]);
  int open[$];
  longint unsigned last;
  last = cycle;
  while (pt_other_on) begin
    for (int i = open.size() - 1; i >= 0; i--)
      if (txn[open[i]].done) begin
        pt_other_done[p]++;
        if (cycle - last > pt_other_gap[p]) pt_other_gap[p] = cycle - last;
        last = cycle;
        open.delete(i);
      end
    while (open.size() < 8)
      open.push_back(rd(p, 8'(open.size()), pa_of(hot[$urandom_range(hot.size() - 1)]), 1));
    @(posedge clk);
  end
endtask

task automatic pt_other_clear();
  foreach (pt_other_done[p]) begin
    pt_other_done[p] = 0;
    pt_other_gap[p] = 0;
  end
endtask

task automatic t_pt_block();
  la_t hot[$];
  la_t far[$];
  longint unsigned t_start;
  longint unsigned alone [PORTS];
  longint unsigned alone_cycles;
  longint unsigned busy0;
  real busy;
  int worst;
  start_block();
  for (int i = 0; i < 128; i++) hot.push_back(rand_la(0));
  for (int i = 0; i < 16; i++) far.push_back(rand_la(3));
  install_dirty(hot);
  install_dirty(far);
  wait_idle();

  // rate of ports 1 to 3 alone
  pt_other_on = 1;
  fork
    pt_other(1, hot);
    pt_other(2, hot);
    pt_other(3, hot);
  join_none
  wait_cycles(300);
  pt_other_clear();
  t_start = cycle;
  wait_cycles(2000);
  alone_cycles = cycle - t_start;
  foreach (alone[p]) alone[p] = pt_other_done[p];

  // the same beside the pass-through stream of port 0
  pt_stream_on = 1;
  fork
    pt_stream();
  join_none
  wait_cycles(600);
  pt_other_clear();
  t_start = cycle;
  busy0 = dn_r_busy[0];
  worst = 0;
  for (int k = 0; k < 12; k++) begin
    int s;
    la_t la;
    // hits and misses, in the slice that shares master 0 and in another
    case (k % 4)
      0: la = hot[$urandom_range(hot.size() - 1)];
      1: la = rand_la(0);
      2: la = far[$urandom_range(far.size() - 1)];
      default: la = rand_la(3);
    endcase
    while (pt_stream_open < PT_BLOCK_OPEN) @(posedge clk);
    s = rd(0, 8'h01, pa_of(la), 1);
    expect_resp(s, OKAY);
    wait_txn(s, 20 * PT_BLOCK_BOUND);
    if (!txn[s].done) break;
    if (int'(txn[s].t_done - txn[s].t_addr) > worst) worst = int'(txn[s].t_done - txn[s].t_addr);
    if (txn[s].t_done - txn[s].t_addr > PT_BLOCK_BOUND)
      fail($sformatf("cacheable read of %09x took %0d cycles beside %0d pass-through reads, bound %0d",
                     la, txn[s].t_done - txn[s].t_addr, PT_BLOCK_OPEN, PT_BLOCK_BOUND));
    wait_cycles(100);
  end
  busy = 100.0 * real'(dn_r_busy[0] - busy0) / real'(cycle - t_start);
  pt_stream_on = 0;
  pt_other_on = 0;
  $display("pt_block: %0d pass-through reads, master 0 R busy %0.1f%%, worst cacheable read %0d cycles, bound %0d",
           pt_stream_reads, busy, worst, PT_BLOCK_BOUND);
  if (busy < real'(PT_STREAM_BUSY))
    fail($sformatf("master 0 R busy %0.1f%%, the pass-through stream must keep it above %0d%%",
                   busy, PT_STREAM_BUSY));

  for (int p = 1; p < PORTS; p++) begin
    real rate;
    real base;
    rate = real'(pt_other_done[p]) / real'(cycle - t_start);
    base = real'(alone[p]) / real'(alone_cycles);
    $display("pt_block: port %0d %0.3f reads/cycle beside the stream, %0.3f alone, longest gap %0d",
             p, rate, base, pt_other_gap[p]);
    if (100.0 * rate < real'(PT_OTHER_SHARE) * base || pt_other_gap[p] > PT_OTHER_GAP)
      fail($sformatf("port %0d reads of slice 0 held up by the pass-through reads of port 0: %0.3f reads/cycle against %0.3f alone, gap %0d cycles (bound %0d)",
                     p, rate, base, pt_other_gap[p], PT_OTHER_GAP));
  end
  finish_test("pt_block");
endtask

// LOST DIRTY DATA
task automatic loss_expect(int s, bit set, string what);
  bit [31:0] v;
  apb_rd(REG_LOSS, v);
  if (v[s] != set) fail($sformatf("%s: LOSS reads %08x, bit %0d expected %0d", what, v, s, set));
endtask

// a read miss of a fresh line in the slice, served from memory and installed
task automatic loss_fresh_read(int s, string what);
  la_t f;
  f = rand_la(s);
  expect_resp(rd(3, 8'h50, pa_of(f), 1), OKAY);
  wait_idle();
  snapshot();
  if (!resident(f)) fail($sformatf("%s: read miss of %09x not installed", what, f));
endtask

// While the flag is set, read misses and partial-write misses of the slice fail
// and are not installed. Full-line writes, hits and other slices are served.
task automatic loss_while_set(int s, string what);
  la_t f;
  la_t g;
  la_t h;
  la_t o;
  int sg;
  f = rand_la(s);
  g = rand_la(s);
  h = rand_la(s);
  o = rand_la(s ^ 1);
  expect_resp(rd(3, 8'h56, pa_of(f), 1), SLVERR);
  sg = wr(0, 8'h57, pa_of(g), 1, 5, INCR, CACHE_WBACK, 0, 1);
  wstrb[sg][0][0] = 1'b0;
  expect_resp(sg, SLVERR);
  expect_resp(wr(1, 8'h58, pa_of(h), 1), OKAY);
  expect_resp(rd(2, 8'h59, pa_of(o), 1), OKAY);
  wait_idle();
  expect_resp(rd(2, 8'h5A, pa_of(h), 1), OKAY);
  wait_idle();
  snapshot();
  if (resident(f)) fail($sformatf("%s: read miss %09x installed while LOSS is set", what, f));
  if (resident(g)) fail($sformatf("%s: partial write miss %09x installed while LOSS is set", what, g));
  if (mem_line(g) != init_line(g))
    fail($sformatf("%s: partial write miss %09x reached memory while LOSS is set", what, g));
  if (!resident(h)) fail($sformatf("%s: full-line write %09x not installed", what, h));
  if (!resident(o)) fail($sformatf("%s: read miss %09x of slice %0d not installed", what, o, s ^ 1));
  loss_expect(s, 1, what);
endtask

// Nine dirty lines with double flips are evicted. Eight fill the poisoned-line
// table and the ninth sets the slice's flag.
task automatic t_loss_ovf();
  la_t d[$];
  int s;
  int gone;
  int slverr;
  int reads[$];
  bit [31:0] v;
  start_block();
  apb_wr(REG_IRQ_ENABLE, 32'h7F);
  s = 2;
  for (int i = 0; i < 9; i++) d.push_back(rand_la(s));
  install_dirty(d);
  wait_idle();
  foreach (d[i]) begin
    where_t w;
    locate(d[i], w);
    flip_bits(s, 1 + i % 2, w.dent,
              (288'(1) << (64 * (i % 4) + 7)) | (288'(1) << (64 * (i % 4) + 21)));
    lost[d[i]] = 1;
  end
  clear_ecc_log();
  loss_expect(s, 0, "before the evictions");

  // evict one at a time, the flag stays clear while the table has room
  foreach (d[i]) begin
    snapshot();
    if (resident(d[i])) evict(d[i]);
    snapshot();
    gone = 0;
    foreach (d[j]) if (!resident(d[j])) gone++;
    if (gone < 9) loss_expect(s, 0, $sformatf("%0d poisoned victims", gone));
  end
  loss_expect(s, 1, "nine poisoned victims");
  apb_rd(REG_IRQ_STATUS, v);
  if (!v[IRQ_ECC_UNCORR] || !v[IRQ_POISON_OVF])
    fail($sformatf("nine poisoned victims: IRQ_STATUS %08x, expected ECC_UNCORR and POISON_OVF", v));
  if (!irq) fail("nine poisoned victims: irq low");
  for (int p = 0; p < SLICES; p++) if (p != s) loss_expect(p, 0, "other slices");

  // no lost line reads back as OKAY, whichever one missed the table
  foreach (d[i]) expect_resp(rd(i % PORTS, 8'h51, pa_of(d[i]), 1), SLVERR);
  wait_idle();

  loss_while_set(s, "nine poisoned victims");

  // clearing the flag serves read misses again, the eight listed lines still fail
  apb_wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  apb_wr(REG_LOSS, 32'(1) << s);
  loss_expect(s, 0, "after the clear");
  loss_fresh_read(s, "after the clear");
  foreach (d[i]) begin
    reads.push_back(rd(i % PORTS, 8'h55, pa_of(d[i]), 1));
    txn[reads[i]].exp_mode = EXP_ANY;
  end
  wait_idle();
  slverr = 0;
  foreach (reads[i]) if (txn[reads[i]].resp == SLVERR) slverr++;
  if (slverr != 8)
    fail($sformatf("after the clear: %0d of the nine lost lines read SLVERR, the table holds 8",
                   slverr));
  loss_expect(s, 0, "after the reads");
  finish_test("loss_ovf");
endtask

// An uncorrectable tag entry of a dirty line is found by the lookup of another
// line that shares its row, so the lost line itself is read only afterwards.
task automatic t_loss_tag();
  la_t x;
  la_t y;
  where_t w;
  int s;
  int e;
  bit [31:0] v;
  start_block();
  apb_wr(REG_IRQ_ENABLE, 32'h7F);
  s = 3;
  e = (keys_taken.size() - 1) % 2;
  x = rand_la(s);
  expect_resp(wr(0, 8'h60, pa_of(x), 1), OKAY);
  wait_idle();
  locate(x, w);
  do y = rand_la(s); while (idf_row(slot_key[e], tag_of(y), w.bank, ROWS) != w.row || y == x);
  clear_ecc_log();
  loss_expect(s, 0, "before the tag error");
  flip_bits(s, 0, w.bank * ROWS + w.row, (288'(1) << 4) | (288'(1) << 23));
  lost[x] = 1;
  txn[rd(1, 8'h61, pa_of(y), 1)].exp_mode = EXP_ANY;
  wait_idle();
  loss_expect(s, 1, "uncorrectable tag of a dirty line");
  apb_rd(REG_IRQ_STATUS, v);
  if (!v[IRQ_ECC_UNCORR])
    fail($sformatf("uncorrectable tag of a dirty line: IRQ_STATUS %08x lacks ECC_UNCORR", v));
  expect_resp(rd(2, 8'h62, pa_of(x), 1), SLVERR);
  wait_idle();
  loss_while_set(s, "uncorrectable tag of a dirty line");

  apb_wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  apb_wr(REG_LOSS, 32'(1) << s);
  loss_expect(s, 0, "after the clear");
  loss_fresh_read(s, "after the clear");
  expect_resp(rd(0, 8'h63, pa_of(x), 1), OKAY);
  wait_idle();
  finish_test("loss_tag");
endtask

// REKEYING UNDER TRAFFIC
bit feed_on;

// single-line reads over the working set, keeping every port's queue full
task automatic feed_reads(la_t ws[$]);
  while (feed_on) begin
    for (int p = 0; p < PORTS; p++)
      while (ar_q[p].size() < 32)
        void'(rd(p, 8'($urandom_range(15)), pa_of(ws[$urandom_range(ws.size() - 1)]), 1));
    @(posedge clk);
  end
endtask

task automatic rekey_on();
  apb_wr(REG_RELOC_PERIOD, 64);
  u_key.delay_cycles = 0;
  for (int i = 0; i < 64; i++) u_key.offer.push_back({$urandom, $urandom, $urandom, $urandom});
  apb_wr(REG_CTRL, 32'h1);
endtask

task automatic wait_transition(int limit, string what);
  bit [31:0] v;
  int start;
  start = int'(cycle);
  do begin
    apb_rd(REG_STATUS, v);
    if (int'(cycle) - start > limit) begin
      fail($sformatf("%s: no transition within %0d cycles", what, limit));
      return;
    end
  end while (!v[STATUS_TRANSITION]);
endtask

// Stop taking keys and finish the running transition at one row per access, so
// that the residency walk sees one epoch.
task automatic rekey_off(la_t ws[$], int limit);
  bit [31:0] v;
  int start;
  apb_wr(REG_CTRL, 32'h0);
  apb_wr(REG_RELOC_PERIOD, 1);
  feed_on = 1;
  fork
    feed_reads(ws);
  join_none
  start = int'(cycle);
  do begin
    wait_cycles(200);
    apb_rd(REG_STATUS, v);
    if (int'(cycle) - start > limit) begin
      fail($sformatf("transition still running %0d cycles after rekeying was turned off", limit));
      break;
    end
  end while (v[STATUS_TRANSITION]);
  feed_on = 0;
  wait_idle(200000);
  apb_rd(REG_EPOCH_COUNT, v);
  $display("[%0d] rekeying off, %0d transitions finished, %0d keys taken", cycle, v,
           keys_taken.size());
endtask

// read-hit bytes per cycle over a window, with the share of sampled cycles in a
// transition and the rows the slowest slice relocated
task automatic hit_window(int window, output real bytes, output real in_trans, output int rows);
  longint unsigned beats0;
  longint unsigned beats1;
  longint unsigned t0;
  int samples;
  int busy;
  bit [31:0] v;
  bit [31:0] ptr0;
  bit [31:0] ptr;
  beats0 = 0;
  for (int p = 0; p < PORTS; p++) beats0 += r_beats[p];
  t0 = cycle;
  samples = 0;
  busy = 0;
  rows = 0;
  apb_rd(REG_RELOC_PTR, ptr0);
  while (cycle - t0 < longint'(window)) begin
    apb_rd(REG_STATUS, v);
    samples++;
    if (v[STATUS_TRANSITION]) busy++;
    apb_rd(REG_RELOC_PTR, ptr);
    if (ptr >= ptr0) rows += int'(ptr - ptr0);
    else rows += ROWS - int'(ptr0) + int'(ptr);
    ptr0 = ptr;
    wait_cycles(20);
  end
  beats1 = 0;
  for (int p = 0; p < PORTS; p++) beats1 += r_beats[p];
  bytes = 32.0 * real'(beats1 - beats0) / real'(cycle - t0);
  in_trans = 100.0 * real'(busy) / real'(samples);
endtask

// READ-HIT COST OF RELOCATION
localparam int RELOC_WINDOW = 4000;
localparam real RELOC_COST_TARGET = 3.0;   // percentage points of 128 bytes per cycle

task automatic t_perf_reloc();
  la_t ws[$];
  real off;
  real on;
  real cost;
  real in_trans;
  int rows;
  int accesses;
  start_block();
  for (int i = 0; i < BANKS * ROWS * SLICES / 2; i++) ws.push_back(34'h1_0000_0000 + i);
  install_dirty(ws);
  wait_idle(4 * ws.size() + 20000);
  for (int p = 0; p < PORTS; p++) begin
    max_rd_out[p] = 16;
    rready_pct[p] = 100;
    ar_gap_max[p] = 0;
  end
  feed_on = 1;
  fork
    feed_reads(ws);
  join_none
  wait_cycles(500);
  hit_window(RELOC_WINDOW, off, in_trans, rows);
  if (in_trans > 0.0) fail("a transition ran with rekeying off");

  rekey_on();
  wait_transition(2000, "rekeying on");
  wait_cycles(500);
  hit_window(RELOC_WINDOW, on, in_trans, rows);
  feed_on = 0;
  wait_idle(200000);

  // each slice takes about a quarter of the lines read, one row per 64 of them
  accesses = int'(on * real'(RELOC_WINDOW) / 64.0 / 4.0);
  cost = 100.0 * (off - on) / 128.0;
  $display("FIGURE %s %0.1f bytes/cycle target none (%s, read hits as perf_rd_hit, rekeying off, %0d-cycle window)",
           fig_name("perf_reloc_off"), off, build_name(), RELOC_WINDOW);
  $display("FIGURE %s %0.1f bytes/cycle target none (%s, read hits as perf_rd_hit, REKEY_EN set, RELOC_PERIOD 64, keys always offered, transition in %0.0f%% of samples, %0d rows relocated by the slowest slice against about %0d accesses per slice, %0d-cycle window)",
           fig_name("perf_reloc_on"), on, build_name(), in_trans, rows, accesses, RELOC_WINDOW);
  $display("FIGURE %s %0.2f points target %0.1f (%s, read-hit throughput with relocation against rekeying off, in percentage points of 128 bytes/cycle)",
           fig_name("perf_reloc_cost"), cost, RELOC_COST_TARGET, build_name());
  if (in_trans < 100.0) fail($sformatf("a transition ran in only %0.0f%% of the window", in_trans));
  if (rows < accesses / 64 - 3)
    fail($sformatf("%0d rows relocated against %0d accesses per slice at one row per 64", rows,
                   accesses));
  if (cost > RELOC_COST_TARGET)
    fail($sformatf("relocation costs %0.2f points of read-hit throughput, target %0.1f", cost,
                   RELOC_COST_TARGET));
  rekey_off(ws, 300000);
  finish_test("perf_reloc");
endtask

// STREAMING READ MISSES DURING A TRANSITION, REPORTED ONLY
task automatic t_perf_stream_rekey();
  la_t fill[$];
  la_t ws[$];
  longint unsigned busy0 [SLICES];
  longint unsigned aw0;
  longint unsigned t0;
  longint unsigned samples;
  longint unsigned in_trans;
  int window;
  real worst;
  la_t next;
  bit [31:0] v;
  start_block();
  for (int i = 0; i < BANKS * ROWS * SLICES; i++) fill.push_back(34'h1_0000_0000 + i);
  install_dirty(fill);
  wait_idle(4 * fill.size() + 20000);
  for (int p = 0; p < PORTS; p++) begin
    max_rd_out[p] = 32;
    rready_pct[p] = 100;
    ar_gap_max[p] = 0;
  end
  rekey_on();
  wait_transition(2000, "rekeying on");
  next = 34'h2_0000_0000;
  for (int k = 0; k < 1500; k++)
    for (int p = 0; p < PORTS; p++) begin
      void'(rd(p, 8'(k % 16), pa_of(next), 7));
      next += 4;
    end
  wait_cycles(1500);
  window = 3000;
  for (int m = 0; m < SLICES; m++) busy0[m] = dn_r_busy[m];
  aw0 = dn_writes();
  t0 = cycle;
  samples = 0;
  in_trans = 0;
  while (cycle - t0 < longint'(window)) begin
    apb_rd(REG_STATUS, v);
    samples++;
    if (v[STATUS_TRANSITION]) in_trans++;
    wait_cycles(20);
  end
  worst = 100.0;
  for (int m = 0; m < SLICES; m++) begin
    real pct;
    pct = 100.0 * real'(dn_r_busy[m] - busy0[m]) / real'(cycle - t0);
    $display("perf_stream_rekey: master %0d R busy %0.1f%%", m, pct);
    if (pct < worst) worst = pct;
  end
  $display("FIGURE %s %0.1f %% target none (%s, as perf_stream with REKEY_EN set, RELOC_PERIOD 64 and keys always offered, transition in %0d%% of samples, %0d writebacks in a %0d-cycle window)",
           fig_name("perf_stream_rekey"), worst, build_name(), 100 * in_trans / samples, dn_writes() - aw0, cycle - t0);
  // at reduced size several transitions fit in the window, with a gap of a few cycles between
  if (in_trans * 10 < samples * 9) fail("the streaming window was not inside a transition");
  wait_idle(400000);
  for (int i = 0; i < 4096; i++) ws.push_back(34'h2_0000_0000 + i);
  rekey_off(ws, 300000);
  finish_test("perf_stream_rekey");
endtask

// DISPATCH
task automatic run_test_review(string name, output bit found);
  found = 1;
  case (name)
    "dn_interleave": t_dn_interleave();
    "corr_wb": t_corr_wb();
    "refetch_full": t_refetch_full();
    "pt_block": t_pt_block();
    "loss_ovf": t_loss_ovf();
    "loss_tag": t_loss_tag();
    "perf_reloc": t_perf_reloc();
    "perf_stream_rekey": t_perf_stream_rekey();
    default: found = 0;
  endcase
endtask
