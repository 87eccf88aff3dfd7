// RELOC_PERIOD AT 0, FFFF AND 1 IN ONE TRANSITION
// The transition starts with RELOC_PERIOD 0, which acts as 1, so each access
// owes a row. At FFFF a few hundred accesses owe none and every pointer stays
// where it was. At 1 the transition is driven to its end, so the pointers come
// back to 0 from the last row. rekey_period_max takes a whole period of
// accesses at FFFF instead.
task automatic t_reach_period();
  bit [31:0] v;
  start_block();
  rk_setup(0);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  rk_advance(4'hF, 5);
  rk_check_regs("period 0");

  apb_wr(RK_RELOC_PERIOD, 32'hFFFF);
  apb_rd(RK_RELOC_PERIOD, v);
  if (v != 32'hFFFF) fail($sformatf("RELOC_PERIOD %08x, written FFFF", v));
  for (int m = 0; m < SLICES; m++) rk_access(m, 200);
  wait_reloc_quiet();
  if (!in_transition) fail("the transition ended with RELOC_PERIOD FFFF");
  foreach (reloc_ptr[m])
    if (reloc_ptr[m] != 5)
      fail($sformatf("period FFFF: slice %0d at pointer %0d after 200 accesses, expected 5", m,
                     reloc_ptr[m]));
  rk_check_regs("period FFFF");
  residency_walk();

  apb_wr(RK_RELOC_PERIOD, 32'd1);
  rk_finish(1);
  wait_cycles(20);
  rk_check_regs("after the transition");
  if (epochs_done != 1) fail($sformatf("%0d transitions finished, expected 1", epochs_done));
  finish_test("reach_period");
endtask

// RETRY HOLDERS OF RELOCATION IN THE DECOUPLED BUILD
// Twelve ways of a skew share a row, so a line whose rows are the same in both
// skews has all 24 candidates in one row index. Before the key is offered, row
// r is filled in both skews, and misses y are found whose new-key rows are r
// in both skews. Moves of earlier rows can replace lines of r, so at pointer
// r - 1 those are dropped and the row is filled again. Rows r - 1 and r are
// then owed at once, so once the pointer steps to r the row is stopped for
// demand fills until its capture, which comes at least 28 cycles later. The
// first misses arrive early in that window and wait for the stopped row. The
// others are sent a few cycles apart towards its end, so that some reach the
// lock compare just after the capture has handed all 24 entries of r to
// trackers and before the first line has moved, when every candidate is held
// by a busy tracker. No miss may fetch before that move, and each is then
// placed in r.
localparam int REACH_DEC_ROW = 56;
localparam int REACH_DEC_STOPPED = 2;      // misses sent as the pointer steps to r
localparam int REACH_DEC_MISSES = 9;
localparam int REACH_DEC_LATE_FIRST = 18;  // the others from this many cycles after the step
localparam int REACH_DEC_LATE_STEP = 3;
localparam int REACH_DEC_NEAR = 12;        // cycles before the capture that count as just before it

// a fresh line of the slice whose rows under key are row in both skews, and
// whose rows under other are at most below, or are not row when below is negative
function automatic la_t reach_dec_line(int slice, bit [127:0] key, int row, bit [127:0] other,
                                       int below, output bit found);
  found = 0;
  for (int i = 0; i < 400000; i++) begin
    la_t la;
    int r [2];
    int o [2];
    where_t w;
    la = rand_la(slice);
    rk_dec_rows(key, la, r);
    if (r[0] != row || r[1] != row) continue;
    rk_dec_rows(other, la, o);
    if (below >= 0 && (o[0] > below || o[1] > below)) continue;
    if (below < 0 && (o[0] == row || o[1] == row)) continue;
    w = find_line(la);
    if (w.found) continue;
    found = 1;
    return la;
  end
  return '0;
endfunction

task automatic t_reach_dec_holders();
  int slice;
  int r;
  bit [127:0] key;
  la_t y[$];
  int sy[$];
  bit ok;
  int captured;
  int after_move;
  int near;
  longint unsigned t_step;
  longint unsigned t_cap;
  longint unsigned t_move;
  where_t w;
  dec_only("reach_dec_holders");
  slice = 2;
  r = REACH_DEC_ROW;
  start_block();
  dn_log_en = 1;
  rk_setup(1);
  rk_fill(slice, BANKS * ROWS, 0);
  key = {$urandom, $urandom, $urandom, $urandom};

  // row r full in both skews, with lines that leave it under the new key
  for (int round = 0; round < 10; round++) begin
    la_t more[$];
    int gap;
    snapshot();
    gap = 2 * DEC_WAYS - dec_row_valid(slice, r);
    if (gap == 0) break;
    for (int i = 0; i < gap + 2; i++) begin
      la_t la;
      la = reach_dec_line(slice, slot_key[cur_slot], r, key, -1, ok);
      if (ok) more.push_back(la);
    end
    install_clean(more);
    wait_idle();
  end
  snapshot();
  $display("reach_dec_holders: row %0d holds %0d lines after the fill", r, dec_row_valid(slice, r));

  // the misses, whose rows under the current key are at most r
  while (y.size() < REACH_DEC_MISSES) begin
    la_t la;
    la = reach_dec_line(slice, key, r, slot_key[cur_slot], r, ok);
    if (!ok) begin
      fail("no line found for the misses");
      break;
    end
    if (!(la inside {y})) y.push_back(la);
  end

  rk_start(key);
  rk_advance(1 << slice, r - 1, 1);

  // a move can replace a line of the full row r, so those are dropped and r filled again
  check_occupancy = 0;
  apb_wr(RK_RELOC_PERIOD, 32'd64);
  for (int round = 0; round < 4; round++) begin
    la_t more[$];
    tag_word_t empty;
    int gap;
    snapshot();
    empty = rk_invalid_word();
    gap = 0;
    for (int b = 0; b < loop_banks; b++) begin
      if (tag_img[slice][b][r][38] && tag_img[slice][b][r][36] == cur_slot) continue;
      if (tag_img[slice][b][r][38] && tag_img[slice][b][r][37])
        fail($sformatf("dirty line in bank %0d row %0d", b, r));
      if (tag_img[slice][b][r][38]) write_tag(slice, b, r, empty);
      gap++;
    end
    if (gap == 0) break;
    for (int i = 0; i < gap; i++) begin
      la_t la;
      la = reach_dec_line(slice, slot_key[cur_slot], r, key, -1, ok);
      if (ok && !(la inside {y})) more.push_back(la);
    end
    install_clean(more);
    wait_idle();
  end
  apb_wr(RK_RELOC_PERIOD, 32'd1);
  wait_reloc_quiet();
  if (reloc_ptr[slice] != r - 1)
    fail($sformatf("pointer %0d after the fill of row %0d, expected %0d", reloc_ptr[slice], r,
                   r - 1));
  snapshot();
  captured = 0;
  for (int b = 0; b < loop_banks; b++)
    if (tag_img[slice][b][r][38] && tag_img[slice][b][r][36] == cur_slot) captured++;
  if (captured != 2 * DEC_WAYS)
    fail($sformatf("%0d old-key lines in row %0d before its capture, expected %0d", captured, r,
                   2 * DEC_WAYS));

  // r - 1 and r owed at once, the misses while r is stopped
  watch_tags(slice, r, r);
  rk_pace(slice, 2);
  t_step = cycle;
  while (reloc_ptr[slice] < r && cycle < t_step + 2000) @(posedge clk);
  t_step = cycle;
  for (int i = 0; i < y.size(); i++) begin
    if (i >= REACH_DEC_STOPPED)
      while (cycle < t_step + REACH_DEC_LATE_FIRST + REACH_DEC_LATE_STEP * (i - REACH_DEC_STOPPED) &&
             reloc_ptr[slice] == r)
        @(posedge clk);
    sy.push_back(rd(i % PORTS, 8'h02 + 8'(i / PORTS), pa_of(y[i]), 1));
  end
  while (reloc_ptr[slice] == r && cycle < t_step + 4000) @(posedge clk);
  t_cap = cycle;
  if (reloc_ptr[slice] <= r) fail($sformatf("row %0d not captured", r));
  foreach (sy[i]) wait_txn(sy[i], 5000);
  wait_reloc_quiet();
  watch_slice = -1;
  t_move = 0;
  foreach (tag_events[e])
    if (tag_events[e].t > t_cap && t_move == 0) t_move = tag_events[e].t;

  // every miss waited through the capture and for the first move
  snapshot();
  after_move = 0;
  near = 0;
  foreach (y[i]) begin
    int iy;
    expect_resp(sy[i], OKAY);
    iy = find_dn_line(0, y[i], 0);
    $display("reach_dec_holders: miss %09x accepted at %0d, fetched at %0d", y[i],
             txn[sy[i]].t_addr, iy < 0 ? 0 : dn_log[iy].t);
    if (iy < 0 || t_move == 0 || dn_log[iy].t < t_move)
      fail($sformatf("miss %09x fetched before any line of row %0d had moved", y[i], r));
    else after_move++;
    if (txn[sy[i]].t_addr + REACH_DEC_NEAR >= t_cap && txn[sy[i]].t_addr <= t_cap) near++;
    w = find_line(y[i]);
    if (!w.found || w.row != r) fail($sformatf("miss %09x not placed in row %0d", y[i], r));
  end
  $display("reach_dec_holders: row %0d stopped at %0d, captured at %0d, first move at %0d, %0d of %0d misses fetched after it, %0d accepted just before the capture",
           r, t_step, t_cap, t_move, after_move, y.size(), near);
  if (near == 0)
    fail($sformatf("no miss was accepted within %0d cycles before the capture", REACH_DEC_NEAR));

  rk_finish(1);
  finish_test("reach_dec_holders");
endtask

// EVERY CANDIDATE HELD, SKEWED BUILD
// A miss whose fill memory holds back locks the location it installs, and a
// miss is steered into one location of a full slice by making it the only free
// candidate it has. Misses z lock the 16 candidates of a line y this way, and
// a read of y must then wait without a fetch until their fills are let go,
// and take one of those locations. In a transition, misses z' lock every candidate
// that the line l at bank 0 row 0 has once the pointer has passed row 0, so
// the destination pass of l finds none and goes again. A read of l waits for
// the move, l must stay at its source while the fills are held, and move once
// they are let go, and the transition must end.
localparam int REACH_HELD_WAIT = 300;    // cycles a request is watched while every candidate is held
localparam int REACH_HELD_LIMIT = 2000;  // cycles it may take once a fill is let go

// Rows of the candidates of l outside bank 0 once the pointer has passed row 0.
// No line y keeps apart from l when one of them is row 0 or 1, and with 15
// banks that happens for about one line in five.
function automatic bit reach_l_rows(la_t l, bit [127:0] key, ref int lrow [int]);
  bit ok;
  ok = 1;
  for (int b = 1; b < loop_banks; b++) begin
    lrow[b] = idf_row(slot_key[cur_slot], tag_of(l), b, ROWS);
    if (lrow[b] == 0) lrow[b] = idf_row(key, tag_of(l), b, ROWS);
    if (lrow[b] <= 1) ok = 0;
  end
  return ok;
endfunction

// steer a fresh miss of the slice into bank b, row row of a full slice, its fill held
task automatic reach_steer(int slice, int b, int row, bit avoid [int], tag_word_t empty,
                           output la_t la, output bit ok);
  where_t w;
  int ix;
  ok = 0;
  for (int i = 0; i < 40000 && !ok; i++) begin
    la = rand_la(slice);
    if (idf_row(slot_key[cur_slot], tag_of(la), b, ROWS) != row) continue;
    w = find_line(la);
    if (w.found) continue;
    ok = 1;
    for (int k = 0; k < loop_banks; k++)
      if (k != b && avoid.exists(k * ROWS + idf_row(slot_key[cur_slot], tag_of(la), k, ROWS)))
        ok = 0;
  end
  if (!ok) begin
    fail($sformatf("no line found to hold bank %0d row %0d", b, row));
    return;
  end
  if (!tag_img[slice][b][row][38] || tag_img[slice][b][row][37])
    fail($sformatf("bank %0d row %0d does not hold a clean line", b, row));
  write_tag(slice, b, row, empty);
  dn_rd_hold[la] = 1;
  void'(rd(b % PORTS, 8'h10 + 8'(b), pa_of(la), 1));
  wait_dn_line(0, la, 0, ix);
  snapshot();
  w = find_line(la);
  if (!w.found || w.bank != b || w.row != row)
    fail($sformatf("miss %09x at bank %0d row %0d, aimed at bank %0d row %0d", la, w.bank, w.row,
                   b, row));
endtask

task automatic t_reach_all_held();
  int slice;
  bit [127:0] key;
  la_t y;
  la_t l;
  la_t z[$];
  int yrow [int];
  int lrow [int];
  bit avoid [int];
  int sy;
  int sl;
  bit ok;
  tag_word_t empty;
  longint unsigned t_free;
  where_t w;
  if (BUILD == 1) begin
    $display("TEST FAILED reach_all_held: this test needs the skewed build");
    $finish;
  end
  slice = 1;
  start_block();
  dn_log_en = 1;
  check_occupancy = 0;
  rk_setup(64);
  rk_fill(slice, 3 * BANKS * ROWS, 0);
  key = {$urandom, $urandom, $urandom, $urandom};
  snapshot();
  empty = rk_invalid_word();

  // y and l, their candidates apart and out of rows 0 and 1
  l = la_of(slice, tag_img[slice][0][0][31:0]);
  if (!reach_l_rows(l, key, lrow)) begin
    // The line at bank 0 row 0 has a candidate in row 0 or 1, so another line
    // whose candidates are clear of both is read into that location, the only
    // free one of the full slice.
    int sx;
    $display("reach_all_held: l %09x has a candidate in row 0 or 1, placing another line", l);
    ok = 0;
    for (int i = 0; i < 100000 && !ok; i++) begin
      l = rand_la(slice);
      w = find_line(l);
      ok = !w.found && idf_row(slot_key[cur_slot], tag_of(l), 0, ROWS) == 0 &&
          reach_l_rows(l, key, lrow);
    end
    if (!ok) fail("no line found for l");
    if (!tag_img[slice][0][0][38] || tag_img[slice][0][0][37])
      fail("bank 0 row 0 does not hold a clean line");
    write_tag(slice, 0, 0, empty);
    sx = rd(3, 8'h05, pa_of(l), 1);
    wait_txn(sx);
    expect_resp(sx, OKAY);
    wait_idle();
    snapshot();
    w = find_line(l);
    if (!w.found || w.bank != 0 || w.row != 0)
      fail($sformatf("l %09x at bank %0d row %0d, aimed at bank 0 row 0", l, w.bank, w.row));
  end
  ok = 0;
  for (int i = 0; i < 100000 && !ok; i++) begin
    y = rand_la(slice);
    w = find_line(y);
    ok = !w.found;
    for (int b = 0; b < loop_banks; b++) begin
      yrow[b] = idf_row(slot_key[cur_slot], tag_of(y), b, ROWS);
      if (yrow[b] <= 1 || (b > 0 && (lrow[b] <= 1 || lrow[b] == yrow[b]))) ok = 0;
    end
  end
  if (!ok) fail("no line found for y");
  for (int b = 0; b < loop_banks; b++) begin
    avoid[b * ROWS + yrow[b]] = 1;
    if (b > 0) avoid[b * ROWS + lrow[b]] = 1;
  end
  avoid[0] = 1;

  // all 16 candidates of y held
  for (int b = 0; b < loop_banks && ok; b++) begin
    la_t la;
    reach_steer(slice, b, yrow[b], avoid, empty, la, ok);
    z.push_back(la);
  end
  sy = rd(3, 8'h03, pa_of(y), 1);
  while (!txn[sy].accepted) @(posedge clk);
  wait_cycles(REACH_HELD_WAIT);
  if (txn[sy].done || find_dn_line(0, y, 0) >= 0)
    fail($sformatf("y %09x fetched while all its candidates were held", y));
  release_holds();
  t_free = cycle;
  while (!txn[sy].done && cycle < t_free + REACH_HELD_LIMIT) @(posedge clk);
  expect_resp(sy, OKAY);
  if (!txn[sy].done) fail($sformatf("y %09x not done after the fills were let go", y));
  wait_idle();
  snapshot();
  w = find_line(y);
  if (!w.found || w.row != yrow[w.bank])
    fail($sformatf("y %09x at bank %0d row %0d, not one of its candidates", y, w.bank, w.row));

  // every candidate of l held, so its destination pass finds none
  snapshot();
  empty = rk_invalid_word();
  z.delete();
  for (int b = 1; b < loop_banks && ok; b++) begin
    la_t la;
    reach_steer(slice, b, lrow[b], avoid, empty, la, ok);
    z.push_back(la);
  end
  rk_start(key);
  rk_pace(slice, rk_need(slice, 1));
  t_free = cycle;
  while (reloc_ptr[slice] == 0 && cycle < t_free + 5000) @(posedge clk);
  if (reloc_ptr[slice] == 0) fail("row 0 not captured");
  sl = rd(3, 8'h04, pa_of(l), 1);
  wait_cycles(REACH_HELD_WAIT);
  snapshot();
  w = find_line(l);
  if (!w.found || w.bank != 0 || w.row != 0)
    fail($sformatf("l %09x left its source while every candidate was held", l));
  if (txn[sl].done) fail($sformatf("read of l %09x answered while l was in motion", l));
  release_holds();
  t_free = cycle;
  while (!txn[sl].done && cycle < t_free + REACH_HELD_LIMIT) @(posedge clk);
  expect_resp(sl, OKAY);
  if (!txn[sl].done) fail($sformatf("read of l %09x not done after the fills were let go", l));
  wait_reloc_quiet();
  snapshot();
  w = find_line(l);
  if (w.found && w.bank == 0 && w.row == 0 && w.epoch == cur_slot)
    fail($sformatf("l %09x still at its source after the fills were let go", l));
  $display("reach_all_held: y waited at %0d held candidates, l stayed %0d cycles with none free",
           loop_banks, REACH_HELD_WAIT);

  apb_wr(RK_RELOC_PERIOD, 32'd1);
  rk_finish(1);
  wait_cycles(20);
  rk_check_regs("after the transition");
  if (epochs_done != 1) fail($sformatf("%0d transitions finished, expected 1", epochs_done));
  finish_test("reach_all_held");
endtask

// A MOVE EVICTS A DIRTY LINE, WHICH IS WRITTEN WHILE ITS WRITEBACK LEAVES
// Decoupled build. A destination pass takes a free tag when its two rows have
// one and replaces a valid line otherwise. Before the key is offered, row r is
// filled in both skews, the lines added dirty, and lines l are installed in
// earlier rows whose candidates once moved are row r in both skews. Memory
// holds back the B of every dirty line of r. Each move of an l then replaces a
// line of r, and a dirty one is written back. As soon as such a writeback
// appears downstream, the line is written in part. The write must be
// answered OKAY, the model checks every later read and the walk at the end
// checks memory, and at least one write must reach the slice before the B of
// its line.
localparam int REACH_EVICT_ROW = 40;
localparam int REACH_EVICT_MOVERS = 4;
localparam int REACH_EVICT_B = 300;      // cycles the B of a dirty line of row r is held back

task automatic t_reach_dec_evict_pw();
  int slice;
  int r;
  bit [127:0] key;
  la_t movers[$];
  la_t row_lines[$];
  bit in_row [la_t];
  la_t victims[$];
  int victim_write[$];
  bit seen_victim [la_t];
  int seen;
  int b_start;
  int proven;
  bit ok;
  slice = 0;
  r = REACH_EVICT_ROW;
  dec_only("reach_dec_evict_pw");
  start_block();
  dn_log_en = 1;
  rk_setup(1);
  rk_fill(slice, BANKS * ROWS, 0);
  key = {$urandom, $urandom, $urandom, $urandom};

  // row r full, the lines added dirty and leaving it under the new key
  for (int round = 0; round < 10; round++) begin
    la_t more[$];
    int gap;
    snapshot();
    gap = 2 * DEC_WAYS - dec_row_valid(slice, r);
    if (gap == 0) break;
    for (int i = 0; i < gap + 2; i++) begin
      la_t la;
      la = reach_dec_line(slice, slot_key[cur_slot], r, key, -1, ok);
      if (ok) more.push_back(la);
    end
    install_dirty(more);
    wait_idle();
  end
  snapshot();

  // movers: in one skew a row below r that moves to r, in the other skew row r itself
  for (int i = 0; i < 400000 && movers.size() < REACH_EVICT_MOVERS; i++) begin
    la_t la;
    int o [2];
    int n [2];
    where_t w;
    la = rand_la(slice);
    rk_dec_rows(slot_key[cur_slot], la, o);
    for (int a = 0; a < 2; a++) begin
      if (o[1-a] != r || o[a] < 4 || o[a] >= r - 2 || dec_skew_invalid(slice, a, o[a]) == 0)
        continue;
      rk_dec_rows(key, la, n);
      if (n[a] != r) continue;
      w = find_line(la);
      if (!w.found && !(la inside {movers})) movers.push_back(la);
    end
  end
  if (movers.size() < REACH_EVICT_MOVERS)
    fail($sformatf("only %0d lines found that move into row %0d", movers.size(), r));
  install_clean(movers);
  wait_idle();
  snapshot();
  foreach (movers[i]) begin
    where_t w;
    w = find_line(movers[i]);
    if (!w.found || w.row == r)
      fail($sformatf("mover %09x not installed below row %0d", movers[i], r));
  end
  for (int b = 0; b < loop_banks; b++)
    if (tag_img[slice][b][r][38] && tag_img[slice][b][r][37]) begin
      la_t la;
      la = la_of(slice, tag_img[slice][b][r][31:0]);
      row_lines.push_back(la);
      in_row[la] = 1;
      dn_b_delay[la] = REACH_EVICT_B;
    end
  $display("reach_dec_evict_pw: row %0d holds %0d dirty lines, %0d lines move into it", r,
           row_lines.size(), movers.size());

  // the transition up to row r, writing each dirty line of r as its writeback leaves
  rk_start(key);
  seen = dn_log.size();
  b_start = dn_b_log.size();
  while (reloc_ptr[slice] < r - 1) begin
    int steady;
    longint unsigned start;
    rk_pace(slice, rk_need(slice, reloc_ptr[slice] + 1));
    steady = 0;
    start = cycle;
    while (steady < 16) begin
      @(posedge clk);
      while (seen < dn_log.size()) begin
        dn_req_t d;
        la_t la;
        d = dn_log[seen++];
        la = d.addr[39:6];
        if (!d.write || d.master != slice || d.id == MID_PASS || d.id == MID_ERROUT) continue;
        if (!in_row.exists(la) || seen_victim.exists(la)) continue;
        seen_victim[la] = 1;
        victims.push_back(la);
        victim_write.push_back(wr(rk_next_port(), 8'h20 + 8'(victims.size() % 8), pa_of(la) + 8, 2,
                                  3, INCR, CACHE_WBACK));
        expect_resp(victim_write[$], OKAY);
      end
      if (reloc_busy == 0 && all_done()) steady++;
      else steady = 0;
      if (cycle > start + 20000) begin
        fail("moves not finished after 20,000 cycles");
        break;
      end
    end
  end

  // each write arrived while the writeback of its line still waited for B
  proven = 0;
  foreach (victims[i])
    for (int j = b_start; j < dn_b_log.size(); j++)
      if (dn_b_log[j].addr[39:6] == victims[i] && dn_b_log[j].id != MID_PASS) begin
        if (txn[victim_write[i]].t_addr < dn_b_log[j].t) proven++;
        break;
      end
  $display("reach_dec_evict_pw: %0d dirty lines of row %0d written back during the moves, %0d written before their B",
           victims.size(), r, proven);
  if (victims.size() == 0) fail("no move replaced a dirty line");
  else if (proven == 0) fail("no write reached a replaced line while its writeback waited for B");
  foreach (row_lines[i]) void'(rd(i % PORTS, 8'(i % 8), pa_of(row_lines[i]), 1));
  wait_idle();

  apb_wr(RK_RELOC_PERIOD, 32'd1);
  rk_finish(1);
  finish_test("reach_dec_evict_pw");
endtask

// EVERY CANDIDATE HELD, DECOUPLED BUILD
// Lines whose rows are a in skew 0 and b in skew 1 fill those two rows, and
// with their fills held by memory every one of the 24 tags is held by an
// MSHR. The draw is still sequential, so no install evicts another line. A
// read of a further line y of those rows must wait without a fetch. A line l
// whose rows are q and b is installed at row q, and its rows once moved are a
// and b, so in a transition its destination pass finds no candidate and goes
// again. l must stay at its source while the fills are held, a read of it
// waits, and once the fills are let go y completes in one of its rows, l
// moves and the transition ends.
localparam int REACH_HELD_DEC_A = 30;
localparam int REACH_HELD_DEC_B = 34;

task automatic t_reach_dec_all_held();
  int slice;
  int a;
  int b;
  int q;
  bit [127:0] key;
  la_t fill[$];
  la_t y;
  la_t l;
  int sy;
  int sl;
  int ix;
  bit ok;
  longint unsigned t_start;
  where_t w;
  dec_only("reach_dec_all_held");
  slice = 3;
  a = REACH_HELD_DEC_A;
  b = REACH_HELD_DEC_B;
  start_block();
  dn_log_en = 1;
  rk_setup(1);
  key = {$urandom, $urandom, $urandom, $urandom};

  // the lines of rows a and b, and l
  ok = 0;
  for (int i = 0; i < 4000000 && (fill.size() < 2 * DEC_WAYS + 1 || !ok); i++) begin
    la_t la;
    int o [2];
    int n [2];
    la = rand_la(slice);
    rk_dec_rows(slot_key[cur_slot], la, o);
    if (o[1] != b) continue;
    if (o[0] == a && fill.size() < 2 * DEC_WAYS + 1 && !(la inside {fill})) fill.push_back(la);
    else if (!ok && o[0] >= 1 && o[0] <= 16) begin
      rk_dec_rows(key, la, n);
      if (n[0] == a) begin
        ok = 1;
        l = la;
        q = o[0];
      end
    end
  end
  if (fill.size() < 2 * DEC_WAYS + 1 || !ok) begin
    fail($sformatf("%0d lines of rows %0d and %0d found, l found %0d", fill.size(), a, b, ok));
    finish_test("reach_dec_all_held");
  end
  y = fill.pop_back();

  // all 24 tags of the two rows held, then y
  foreach (fill[i]) dn_rd_hold[fill[i]] = 1;
  install_clean(fill);
  wait_dn_reads(fill, 0, fill.size());
  snapshot();
  if (dec_skew_invalid(slice, 0, a) + dec_skew_invalid(slice, 1, b) != 0)
    fail($sformatf("%0d and %0d tags free in rows %0d and %0d after the held fills",
                   dec_skew_invalid(slice, 0, a), dec_skew_invalid(slice, 1, b), a, b));
  sy = rd(3, 8'h03, pa_of(y), 1);
  while (!txn[sy].accepted) @(posedge clk);
  wait_cycles(REACH_HELD_WAIT);
  if (txn[sy].done || find_dn_line(0, y, 0) >= 0)
    fail($sformatf("y %09x fetched while all its candidates were held", y));

  // l at row q, then row q captured while every candidate of l is held
  sl = rd(2, 8'h04, pa_of(l), 1);
  wait_txn(sl, 5000);
  snapshot();
  w = find_line(l);
  if (!w.found || w.row != q || w.bank >= DEC_WAYS)
    fail($sformatf("l %09x at bank %0d row %0d, expected skew 0 row %0d", l, w.bank, w.row, q));
  rk_start(key);
  rk_pace(slice, q + 1);
  t_start = cycle;
  while (reloc_ptr[slice] <= q && cycle < t_start + 5000) @(posedge clk);
  if (reloc_ptr[slice] <= q) fail($sformatf("row %0d not captured", q));
  sl = rd(2, 8'h05, pa_of(l), 1);
  wait_cycles(REACH_HELD_WAIT);
  snapshot();
  w = find_line(l);
  if (!w.found || w.row != q || w.epoch != cur_slot)
    fail($sformatf("l %09x left its source while every candidate was held", l));
  if (txn[sl].done) fail($sformatf("read of l %09x answered while l was in motion", l));

  // the fills let go
  release_holds();
  t_start = cycle;
  while ((!txn[sy].done || !txn[sl].done) && cycle < t_start + REACH_HELD_LIMIT) @(posedge clk);
  expect_resp(sy, OKAY);
  expect_resp(sl, OKAY);
  if (!txn[sy].done || !txn[sl].done)
    fail($sformatf("y or the read of l not done %0d cycles after the fills were let go",
                   REACH_HELD_LIMIT));
  wait_reloc_quiet();
  snapshot();
  w = find_line(y);
  if (!w.found || (w.bank < DEC_WAYS && w.row != a) || (w.bank >= DEC_WAYS && w.row != b))
    fail($sformatf("y %09x at bank %0d row %0d, not in rows %0d and %0d", y, w.bank, w.row, a, b));
  w = find_line(l);
  if (w.found && w.row == q && w.epoch == cur_slot)
    fail($sformatf("l %09x still at its source after the fills were let go", l));
  $display("reach_dec_all_held: y waited with rows %0d and %0d held, l stayed at row %0d for %0d cycles",
           a, b, q, REACH_HELD_WAIT);

  rk_finish(1);
  wait_cycles(20);
  rk_check_regs("after the transition");
  finish_test("reach_dec_all_held");
endtask

// DISPATCH
task automatic run_test_reach(string name, output bit found);
  found = 1;
  case (name)
    "reach_period": t_reach_period();
    "reach_dec_holders": t_reach_dec_holders();
    "reach_all_held": t_reach_all_held();
    "reach_dec_evict_pw": t_reach_dec_evict_pw();
    "reach_dec_all_held": t_reach_dec_all_held();
    default: found = 0;
  endcase
endtask
