// DECOUPLED BUILD REACH HELPERS
// Lines of one slice chosen by their rows under the current key: want0 and
// want1 are the rows wanted in skews 0 and 1, or -1 for a row of that skew
// that differs from avoid and from the rows of the lines found before.
task automatic dec2_find(int s, int want0, int want1, int count, ref la_t found[$],
                         input int avoid = -1);
  bit used [int];
  int tries;
  tries = 0;
  while (count > 0 && tries < 4000000) begin
    la_t la;
    int r0;
    int r1;
    int free_row;
    la = rand_la(s);
    tries++;
    r0 = dec_skew_row(la, 0);
    r1 = dec_skew_row(la, 1);
    if (want0 >= 0 && r0 != want0) continue;
    if (want1 >= 0 && r1 != want1) continue;
    free_row = want0 < 0 ? r0 : want1 < 0 ? r1 : -1;
    if (free_row >= 0 && (free_row == avoid || used.exists(free_row))) continue;
    if (free_row >= 0) used[free_row] = 1;
    found.push_back(la);
    count--;
  end
  if (count > 0) fail($sformatf("%0d lines of rows %0d and %0d not found", count, want0, want1));
endtask

// lines resident in one slice in the last snapshot
bit dec2_here [la_t];

function automatic void dec2_present(int s);
  dec2_here.delete();
  for (int b = 0; b < loop_banks; b++)
    for (int r = 0; r < loop_rows; r++)
      if (tag_img[s][b][r][TE_VALID_BIT]) dec2_here[la_of(s, tag_img[s][b][r][31:0])] = 1;
endfunction

// tag location named by a reverse-pointer word, as bank * ROWS + row; -1 if invalid
function automatic int dec2_rp_loc(bit [287:0] rp);
  if (!rp[RP_VALID_BIT]) return -1;
  return (DEC_WAYS * int'(rp[RP_SKEW_BIT]) + int'(rp[RP_WAY_LSB+:4])) * ROWS +
         int'(rp[RP_ROW_LSB+:ROW_FIELD_W]);
endfunction

// OWNER RULE OF THE DRAW, CHECKED OVER ONE BATCH OF MISSES
// The state before the batch gives, for the data entry each new line took,
// what its reverse pointer named. A valid owner that pointed back must have
// left, unless the new line replaced it in place. An owner location that was
// invalid, held a line pointing elsewhere, or is the location the new line
// took is no owner, and no line may leave the slice unless its own data entry
// now belongs to a new line. A new line can itself be the owner of an entry
// that a later miss of its batch draws, so unless the test rules that out
// (strict), a new line may be missing, and a dirty one must then have been
// written back.
int dec2_owner_back;         // drawn entry had a valid owner pointing back
int dec2_owner_invalid;      // reverse pointer named an invalid tag entry
int dec2_owner_elsewhere;    // named a valid entry pointing at another data entry
int dec2_owner_self;         // named the location the fill itself wrote
int dec2_owner_none;         // reverse pointer invalid
int dec2_replaced;           // a valid candidate replaced in place, its entry reused
int dec2_batch_evicted;      // new lines evicted by a later miss of their batch

task automatic dec2_batch(int s, la_t batch[$], bit dirty, string what, bit strict = 0);
  dec_owner_t prior [int];
  tag_word_t tags_before [TAG_BANKS][ROWS];
  rp_word_t rp_before [DATA_DEPTH];
  bit taken [int];
  int errs;
  int log_start;
  snapshot();
  dec_owners(s, prior);
  log_start = dn_log.size();
  for (int b = 0; b < loop_banks; b++)
    for (int r = 0; r < loop_rows; r++) tags_before[b][r] = tag_img[s][b][r];
  for (int d = 0; d < loop_depth; d++) rp_before[d] = rp_img[s][d];
  if (dirty) install_dirty(batch);
  else install_clean(batch);
  wait_idle();
  snapshot();
  dec2_present(s);
  errs = 0;
  foreach (batch[i]) begin
    where_t w;
    w = find_line(batch[i]);
    if (!w.found) begin
      bit wrote;
      wrote = 0;
      for (int k = log_start; k < dn_log.size(); k++)
        if (dn_log[k].write && dn_log[k].addr[39:6] == batch[i]) wrote = 1;
      if (strict || (dirty && !wrote))
        dec2_err(errs, $sformatf("%s: line %09x not resident after its miss%s", what, batch[i],
                                 dirty && !wrote ? ", and not written back" : ""));
      dec2_batch_evicted++;
      continue;
    end
    taken[w.dent] = 1;
  end
  foreach (batch[i]) begin
    where_t w;
    bit [287:0] rp;
    int loc;
    la_t owner_la;
    w = find_line(batch[i]);
    if (!w.found) continue;
    if (prior.exists(w.dent)) begin
      if (prior[w.dent].bank == w.bank && prior[w.dent].row == w.row) dec2_replaced++;
      else dec2_owner_back++;
      owner_la = prior[w.dent].la;
      if (dec2_here.exists(owner_la))
        dec2_err(errs, $sformatf("%s: line %09x kept its place although its data entry %0d went to %09x",
                                 what, prior[w.dent].la, w.dent, batch[i]));
      continue;
    end
    rp = 288'(rp_before[w.dent]);
    loc = dec2_rp_loc(rp);
    if (loc < 0) dec2_owner_none++;
    else if (loc == w.bank * ROWS + w.row) dec2_owner_self++;
    else if (!tags_before[loc/ROWS][loc%ROWS][TE_VALID_BIT]) dec2_owner_invalid++;
    else begin
      bit [287:0] word;
      int its_dent;
      dec2_owner_elsewhere++;
      word = 288'(tags_before[loc/ROWS][loc%ROWS]);
      owner_la = la_of(s, word[31:0]);
      its_dent = dent_of(loc / ROWS, loc % ROWS, word);
      if (!dec2_here.exists(owner_la) && !taken.exists(its_dent))
        dec2_err(errs, $sformatf("%s: line %09x left when entry %0d, whose stale pointer named its location, was drawn",
                                 what, owner_la, w.dent));
    end
  end
  foreach (prior[d]) begin
    la_t owner_la;
    owner_la = prior[d].la;
    if (!taken.exists(d) && !dec2_here.exists(owner_la))
      dec2_err(errs, $sformatf("%s: line %09x left the slice and no new line took its data entry %0d",
                               what, owner_la, d));
  end
endtask

// the first eight failures of a batch are printed, later ones only counted
function automatic void dec2_err(inout int errs, input string msg);
  if (errs < 8) fail(msg);
  else errors++;
  errs++;
endfunction

function automatic void dec2_owner_clear();
  dec2_owner_back = 0;
  dec2_owner_invalid = 0;
  dec2_owner_elsewhere = 0;
  dec2_owner_self = 0;
  dec2_owner_none = 0;
  dec2_replaced = 0;
  dec2_batch_evicted = 0;
endfunction

function automatic string dec2_owner_str();
  return $sformatf("%0d owners evicted, %0d replaced in place, %0d invalid owners, %0d pointing elsewhere, %0d own locations, %0d without pointer, %0d new lines evicted by their batch",
                   dec2_owner_back, dec2_replaced, dec2_owner_invalid, dec2_owner_elsewhere,
                   dec2_owner_self, dec2_owner_none, dec2_batch_evicted);
endfunction

// one miss of the kind k % 3 (full-line write, read, partial write) in
// partition user, after which the block is idle. A partial write is answered
// before its fetch, so the fetch is waited for as well.
task automatic dec2_miss(int k, la_t la, bit [3:0] user = 0);
  int port;
  port = k % PORTS;
  case (k % 3)
    0: void'(wr(port, 8'(k % 16), pa_of(la), 1, 5, INCR, CACHE_WBACK, user));
    1: void'(rd(port, 8'(k % 16), pa_of(la), 1, 5, INCR, CACHE_WBACK, user));
    default: begin
      int start;
      void'(wr(port, 8'(k % 16), pa_of(la) + 8 * $urandom_range(7), 0, 3, INCR, CACHE_WBACK, user));
      start = int'(cycle);
      while (dn_fill_done.exists(la) ? dn_fill_done[la] < longint'(start) : 1) begin
        @(posedge clk);
        if (int'(cycle) - start > 5000) begin
          fail($sformatf("no fill of line %09x within 5,000 cycles of its partial write", la));
          break;
        end
      end
    end
  endcase
  wait_idle();
endtask

// reset with the same key, so that every line keeps its rows
task automatic dec2_reset();
  wait_idle();
  @(negedge clk);
  rst_n = 1'b0;
  #1;
  model_reset();
  keys_taken.delete();
  u_key.offer.delete();
  u_key.offer.push_back(test_key);
  wait_cycles(10);
  @(negedge clk);
  rst_n = 1'b1;
  wait_init();
endtask

// SKEW CHOICE
// Lines of rows r0 (skew 0) and r1 (skew 1) fill both rows one at a time,
// by misses of the three kinds in turn. Each goes to the skew with more
// invalid tags, and a tie goes either way.
// Lines that share only the full row of one skew then go to the other. With
// one invalid tag left, a read miss takes it and holds it for a slow fill, and
// a full-line write of the same rows must replace a valid line in place,
// reusing its data entry, without waiting for the held location.
task automatic t_dec_skew_choice();
  la_t both[$];
  la_t only0[$];
  la_t only1[$];
  int s;
  int r0;
  int r1;
  int tie_to [2];
  int full_cases;
  int x;
  int y;
  dec_only("dec_skew_choice");
  start_block();
  dn_log_en = 1;
  s = 0;
  r0 = $urandom_range(ROWS - 1);
  r1 = $urandom_range(ROWS - 1);
  dec2_find(s, r0, r1, 25, both);
  dec2_find(s, r0, -1, 3, only0, r1);
  dec2_find(s, -1, r1, 3, only1, r0);
  tie_to = '{0, 0};
  full_cases = 0;

  // both rows, one fill at a time
  for (int i = 0; i < 23; i++) begin
    int inv0;
    int inv1;
    int skew;
    where_t w;
    snapshot();
    inv0 = dec_skew_invalid(s, 0, r0);
    inv1 = dec_skew_invalid(s, 1, r1);
    dec2_miss(i, both[i]);
    locate(both[i], w);
    if (!w.found) continue;
    skew = w.bank / DEC_WAYS;
    if (inv0 == inv1) tie_to[skew]++;
    else if ((inv0 > inv1) != (skew == 0))
      fail($sformatf("fill %0d went to skew %0d with %0d invalid tags in skew 0 and %0d in skew 1",
                     i, skew, inv0, inv1));
  end
  $display("dec_skew_choice: rows %0d and %0d, ties to skew 0 %0d times and to skew 1 %0d times",
           r0, r1, tie_to[0], tie_to[1]);
  if (tie_to[0] == 0 || tie_to[1] == 0)
    fail($sformatf("%0d ties all went to one skew", tie_to[0] + tie_to[1]));

  // lines that share one of the two rows
  foreach (only0[i]) only1.push_back(only0[i]);
  foreach (only1[i]) begin
    int inv0;
    int inv1;
    int skew;
    where_t w;
    snapshot();
    inv0 = dec_skew_invalid(s, 0, dec_skew_row(only1[i], 0));
    inv1 = dec_skew_invalid(s, 1, dec_skew_row(only1[i], 1));
    if ((inv0 == 0) != (inv1 == 0)) full_cases++;
    dec2_miss(i, only1[i]);
    locate(only1[i], w);
    if (!w.found) continue;
    skew = w.bank / DEC_WAYS;
    if (inv0 != inv1 && (inv0 > inv1) != (skew == 0))
      fail($sformatf("line %09x went to skew %0d with %0d invalid tags in skew 0 and %0d in skew 1",
                     only1[i], skew, inv0, inv1));
  end
  $display("dec_skew_choice: %0d fills met one full skew", full_cases);
  if (full_cases < 3) fail($sformatf("only %0d fills met a full skew and a free one", full_cases));

  // the last invalid tag held by a slow read miss
  begin
    dec_owner_t prior [int];
    dec_owner_t gone [$];
    int gone_dent [$];
    where_t wx;
    where_t wy;
    int log_start;
    bit wrote;
    snapshot();
    if (dec_skew_invalid(s, 0, r0) + dec_skew_invalid(s, 1, r1) != 1)
      fail($sformatf("rows %0d and %0d hold %0d and %0d invalid tags, expected one in all", r0, r1,
                     dec_skew_invalid(s, 0, r0), dec_skew_invalid(s, 1, r1)));
    dec_owners(s, prior);
    log_start = dn_log.size();
    dn_rd_lat[s] = 600;
    x = rd(0, 8'h31, pa_of(both[23]), 1);
    while (!txn[x].accepted) @(posedge clk);
    wait_cycles(30);
    y = wr(1, 8'h32, pa_of(both[24]), 1);
    wait_idle();
    dn_rd_lat[s] = 100;
    snapshot();
    dec2_present(s);
    wx = find_line(both[23]);
    wy = find_line(both[24]);
    foreach (prior[d]) begin
      la_t owner_la;
      owner_la = prior[d].la;
      if (!dec2_here.exists(owner_la)) begin
        gone.push_back(prior[d]);
        gone_dent.push_back(d);
      end
    end
    if (!wx.found || !wy.found)
      fail($sformatf("held location: read miss resident %0d, write miss resident %0d", wx.found,
                     wy.found));
    else if (gone.size() != 1)
      fail($sformatf("held location: %0d lines left the slice, expected one", gone.size()));
    else begin
      if (wy.bank != gone[0].bank || wy.row != gone[0].row || wy.dent != gone_dent[0])
        fail($sformatf("held location: the write miss sits at bank %0d row %0d entry %0d, the victim was at bank %0d row %0d entry %0d",
                       wy.bank, wy.row, wy.dent, gone[0].bank, gone[0].row, gone_dent[0]));
      if (prior.exists(wx.dent))
        fail($sformatf("held location: the read miss took entry %0d of line %09x", wx.dent,
                       prior[wx.dent].la));
      wrote = 0;
      for (int k = log_start; k < dn_log.size(); k++)
        if (dn_log[k].write && dn_log[k].addr[39:6] == gone[0].la) wrote = 1;
      if (gone[0].dirty && !wrote)
        fail($sformatf("held location: dirty victim %09x was not written back", gone[0].la));
    end
    $display("dec_skew_choice: read miss done at %0d, write miss done at %0d", txn[x].t_done,
             txn[y].t_done);
    if (txn[y].t_done >= txn[x].t_done)
      fail("held location: the write miss waited for the read miss that held the invalid tag");
  end
  foreach (both[i]) void'(rd(i % PORTS, 8'(i), pa_of(both[i]), 1));
  foreach (only1[i]) void'(rd(i % PORTS, 8'(i), pa_of(only1[i]), 1));
  finish_test("dec_skew_choice");
endtask

// THE OWNER OF A DRAWN ENTRY IS THE FILL'S OWN LOCATION
// A reset clears the tags and keeps the reverse pointers, and the draw then
// hands out the entries in order again. Each round fills the same 24 lines of
// one row pair at once, so an entry's stale pointer often names a location
// that another line of the round has taken, and sometimes the location that
// the fill drawing it takes itself. Neither is an owner, and every line must
// stay.
task automatic t_dec_own_loc();
  la_t both[$];
  int s;
  int rounds;
  dec_only("dec_own_loc");
  start_block();
  s = 1;
  dec2_find(s, $urandom_range(ROWS - 1), $urandom_range(ROWS - 1), 2 * DEC_WAYS, both);
  install_dirty(both);
  wait_idle();
  dec2_owner_clear();
  rounds = 0;
  while (rounds < 3 || (dec2_owner_self < 2 && rounds < 10)) begin
    dec2_reset();
    both.shuffle();
    dec2_batch(s, both, rounds % 2, $sformatf("round %0d", rounds), 1);
    rounds++;
  end
  $display("dec_own_loc: %0d rounds, %s", rounds, dec2_owner_str());
  if (dec2_owner_self < 2)
    fail($sformatf("only %0d fills drew an entry whose pointer named their own location",
                   dec2_owner_self));
  if (dec2_owner_back != 0 || dec2_replaced != 0)
    fail($sformatf("%0d owners evicted and %0d replaced with every candidate free after reset",
                   dec2_owner_back, dec2_replaced));
  foreach (both[i]) void'(rd(i % PORTS, 8'(i), pa_of(both[i]), 1));
  finish_test("dec_own_loc");
endtask

// LE-5 IN ONE SLICE: WHOLE-CACHE INVALIDATE UNDER TRAFFIC, THEN MISSES
// The slice is filled past its first wrap with clean lines, invalidated under
// reads, and then refilled in batches, each checked against the owner rule.
bit dec2_touched [la_t];
bit dec2_stop;

task automatic t_dec_le5_slice();
  la_t lines[$];
  la_t hot[$];
  bit [31:0] v;
  int s;
  int start;
  int survivors;
  dec_only("dec_le5_slice");
  start_block();
  s = 2;
  dn_log_en = 1;
  dn_rd_lat[s] = 40;
  dec_fill(s, DATA_DEPTH + DATA_DEPTH / 16, 0, lines);
  for (int i = 0; i < 64; i++) hot.push_back(lines[$urandom_range(lines.size() - 1)]);
  foreach (hot[i]) dec2_touched[hot[i]] = 1;
  dec2_stop = 0;
  fork
    while (!dec2_stop) begin
      la_t la;
      if ($urandom_range(1)) la = hot[$urandom_range(hot.size() - 1)];
      else begin
        la = rand_la(s);
        dec2_touched[la] = 1;
      end
      void'(rd($urandom_range(PORTS - 1), 8'($urandom_range(7)), pa_of(la), 1));
      wait_cycles(2);
    end
  join_none
  wait_cycles(100);
  apb_wr(REG_MNT_CTRL, MNT_INVAL_ALL);
  start = int'(cycle);
  do begin
    apb_rd(REG_MNT_STATUS, v);
    if (int'(cycle) - start > 100000) break;
  end while (!v[MNT_DONE_BIT] && !v[MNT_REJECTED_BIT]);
  dec2_stop = 1;
  wait_idle();
  if (!v[MNT_DONE_BIT] || v[MNT_REJECTED_BIT])
    fail($sformatf("whole-cache invalidate not done, MNT_STATUS %08x", v));
  snapshot();
  survivors = 0;
  begin
    dec2_present(s);
    foreach (lines[i]) if (!dec2_touched.exists(lines[i]) && dec2_here.exists(lines[i])) survivors++;
  end
  if (survivors != 0)
    fail($sformatf("%0d lines untouched since the start survived the whole-cache invalidate",
                   survivors));
  apb_wr(REG_IRQ_STATUS, IRQ_ALL);

  // refill three quarters of the slice in batches
  dec2_owner_clear();
  for (int k = 0; k < 24; k++) begin
    la_t batch[$];
    for (int i = 0; i < 32; i++) batch.push_back(rand_la(s));
    dec2_batch(s, batch, k % 2, $sformatf("batch %0d", k));
  end
  $display("dec_le5_slice: %s", dec2_owner_str());
  if (dec2_owner_invalid < 64)
    fail($sformatf("only %0d draws met an owner invalidated by the operation", dec2_owner_invalid));
  if (dec2_owner_elsewhere < 16)
    fail($sformatf("only %0d draws met a pointer naming a line that points elsewhere",
                   dec2_owner_elsewhere));
  foreach (lines[i]) if (i % 16 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(lines[i]), 1));
  finish_test("dec_le5_slice");
endtask

// PARTITION CAP IN THE DECOUPLED BUILD
// Partition 1 is capped at 8 lines per slice. Once a slice holds 8, a fill of
// the partition whose two rows hold one of its lines replaces that line in
// place and reuses its data entry, although both rows have invalid tags. A
// fill whose rows hold none takes an invalid tag and a drawn entry.
task automatic t_dec_caps_own();
  la_t own[$];
  la_t other[$];
  int s;
  int replaced;
  int normal;
  bit [31:0] occ;
  dec_only("dec_caps_own");
  start_block();
  s = 3;
  reg_wr(REG_PART_CAP + 12'(4 * 1), 32'(4 * 8));
  for (int i = 0; i < 256; i++) other.push_back(rand_la(s));
  install_dirty(other, 4'd2);
  for (int i = 0; i < 8; i++) own.push_back(rand_la(s));
  install_dirty(own, 4'd1);
  wait_idle();
  replaced = 0;
  normal = 0;
  for (int i = 0; i < 40; i++) begin
    dec_owner_t prior [int];
    int part_dent [$];
    int mine_dent [$];
    la_t la;
    where_t w;
    int gone;
    int tries;
    snapshot();
    dec_owners(s, prior);
    foreach (prior[d])
      if (tag_img[s][prior[d].bank][prior[d].row][TE_PART_LSB+:4] == 4'd1) part_dent.push_back(d);

    // every other fill aims at a row that holds a line of the partition
    tries = 0;
    do begin
      int rows [2];
      la = rand_la(s);
      rows[0] = dec_skew_row(la, 0);
      rows[1] = dec_skew_row(la, 1);
      mine_dent.delete();
      foreach (part_dent[k])
        if (rows[prior[part_dent[k]].bank/DEC_WAYS] == prior[part_dent[k]].row)
          mine_dent.push_back(part_dent[k]);
    end while (i % 2 == 0 && mine_dent.size() == 0 && ++tries < 100000);
    dec2_miss(i, la, 4'd1);
    locate(la, w);
    if (!w.found) continue;
    dec2_present(s);
    gone = 0;
    foreach (prior[d]) begin
      la_t owner_la;
      owner_la = prior[d].la;
      if (!dec2_here.exists(owner_la)) gone++;
    end
    if (part_dent.size() >= 8 && mine_dent.size() > 0) begin
      bit ok;
      ok = 0;
      foreach (mine_dent[k])
        if (w.bank == prior[mine_dent[k]].bank && w.row == prior[mine_dent[k]].row &&
            w.dent == mine_dent[k])
          ok = 1;
      if (!ok || gone != 1)
        fail($sformatf("fill %0d with %0d lines of the partition and %0d of them among its candidates: bank %0d row %0d entry %0d, %0d lines left",
                       i, part_dent.size(), mine_dent.size(), w.bank, w.row, w.dent, gone));
      replaced++;
    end else begin
      if (gone != 0 || prior.exists(w.dent))
        fail($sformatf("fill %0d without an own candidate: entry %0d, %0d lines left", i, w.dent,
                       gone));
      normal++;
    end
  end
  reg_rd(REG_PART_OCC + 12'(16 * 1), occ);
  $display("dec_caps_own: %0d fills replaced their own line, %0d took a free tag, PART_OCC[1] %0d",
           replaced, normal, occ);
  if (replaced < 16) fail($sformatf("only %0d over-cap fills replaced their own line", replaced));
  foreach (own[i]) void'(rd(i % PORTS, 8'(i), pa_of(own[i]), 1));
  finish_test("dec_caps_own");
endtask

// MAINTENANCE OVER THE ARRAY AND IN TRANSITIONS
// A range of 4,100 lines from an aligned start spans 1,025 groups and is
// walked over the array, a range of 256 lines by address. Each round keeps
// 40 of its 160 lines outside the range.
task automatic dec2_mnt_round(int op, int scope, int lines);
  la_t base;
  la_t pool[$];
  la_t hot[$];
  la_t own[$];
  bit used [la_t];
  mnt_req_t r;
  bit [3:0] part;
  part = 4'd5;
  base = rand_la() & ~34'h1FFF;
  while (pool.size() < 160) begin
    la_t la;
    if (pool.size() < 120) la = base + 128 + la_t'($urandom_range(lines - 1));
    else if ($urandom_range(1)) la = base + la_t'($urandom_range(127));
    else la = base + 128 + la_t'(lines) + la_t'($urandom_range(127));
    if (used.exists(la)) continue;
    used[la] = 1;
    pool.push_back(la);
  end
  mnt_install(pool, part);
  wait_idle();
  wait_reloc_quiet();
  mnt_snapshot();
  for (int i = 0; i < 24; i++) hot.push_back(pool[$urandom_range(pool.size() - 1)]);
  for (int i = 0; i < 8; i++) hot.push_back(base + la_t'($urandom_range(lines + 255)));
  foreach (hot[i]) if (i % 2 == 0) own.push_back(hot[i]);
  r = mnt_req(op, scope, part, base + 128, base + 127 + la_t'(lines));
  mnt_touch_from = next_serial;
  fork
    mnt_traffic(hot, own, part, scope == MNT_PART, 120);
    begin
      wait_cycles(20);
      if (scope == MNT_PART) mnt_run(r, mnt_limit, 0, own);
      else mnt_run(r, mnt_limit, 0, hot);
    end
  join
  wait_idle();
  mnt_check_lines(r, 8, scope == MNT_ALL ? 0 : 8);
  residency_walk();
endtask

task automatic t_dec_mnt_walks();
  int started_in;
  dec_only("dec_mnt_walks");
  start_block();
  set_backpressure(80);
  dec2_mnt_round(MNT_CLEAN_INV, MNT_RANGE, 4100);
  rk_setup(1, 1);
  mnt_started_in_transition = 0;
  for (int op = MNT_CLEAN; op <= MNT_CLEAN_INV; op++) begin
    dec2_mnt_round(op, MNT_RANGE, op == MNT_INVAL ? 256 : 4100);
    dec2_mnt_round(op, MNT_PART, 256);
    dec2_mnt_round(op, MNT_ALL, 256);
  end
  started_in = mnt_started_in_transition;
  $display("dec_mnt_walks: %0d transitions finished, %0d of 9 operations started inside one",
           epochs_done, started_in);
  if (started_in < 8)
    fail($sformatf("only %0d of 9 operations started inside a transition", started_in));
  if (epochs_done < 2) fail($sformatf("only %0d transitions finished", epochs_done));
  u_key.endless = 0;
  u_key.hold = 0;
  set_backpressure(100);
  finish_test("dec_mnt_walks");
endtask

// MAINTENANCE AT FULL OCCUPANCY UNDER MISSES
// Every data entry of every slice is owned, so the misses of the traffic
// draw owned entries and evict their owners while the walk runs, and some
// walk steps meet a line whose entry a miss has drawn. A line that no request
// touched may then have left through such a draw, but a line in scope that
// is still resident must have been acted on, and one outside the scope must
// be as it was.
task automatic dec2_mnt_full_round(int op, int scope, int lines);
  la_t base;
  la_t pool[$];
  la_t hot[$];
  la_t own[$];
  bit used [la_t];
  bit touched [la_t];
  mnt_req_t r;
  bit [3:0] part;
  int covered;
  int outside;
  int evicted;
  part = 4'd5;
  base = rand_la() & ~34'h1FFF;
  while (pool.size() < 160) begin
    la_t la;
    if (pool.size() < 120) la = base + 128 + la_t'($urandom_range(lines - 1));
    else if ($urandom_range(1)) la = base + la_t'($urandom_range(127));
    else la = base + 128 + la_t'(lines) + la_t'($urandom_range(127));
    if (used.exists(la)) continue;
    used[la] = 1;
    pool.push_back(la);
  end
  mnt_install(pool, part);
  wait_idle();
  mnt_snapshot();
  for (int i = 0; i < 24; i++) hot.push_back(pool[$urandom_range(pool.size() - 1)]);
  for (int i = 0; i < 48; i++) hot.push_back(rand_la());
  foreach (hot[i]) if (i % 2 == 0) own.push_back(hot[i]);
  r = mnt_req(op, scope, part, base + 128, base + 127 + la_t'(lines));
  mnt_touch_from = next_serial;
  fork
    mnt_traffic(hot, own, part, scope == MNT_PART, 200);
    begin
      wait_cycles(20);
      if (scope == MNT_PART) mnt_run(r, mnt_limit, 0, own);
      else mnt_run(r, mnt_limit, 0, hot);
    end
  join
  wait_idle();
  mnt_touched(touched);
  snapshot();
  covered = 0;
  outside = 0;
  evicted = 0;
  foreach (mnt_before[la]) begin
    where_t w;
    if (touched.exists(la)) continue;
    w = find_line(la);
    if (mnt_covers(r, la, mnt_before[la].part)) begin
      covered++;
      if (!w.found) evicted += op == MNT_CLEAN;
      else if (op != MNT_CLEAN)
        fail($sformatf("%s: line %09x is still resident", mnt_name(r), la));
      else if (w.dirty) fail($sformatf("%s: line %09x is still dirty", mnt_name(r), la));
    end else begin
      outside++;
      if (!w.found) evicted++;
      else if (w.dirty != mnt_before[la].dirty || w.part != mnt_before[la].part)
        fail($sformatf("%s: line %09x outside the scope went from dirty %0d partition %0d to dirty %0d partition %0d",
                       mnt_name(r), la, mnt_before[la].dirty, mnt_before[la].part, w.dirty, w.part));
    end
  end
  $display("%s at full occupancy: %0d untouched lines in scope, %0d outside, %0d evicted by draws during the operation",
           mnt_name(r), covered, outside, evicted);
  if (covered < 8)
    fail($sformatf("%s: only %0d untouched lines in scope", mnt_name(r), covered));
  // an invalidating operation on the whole cache leaves no untouched line to tell
  if (evicted == 0 && (op == MNT_CLEAN || scope != MNT_ALL))
    fail($sformatf("%s: no untouched line was evicted by a draw during the operation", mnt_name(r)));
  residency_walk();
endtask

task automatic t_dec_mnt_full();
  la_t lines[$];
  dec_only("dec_mnt_full");
  start_block();
  for (int m = 0; m < SLICES; m++) dn_rd_lat[m] = 40;
  for (int i = 0; i < SLICES * (DATA_DEPTH + DATA_DEPTH / 16); i++) lines.push_back(rand_la());
  install_clean(lines);
  wait_idle(100 * lines.size());
  for (int m = 0; m < SLICES; m++) dn_rd_lat[m] = 100;
  set_backpressure(80);
  dec2_mnt_full_round(MNT_CLEAN, MNT_ALL, 256);
  dec2_mnt_full_round(MNT_CLEAN_INV, MNT_PART, 256);
  dec2_mnt_full_round(MNT_INVAL, MNT_RANGE, 4100);
  dec2_mnt_full_round(MNT_CLEAN_INV, MNT_ALL, 256);
  set_backpressure(100);
  finish_test("dec_mnt_full");
endtask

// RELOCATION OF A FULL SLICE WITH WRITES IN PLACE
// Every data entry of slice 0 is owned and a third of its lines are dirty,
// so some rows hold more than 16 lines over both skews, and each capture of
// such a row moves all of them at once. Each step sends one read, which
// completes a period of four accesses and starts the capture of the row the
// pointer is on, and then three partial writes to lines of that row, which
// are the first three accesses of the next period, so that some meet their
// line in motion. Memory answers writes after 200 cycles during the steps,
// and every line whose writeback a move starts gets a partial write at once,
// which meets that writeback in flight. At the quiet point after a step, a
// line that left the slice must have been written back if dirty, and must
// have lost its data entry to a line that missed in the step, or have moved
// itself, or have made room for a line moved in the step whose candidates
// held at most two invalid tags before it.
longint unsigned dec2_step_at [int];   // cycle at which slice 0's pointer left a row
bit dec2_busy_trace [$];               // sl_reloc_busy of slice 0 from dec2_trace_base on
longint unsigned dec2_trace_base;
tag_word_t dec2_before [TAG_BANKS][ROWS];   // tags of slice 0 before a step

// invalid tags before the step among the candidates of a move from bank
// src_bank, at the rows a lookup uses with the pointer at ptr, outside the
// captured row
function automatic int dec2_move_free(la_t la, int src_bank, int ptr);
  int n;
  n = 0;
  for (int b = 0; b < loop_banks; b++) begin
    int r;
    if (b == src_bank) continue;
    r = lookup_row(tag_of(la), b, ptr, ROWS);
    if (r == ptr - 1) continue;
    if (!dec2_before[b][r][TE_VALID_BIT]) n++;
  end
  return n;
endfunction

task automatic t_dec_reloc_full();
  la_t lines[$];
  la_t res[$];
  la_t by_row [int][$];
  int row_of [la_t];
  int s;
  int over;
  int worst;
  int serial[$];
  la_t target[$];
  int moved_writes;
  int evicted;
  int evicted_free [3];
  int evicted_dirty;
  int evicted_drawn;
  int evicted_moved;
  int steps;
  int wb_serial[$];
  la_t wb_line[$];
  int wb_met;
  dec_only("dec_reloc_full");
  start_block();
  dn_log_en = 1;
  s = 0;
  dn_rd_lat[s] = 40;
  dec_fill(s, DATA_DEPTH + DATA_DEPTH / 16, 0, lines);
  snapshot();
  begin
    dec_owner_t own [int];
    dec_owners(s, own);
    foreach (own[d]) begin
      res.push_back(own[d].la);
      by_row[own[d].row].push_back(own[d].la);
      row_of[own[d].la] = own[d].row;
    end
  end
  over = 0;
  worst = 0;
  for (int r = 0; r < loop_rows; r++) begin
    if (dec_row_valid(s, r) > 16) over++;
    if (dec_row_valid(s, r) > worst) worst = dec_row_valid(s, r);
  end
  $display("dec_reloc_full: %0d lines in slice %0d, up to %0d in one row, %0d rows over 16",
           res.size(), s, worst, over);
  if (over == 0) fail("no row holds more than 16 lines at full occupancy");

  // a third of the lines dirty, so that some moves push out dirty lines
  foreach (res[i]) if (i % 3 == 0) void'(wr(i % PORTS, 8'(i % 8), pa_of(res[i]), 1));
  wait_idle();

  rk_setup(4);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  dec2_busy_trace.delete();
  dec2_trace_base = cycle + 1;
  fork
    begin
      int last;
      last = reloc_ptr[0];
      forever begin
        @(posedge clk);
        dec2_busy_trace.push_back(reloc_busy[0]);
        if (reloc_ptr[0] == last + 1) dec2_step_at[last] = cycle;
        last = reloc_ptr[0];
      end
    end
  join_none

  for (int k = 0; k < 3; k++) begin
    la_t la;
    do la = res[$urandom_range(res.size() - 1)]; while (row_of[la] == 0);
    void'(rd(k, 8'(k), pa_of(la), 1));
  end
  wait_idle();
  evicted = 0;
  evicted_dirty = 0;
  evicted_drawn = 0;
  evicted_moved = 0;
  evicted_free = '{0, 0, 0};
  steps = 0;
  dn_wr_lat[s] = 200;
  while (in_transition && reloc_ptr[s] < ROWS && steps < 2 * ROWS) begin
    dec_owner_t own_now [int];
    bit had [la_t];
    int at [la_t];
    int p;
    int q;
    int log_start;
    wait_reloc_quiet();
    if (!in_transition) break;
    p = reloc_ptr[s];
    log_start = dn_log.size();
    snapshot();
    for (int b = 0; b < loop_banks; b++)
      for (int r = 0; r < loop_rows; r++) begin
        dec2_before[b][r] = tag_img[s][b][r];
        if (tag_img[s][b][r][TE_VALID_BIT]) begin
          had[la_of(s, tag_img[s][b][r][31:0])] = 1;
          at[la_of(s, tag_img[s][b][r][31:0])] = b * ROWS + r;
        end
      end
    begin
      la_t la;
      do la = res[$urandom_range(res.size() - 1)]; while (!had.exists(la) || row_of[la] == p);
      void'(rd(3, 8'(steps % 8), pa_of(la), 1));
    end
    for (int k = 0; k < 3; k++) begin
      la_t la;
      wait_cycles(8 + 8 * k);
      if (!by_row.exists(p)) break;
      la = by_row[p][$urandom_range(by_row[p].size() - 1)];
      if (!had.exists(la)) continue;
      serial.push_back(wr(k, 8'(k), pa_of(la) + 8 * $urandom_range(7), 0, 3));
      target.push_back(la);
    end
    begin
      int seen;
      int start;
      int sent;
      seen = log_start;
      sent = 0;
      start = int'(cycle);
      while ((!all_done() || seen < dn_log.size()) && int'(cycle) - start < 20000) begin
        while (seen < dn_log.size()) begin
          la_t v;
          v = dn_log[seen].addr[39:6];
          if (dn_log[seen].write && slice_of(v) == s && dn_log[seen].id != MID_ERROUT &&
              sent < 3) begin
            sent++;
            wb_serial.push_back(wr(seen % PORTS, 8'(4 + seen % 4),
                                   pa_of(v) + 8 * $urandom_range(7), 0, 3));
            wb_line.push_back(v);
          end
          seen++;
        end
        @(posedge clk);
      end
    end
    wait_idle();
    wait_reloc_quiet();
    q = in_transition ? reloc_ptr[s] : ROWS;
    snapshot();
    dec2_present(s);
    dec_owners(s, own_now);
    foreach (had[la]) begin
      bit [287:0] word;
      la_t mover;
      int free;
      bit redrawn;
      if (dec2_here.exists(la)) continue;
      evicted++;
      // A line whose data entry a line that missed in the step now owns was
      // the owner of a draw or the victim of a fill in place. A captured line
      // may have moved and then made room for another move of the step.
      begin
        int d;
        d = dent_of(at[la] / ROWS, at[la] % ROWS, 288'(dec2_before[at[la]/ROWS][at[la]%ROWS]));
        redrawn = 0;
        if (own_now.exists(d)) begin
          la_t taker;
          taker = own_now[d].la;
          if (!at.exists(taker)) redrawn = 1;
          else if (dent_of(at[taker] / ROWS, at[taker] % ROWS,
                           288'(dec2_before[at[taker]/ROWS][at[taker]%ROWS])) != d)
            redrawn = 1;
        end
      end
      if (dec2_before[at[la]/ROWS][at[la]%ROWS][TE_DIRTY_BIT]) begin
        bit wrote;
        wrote = 0;
        for (int j = log_start; j < dn_log.size(); j++)
          if (dn_log[j].write && dn_log[j].addr[39:6] == la) wrote = 1;
        if (!wrote) fail($sformatf("dirty line %09x left the slice without a writeback", la));
        evicted_dirty++;
      end
      if (redrawn) begin
        evicted_drawn++;
        continue;
      end
      if (at[la] % ROWS >= p && at[la] % ROWS < q) begin
        evicted_moved++;
        continue;
      end
      word = 288'(tag_img[s][at[la]/ROWS][at[la]%ROWS]);
      mover = la_of(s, word[31:0]);
      if (!word[TE_VALID_BIT] || !at.exists(mover) || at[mover] % ROWS < p ||
          at[mover] % ROWS >= q) begin
        fail($sformatf("rows %0d to %0d: line %09x left from bank %0d row %0d, which now holds %09x (valid %0d), and no line that missed took its data entry",
                       p, q - 1, la, at[la] / ROWS, at[la] % ROWS, mover, word[TE_VALID_BIT]));
        continue;
      end
      free = dec2_move_free(mover, at[mover] / ROWS, at[mover] % ROWS + 1);
      if (free > 2)
        fail($sformatf("row %0d: the move of %09x evicted %09x with %0d invalid tags among its candidates",
                       at[mover] % ROWS, mover, la, free));
      else evicted_free[free]++;
    end
    steps++;
  end
  disable fork;
  wait_idle();
  dn_wr_lat[s] = 100;
  if (in_transition) rk_finish();

  // writes accepted between the AW and the B of their line's writeback
  wb_met = 0;
  foreach (wb_serial[i]) begin
    longint unsigned b_at;
    b_at = 0;
    foreach (dn_b_log[j])
      if (b_at == 0 && dn_b_log[j].addr[39:6] == wb_line[i] &&
          dn_b_log[j].t >= txn[wb_serial[i]].t_issue)
        b_at = dn_b_log[j].t;
    if (b_at != 0 && txn[wb_serial[i]].t_addr < b_at) wb_met++;
  end

  // writes accepted after the capture of their line's row while relocation ran
  moved_writes = 0;
  foreach (serial[i]) begin
    int r;
    int r_next;
    longint unsigned t;
    r = row_of[target[i]];
    r_next = r + 1;
    t = txn[serial[i]].t_addr;
    if (!dec2_step_at.exists(r) || t < dec2_step_at[r] || t + 4 < dec2_trace_base) continue;
    if (dec2_step_at.exists(r_next) && t >= dec2_step_at[r_next]) continue;
    if (t + 4 - dec2_trace_base < dec2_busy_trace.size() && dec2_busy_trace[t+4-dec2_trace_base])
      moved_writes++;
  end
  $display("dec_reloc_full: %0d steps, %0d lines left (%0d dirty), %0d, %0d and %0d for a move whose candidates held 0, 1 and 2 invalid tags, %0d for a line that missed, %0d after their own move; %0d partial writes, %0d of them accepted after their row's capture while relocation was busy, %0d of %0d writes to a pushed-out line accepted before the B of its writeback",
           steps, evicted, evicted_dirty, evicted_free[0], evicted_free[1], evicted_free[2],
           evicted_drawn, evicted_moved, serial.size(), moved_writes, wb_met, wb_serial.size());
  if (wb_met < 4)
    fail($sformatf("only %0d writes met the writeback of a line that a move pushed out", wb_met));
  if (moved_writes < 4)
    fail($sformatf("only %0d writes were accepted while their line's row was being moved",
                   moved_writes));
  if (epochs_done < 1) fail("the transition did not finish");
  foreach (res[i]) if (i % 4 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(res[i]), 1));
  finish_test("dec_reloc_full");
endtask

// FAILED FILLS AFTER A RANDOM DRAW
// With every data entry of slice 1 owned by a dirty line, a miss draws an
// owned entry, so its evict pass must remove and write back one line before
// the fill. The fills then fail, and each leaves its entry without an owner,
// which a later miss of the test may draw and use as it is. A read returns the code and leaves
// nothing resident, and a partial write is acknowledged and its bytes leave
// as the write-out of ID 0x41. A second miss of each line fetches it again.
task automatic t_dec_fill_err();
  la_t lines[$];
  la_t failed[$];
  int s;
  int evicted;
  int outs;
  dec_only("dec_fill_err");
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  dn_log_en = 1;
  s = 1;
  dec_fill(s, DATA_DEPTH + DATA_DEPTH / 16, 1, lines);
  evicted = 0;
  outs = 0;
  for (int i = 0; i < 16; i++) begin
    dec_owner_t prior [int];
    dec_owner_t gone [$];
    la_t x;
    int log_start;
    bit [1:0] code;
    snapshot();
    dec_owners(s, prior);
    if (prior.size() < DATA_DEPTH - i)
      fail($sformatf("miss %0d: %0d data entries owned, expected at least %0d", i, prior.size(),
                     DATA_DEPTH - i));
    x = rand_la(s);
    code = i % 4 == 3 ? DECERR : SLVERR;
    dn_rd_err[x] = code;
    dn_rd_err_count[x] = 1;
    log_start = dn_log.size();
    if (i % 2 == 0) expect_resp(rd(i % PORTS, 8'(i), pa_of(x), 1), code);
    else begin
      bit out;
      int start;
      // the write is answered before its evict pass and fetch, so the block
      // can look idle before the write-out starts
      expect_resp(wr(i % PORTS, 8'(i), pa_of(x) + 16, 0, 3), OKAY);
      start = int'(cycle);
      do begin
        @(posedge clk);
        out = 0;
        for (int j = log_start; j < dn_log.size(); j++)
          if (dn_log[j].write && dn_log[j].id == MID_ERROUT && dn_log[j].addr[39:6] == x) out = 1;
      end while (!out && int'(cycle) - start < 5000);
    end
    wait_idle();
    snapshot();
    dec2_present(s);
    foreach (prior[d]) begin
      la_t owner_la;
      owner_la = prior[d].la;
      if (!dec2_here.exists(owner_la)) gone.push_back(prior[d]);
    end
    if (dec2_here.exists(x)) fail($sformatf("miss %0d: line %09x resident after its failed fill", i, x));
    if (gone.size() > 1)
      fail($sformatf("miss %0d: %0d lines left the slice, expected the owner of the drawn entry", i,
                     gone.size()));
    foreach (gone[k]) begin
      bit wrote;
      wrote = 0;
      for (int j = log_start; j < dn_log.size(); j++)
        if (dn_log[j].write && dn_log[j].addr[39:6] == gone[k].la) wrote = 1;
      if (!wrote) fail($sformatf("miss %0d: dirty owner %09x left without a writeback", i, gone[k].la));
      evicted++;
    end
    if (i % 2 == 1) begin
      bit found;
      found = 0;
      for (int j = log_start; j < dn_log.size(); j++)
        if (dn_log[j].write && dn_log[j].id == MID_ERROUT && dn_log[j].addr[39:6] == x) found = 1;
      if (!found) fail($sformatf("miss %0d: no write-out with ID 0x41 after the failed fill", i));
      else outs++;
    end
    failed.push_back(x);
  end
  apb_wr(REG_IRQ_STATUS, IRQ_ALL);
  $display("dec_fill_err: 16 failed fills, %0d owners evicted and written back, %0d write-outs",
           evicted, outs);
  if (evicted < 12) fail($sformatf("only %0d of 16 failed fills had drawn an owned entry", evicted));
  foreach (failed[i]) expect_resp(rd(i % PORTS, 8'(i), pa_of(failed[i]), 1), OKAY);
  wait_idle();
  foreach (lines[i]) if (i % 16 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(lines[i]), 1));
  finish_test("dec_fill_err");
endtask

// EVERY CANDIDATE HELD
// Read misses of 24 lines of one row pair take all 24 tags of the two rows,
// and memory holds their fills. A read of a 25th line of the rows must then
// wait with no fetch of its own until a fill is let go, and afterwards
// replace one of the 24 in place.
task automatic t_dec_all_held();
  la_t both[$];
  la_t y;
  int s;
  int ys;
  int start;
  int log_start;
  bit fetched;
  where_t held [la_t];
  dec_only("dec_all_held");
  start_block();
  dn_log_en = 1;
  s = 2;
  dec2_find(s, $urandom_range(ROWS - 1), $urandom_range(ROWS - 1), 2 * DEC_WAYS + 1, both);
  y = both.pop_back();
  log_start = dn_log.size();
  foreach (both[i]) begin
    dn_rd_hold[both[i]] = 1;
    void'(rd(i % PORTS, 8'(i % 16), pa_of(both[i]), 1));
  end
  start = int'(cycle);
  while (count_dn_reads(both, log_start) < both.size() && int'(cycle) - start < 3000)
    @(posedge clk);
  if (count_dn_reads(both, log_start) < both.size())
    fail($sformatf("only %0d of %0d fills sent while memory holds them",
                   count_dn_reads(both, log_start), both.size()));
  wait_cycles(50);
  snapshot();
  foreach (both[i]) begin
    where_t w;
    w = find_line(both[i]);
    if (w.found) held[both[i]] = w;
  end
  ys = rd(0, 8'h3F, pa_of(y), 1);
  wait_cycles(400);
  fetched = 0;
  for (int k = log_start; k < dn_log.size(); k++)
    if (!dn_log[k].write && dn_log[k].addr[39:6] == y) fetched = 1;
  if (fetched) fail("the read of the 25th line was fetched while every candidate was held");
  if (txn[ys].done) fail("the read of the 25th line completed while every candidate was held");
  dn_rd_hold.delete();
  wait_idle();
  if (!txn[ys].done) fail("the read of the 25th line did not complete after the fills");
  begin
    dec_owner_t own [int];
    where_t w;
    int gone;
    snapshot();
    dec2_present(s);
    dec_owners(s, own);
    w = find_line(y);
    gone = 0;
    foreach (both[i])
      if (!dec2_here.exists(both[i])) begin
        gone++;
        if (w.found && held.exists(both[i]) &&
            (w.bank != held[both[i]].bank || w.row != held[both[i]].row ||
             w.dent != held[both[i]].dent))
          fail($sformatf("the 25th line took bank %0d row %0d entry %0d, the line it replaced had bank %0d row %0d entry %0d",
                         w.bank, w.row, w.dent, held[both[i]].bank, held[both[i]].row,
                         held[both[i]].dent));
      end
    if (!w.found) fail("the 25th line is not resident");
    if (gone != 1)
      fail($sformatf("%0d of the 24 lines left for the 25th, expected one", gone));
    $display("dec_all_held: %0d of the 24 tags visible while held, the 25th line waited %0d cycles, then took bank %0d row %0d entry %0d",
             held.size(), txn[ys].t_done - txn[ys].t_addr, w.bank, w.row, w.dent);
  end
  foreach (both[i]) void'(rd(i % PORTS, 8'(i % 16), pa_of(both[i]), 1));
  finish_test("dec_all_held");
endtask

// DISPATCH
task automatic run_test_dec2(string name, output bit found);
  found = 1;
  case (name)
    "dec_skew_choice": t_dec_skew_choice();
    "dec_own_loc": t_dec_own_loc();
    "dec_le5_slice": t_dec_le5_slice();
    "dec_caps_own": t_dec_caps_own();
    "dec_mnt_walks": t_dec_mnt_walks();
    "dec_reloc_full": t_dec_reloc_full();
    "dec_fill_err": t_dec_fill_err();
    "dec_mnt_full": t_dec_mnt_full();
    "dec_all_held": t_dec_all_held();
    default: found = 0;
  endcase
endtask
