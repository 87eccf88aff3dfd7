// DECOUPLED BUILD HELPERS
localparam bit [31:0] MNT_INVAL_ALL = 32'h15;   // START, OP invalidate, SCOPE whole cache
localparam int MNT_BUSY_BIT = 0;
localparam int MNT_DONE_BIT = 1;
localparam int MNT_REJECTED_BIT = 2;
localparam int ECC_ARRAY_RPTR = 2;

typedef struct {
  int bank;
  int row;
  la_t la;
  bit dirty;
  bit epoch;
} dec_owner_t;

task automatic dec_only(string name);
  if (BUILD == 1) return;
  $display("TEST FAILED %s: this test needs the decoupled build", name);
  $finish;
endtask

// owners of the data entries of one slice in the last snapshot
function automatic void dec_owners(int s, output dec_owner_t own[int]);
  own.delete();
  for (int b = 0; b < loop_banks; b++)
    for (int r = 0; r < loop_rows; r++) begin
      bit [287:0] word;
      dec_owner_t o;
      word = 288'(tag_img[s][b][r]);
      if (!undo_flips(s, 0, b * ROWS + r, word) || !word[TE_VALID_BIT]) continue;
      o.bank = b;
      o.row = r;
      o.la = la_of(s, word[31:0]);
      o.dirty = word[TE_DIRTY_BIT];
      o.epoch = word[TE_EPOCH_BIT];
      own[dent_of(b, r, word)] = o;
    end
endfunction

// fresh lines into one slice, one line request each
task automatic dec_fill(int s, int count, bit dirty, ref la_t lines[$]);
  la_t l[$];
  for (int i = 0; i < count; i++) l.push_back(rand_la(s));
  if (dirty) install_dirty(l);
  else install_clean(l);
  wait_idle(100 * count + 20000);
  foreach (l[i]) lines.push_back(l[i]);
endtask

// valid tag entries in row r of both skews
function automatic int dec_row_valid(int s, int r);
  int n;
  n = 0;
  for (int b = 0; b < loop_banks; b++) if (tag_img[s][b][r][TE_VALID_BIT]) n++;
  return n;
endfunction

// invalid tag entries of one skew at one row
function automatic int dec_skew_invalid(int s, int skew, int r);
  int n;
  n = 0;
  for (int w = 0; w < DEC_WAYS; w++) if (!tag_img[s][DEC_WAYS*skew+w][r][TE_VALID_BIT]) n++;
  return n;
endfunction

task automatic dec_ecc_read(output bit [31:0] corr, output bit [31:0] uncorr,
                            output bit [31:0] info, output bit [31:0] loc);
  apb_rd(REG_ECC_CORR, corr);
  apb_rd(REG_ECC_UNCORR, uncorr);
  apb_rd(REG_ECC_INFO, info);
  apb_rd(REG_ECC_LOC, loc);
endtask

// FALLBACK EVICTION WITH BOTH SKEWS FULL
// Lines whose rows are r0 in skew 0 and r1 in skew 1 fill both rows one at a
// time, each into the skew with more invalid tags. Then every further line of
// those rows must evict exactly one of them and reuse its data entry.
task automatic t_dec_fallback();
  la_t cands[$];
  int r0;
  int r1;
  int s;
  int first_dent;
  int tries;
  int ties;
  dec_only("dec_fallback");
  start_block();
  stale_allowed = 0;   // nothing is invalidated here, so every reverse pointer has its owner
  dn_log_en = 1;
  s = 1;
  r0 = $urandom_range(ROWS - 1);
  r1 = $urandom_range(ROWS - 1);
  tries = 0;
  while (cands.size() < 30 && tries < 2000000) begin
    la_t la;
    bit [63:0] o;
    la = rand_la(s);
    o = idf_lane(slot_key[cur_slot], 0, tag_of(la));
    tries++;
    if ((int'(o[9:0]) & (ROWS - 1)) == r0 && (int'(o[19:10]) & (ROWS - 1)) == r1)
      cands.push_back(la);
  end
  if (cands.size() < 30) begin
    fail($sformatf("only %0d lines of rows %0d and %0d found in %0d tries", cands.size(), r0, r1,
                   tries));
    finish_test("dec_fallback");
  end

  // both rows filled, skew choice and sequential draw
  ties = 0;
  for (int i = 0; i < 2 * DEC_WAYS; i++) begin
    int inv0;
    int inv1;
    int skew;
    where_t w;
    snapshot();
    inv0 = dec_skew_invalid(s, 0, r0);
    inv1 = dec_skew_invalid(s, 1, r1);
    if (inv0 == inv1) ties++;
    void'(wr(i % PORTS, 8'(i), pa_of(cands[i]), 1));
    wait_idle();
    locate(cands[i], w);
    if (!w.found) continue;
    skew = w.bank / DEC_WAYS;
    if ((inv0 > inv1 && skew != 0) || (inv1 > inv0 && skew != 1))
      fail($sformatf("fill %0d went to skew %0d with %0d invalid tags in skew 0 and %0d in skew 1",
                     i, skew, inv0, inv1));
    if (i == 0) first_dent = w.dent;
    else if (w.dent != first_dent + i)
      fail($sformatf("fill %0d of the slice after reset took data entry %0d, the first took %0d",
                     i, w.dent, first_dent));
  end
  $display("dec_fallback: rows %0d and %0d, %0d ties, first data entry %0d", r0, r1, ties,
           first_dent);
  snapshot();
  if (dec_skew_invalid(s, 0, r0) != 0 || dec_skew_invalid(s, 1, r1) != 0)
    fail($sformatf("rows not full: %0d invalid in skew 0, %0d in skew 1",
                   dec_skew_invalid(s, 0, r0), dec_skew_invalid(s, 1, r1)));

  // each further line evicts one of the 24 and reuses its data entry
  for (int i = 2 * DEC_WAYS; i < cands.size(); i++) begin
    dec_owner_t prior [int];
    dec_owner_t gone [$];
    int gone_dent [$];
    where_t w;
    int log_start;
    bit wrote;
    snapshot();
    dec_owners(s, prior);
    log_start = dn_log.size();
    void'(wr(i % PORTS, 8'(i), pa_of(cands[i]), 1));
    wait_idle();
    snapshot();
    w = find_line(cands[i]);
    if (!w.found) begin
      fail($sformatf("fallback %0d: line %09x not installed", i, cands[i]));
      continue;
    end
    foreach (prior[d]) begin
      where_t v;
      v = find_line(prior[d].la);
      if (!v.found) begin
        gone.push_back(prior[d]);
        gone_dent.push_back(d);
      end
    end
    if (gone.size() != 1) begin
      fail($sformatf("fallback %0d: %0d lines left the slice, expected exactly one", i,
                     gone.size()));
      continue;
    end
    if (w.bank != gone[0].bank || w.row != gone[0].row || w.dent != gone_dent[0])
      fail($sformatf("fallback %0d: new line at bank %0d row %0d entry %0d, victim was at bank %0d row %0d entry %0d",
                     i, w.bank, w.row, w.dent, gone[0].bank, gone[0].row, gone_dent[0]));
    wrote = 0;
    for (int k = log_start; k < dn_log.size(); k++)
      if (dn_log[k].write && dn_log[k].addr[39:6] == gone[0].la) wrote = 1;
    if (gone[0].dirty && !wrote)
      fail($sformatf("fallback %0d: dirty victim %09x was not written back", i, gone[0].la));
  end
  finish_test("dec_fallback");
endtask

// DRAWS THAT MEET HELD ENTRIES
// With every data entry of a slice owned and a slow memory, each round puts
// 64 misses in flight, so later draws of a round often pick an entry that an
// earlier miss of the round still holds. No entry may be handed out twice.
task automatic t_dec_draw_held();
  la_t lines[$];
  int s;
  int misses;
  real expected;
  dec_only("dec_draw_held");
  start_block();
  s = 2;
  dec_fill(s, DATA_DEPTH + DATA_DEPTH / 16, 1, lines);
  dn_rd_lat[s] = 700;
  dn_wr_lat[s] = 300;
  misses = 0;
  expected = 0.0;
  for (int round = 0; round < 8; round++) begin
    for (int i = 0; i < 64; i++) begin
      la_t la;
      int kind;
      int p;
      la = rand_la(s);
      kind = $urandom_range(3);
      p = i % PORTS;
      if (kind == 0) void'(wr(p, 8'(i % 16), pa_of(la), 1));
      else if (kind == 1) void'(wr(p, 8'(i % 16), pa_of(la) + 8, 0, 3));
      else void'(rd(p, 8'(i % 16), pa_of(la), 1));
      expected += real'(i) / real'(DATA_DEPTH);
      misses++;
    end
    wait_idle();
    snapshot();
    bijection_walk();
  end
  $display("dec_draw_held: %0d misses in rounds of 64, about %0.1f draws expected to meet an entry held by the round",
           misses, expected);
  dn_rd_lat[s] = 100;
  dn_wr_lat[s] = 100;
  foreach (lines[i]) if (i % 8 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(lines[i]), 1));
  finish_test("dec_draw_held");
endtask

// ORPHAN RECLAIM AFTER AN UNCORRECTABLE TAG ERROR
// The invalidated entry leaves its data entry D to no owner. A dirty line Y
// is steered into the same tag location, and dirty fills then run until D is
// drawn again. Y must not leave the slice while its own entry is unused. When
// D is drawn before Y is in place, the test starts over with another line.
function automatic int dec_skew_row(la_t la, int skew);
  bit [63:0] o;
  o = idf_lane(slot_key[cur_slot], 0, tag_of(la));
  return int'(o[ROW_FIELD_W*skew+:ROW_FIELD_W]) & (ROWS - 1);
endfunction

task automatic t_dec_orphan();
  la_t lines[$];
  int s;
  bit done;
  dec_only("dec_orphan");
  start_block();
  check_occupancy = 0;   // an uncorrectable tag error may leave them off by one
  s = 3;
  dec_fill(s, DATA_DEPTH + DATA_DEPTH / 16, 0, lines);
  done = 0;
  for (int attempt = 0; attempt < 4 && !done; attempt++) begin
    la_t x;
    la_t y;
    where_t w;
    int d;
    int loc_bank;
    int loc_row;
    int skew;
    int y_dent;
    bit y_set;
    bit drawn;
    int fills;
    bit [31:0] loss;

    // a clean line loses its tag
    snapshot();
    begin
      dec_owner_t own [int];
      int keys [$];
      dec_owners(s, own);
      foreach (own[e]) if (!own[e].dirty) keys.push_back(e);
      if (keys.size() == 0) begin
        fail("no clean line left in the slice");
        break;
      end
      x = own[keys[$urandom_range(keys.size() - 1)]].la;
    end
    locate(x, w);
    d = w.dent;
    loc_bank = w.bank;
    loc_row = w.row;
    skew = loc_bank / DEC_WAYS;
    clear_ecc_log();
    flip_bits(s, 0, loc_bank * ROWS + loc_row, (288'(1) << 3) | (288'(1) << 21));
    expect_resp(rd(0, 8'h11, pa_of(x), 1), SLVERR);
    wait_idle();
    expect_ecc("orphan tag double", 0, 1, 1, 0, s, 15'({5'(loc_bank), 10'(loc_row)}), 0, x);
    apb_rd(REG_LOSS, loss);
    if (loss != (32'd1 << s))
      fail($sformatf("LOSS %08x after the tag error, expected slice %0d", loss, s));
    apb_wr(REG_LOSS, loss);
    snapshot();
    $display("dec_orphan: line %09x at bank %0d row %0d held entry %0d, reverse pointer now %06x",
             x, loc_bank, loc_row, d, rp_img[s][d]);

    // dirty lines of the row, each sent to its skew, until one takes the location
    y_set = 0;
    drawn = 0;
    for (int n = 0; n < 64 && !y_set && !drawn; n++) begin
      dec_owner_t own [int];
      bit [287:0] word;
      la_t la;
      int tries;
      snapshot();
      dec_owners(s, own);
      if (own.exists(d) && own[d].la != x) begin
        drawn = 1;
        break;
      end
      word = 288'(tag_img[s][loc_bank][loc_row]);
      if (word[TE_VALID_BIT]) begin
        if (word[TE_DIRTY_BIT] && dent_of(loc_bank, loc_row, word) != d) begin
          y = la_of(s, word[31:0]);
          y_dent = dent_of(loc_bank, loc_row, word);
          y_set = 1;
        end
        break;
      end
      tries = 0;
      do begin
        la = rand_la(s);
        tries++;
      end while ((dec_skew_row(la, skew) != loc_row ||
                  dec_skew_invalid(s, 1 - skew, dec_skew_row(la, 1 - skew)) >=
                  dec_skew_invalid(s, skew, loc_row) || resident(la)) && tries < 100000);
      void'(wr(n % PORTS, 8'h13, pa_of(la), 1));
      wait_idle();
    end
    if (!y_set) begin
      $display("dec_orphan: attempt %0d, the location was not taken by a dirty line before entry %0d was drawn",
               attempt, d);
      continue;
    end
    $display("dec_orphan: dirty line %09x took the old location with entry %0d", y, y_dent);

    // dirty fills until D is drawn again
    fills = 0;
    while (!drawn && fills < 12 * DATA_DEPTH) begin
      la_t l[$];
      dec_owner_t own [int];
      where_t v;
      for (int i = 0; i < 32; i++) l.push_back(rand_la(s));
      install_dirty(l);
      wait_idle();
      fills += 32;
      snapshot();
      dec_owners(s, own);
      v = find_line(y);
      if (!v.found && !(own.exists(y_dent) && own[y_dent].la != y))
        fail($sformatf("line %09x at the orphan's old location left while its entry %0d stayed unused",
                       y, y_dent));
      if (own.exists(d) && own[d].la != x) begin
        drawn = 1;
        $display("dec_orphan: entry %0d drawn again after %0d fills, now line %09x at bank %0d row %0d",
                 d, fills, own[d].la, own[d].bank, own[d].row);
      end
    end
    if (!drawn) fail($sformatf("orphan entry %0d not drawn again in %0d fills", d, fills));
    void'(rd(1, 8'h12, pa_of(y), 1));
    wait_idle();
    done = 1;
  end
  if (!done) fail("no attempt placed a dirty line at the orphan's location before its entry was drawn");
  finish_test("dec_orphan");
endtask

// REVERSE-POINTER ERRORS
// Slice 0 has a single flipped bit in every reverse pointer, slice 1 a double
// flip in all but 128 of them. Then a transition rewrites the pointer of
// every line it moves.
task automatic t_dec_rptr_ecc();
  la_t lines0[$];
  la_t lines1[$];
  dec_owner_t own [int];
  bit kept [int];
  bit [31:0] corr;
  bit [31:0] uncorr;
  bit [31:0] info;
  bit [31:0] loc;
  bit [31:0] loss;
  bit [31:0] v;
  la_t x;
  where_t w;
  int misses;
  dec_only("dec_rptr_ecc");
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  dec_fill(0, DATA_DEPTH + DATA_DEPTH / 16, 1, lines0);
  dec_fill(1, DATA_DEPTH + DATA_DEPTH / 16, 1, lines1);

  // correctable, on a draw
  snapshot();
  dec_owners(0, own);
  foreach (own[d]) flip_bits(0, 3, d, 288'(1) << $urandom_range(RP_WORD_W - 1));
  clear_ecc_log();
  x = rand_la(0);
  void'(rd(0, 8'h21, pa_of(x), 1));
  wait_idle();
  locate(x, w);
  dec_ecc_read(corr, uncorr, info, loc);
  if (corr != 1 || uncorr != 0)
    fail($sformatf("reverse pointer single: ECC_CORR %0d ECC_UNCORR %0d, expected 1 and 0", corr,
                   uncorr));
  if (!info[0] || info[1] || info[3:2] != ECC_ARRAY_RPTR || info[5:4] != 0)
    fail($sformatf("reverse pointer single: ECC_INFO %08x, expected valid, correctable, array 2, slice 0",
                   info));
  if (info[6]) fail($sformatf("reverse pointer single: ECC_INFO %08x with LINE_VALID", info));
  if (w.found && loc != 32'(w.dent))
    fail($sformatf("reverse pointer single: ECC_LOC %08x, the miss took entry %0d", loc, w.dent));
  if (w.found && own.exists(w.dent) && resident(own[w.dent].la))
    fail($sformatf("reverse pointer single: owner %09x of entry %0d still resident",
                   own[w.dent].la, w.dent));
  $display("dec_rptr_ecc: single flip, entry %0d, ECC_INFO %08x ECC_LOC %08x", w.dent, info, loc);
  expect_irq_bit(IRQ_ECC_CORR, "reverse pointer single");

  // uncorrectable, on a draw: the entry is skipped and its owner stays
  snapshot();
  dec_owners(1, own);
  begin
    int keys [$];
    foreach (own[d]) keys.push_back(d);
    keys.shuffle();
    for (int i = 0; i < keys.size(); i++) begin
      int b0;
      int b1;
      if (i < 128) begin
        kept[keys[i]] = 1;
        continue;
      end
      b0 = $urandom_range(RP_WORD_W - 1);
      do b1 = $urandom_range(RP_WORD_W - 1); while (b1 == b0);
      flip_bits(1, 3, keys[i], (288'(1) << b0) | (288'(1) << b1));
    end
  end
  clear_ecc_log();
  misses = 0;
  uncorr = 0;
  while (uncorr == 0 && misses < 10) begin
    dec_owner_t prior [int];
    int gone;
    snapshot();
    dec_owners(1, prior);
    x = rand_la(1);
    expect_resp(rd(1, 8'h22, pa_of(x), 1), OKAY);
    wait_idle();
    misses++;
    locate(x, w);
    if (w.found && !kept.exists(w.dent))
      fail($sformatf("reverse pointer double: the miss took entry %0d, whose pointer is uncorrectable",
                     w.dent));
    gone = 0;
    foreach (prior[d]) if (!resident(prior[d].la)) gone++;
    if (gone != 1)
      fail($sformatf("reverse pointer double: %0d lines left the slice on one miss, expected one",
                     gone));
    apb_rd(REG_ECC_UNCORR, uncorr);
  end
  dec_ecc_read(corr, uncorr, info, loc);
  if (uncorr == 0) fail($sformatf("reverse pointer double: no error counted in %0d misses", misses));
  if (corr != 0) fail($sformatf("reverse pointer double: ECC_CORR %0d, expected 0", corr));
  if (!info[0] || !info[1] || info[3:2] != ECC_ARRAY_RPTR || info[5:4] != 1)
    fail($sformatf("reverse pointer double: ECC_INFO %08x, expected valid, uncorrectable, array 2, slice 1",
                   info));
  if (info[6]) fail($sformatf("reverse pointer double: ECC_INFO %08x with LINE_VALID", info));
  if (loc[31:14] != 0 || kept.exists(int'(loc[13:0])) || !own.exists(int'(loc[13:0])))
    fail($sformatf("reverse pointer double: ECC_LOC %08x names no entry with a double flip", loc));
  apb_rd(REG_LOSS, loss);
  if (loss != 0) fail($sformatf("reverse pointer double: LOSS %08x, expected 0", loss));
  apb_rd(REG_IRQ_STATUS, v);
  if (!v[IRQ_ECC_UNCORR]) fail($sformatf("reverse pointer double: IRQ_STATUS %08x", v));
  $display("dec_rptr_ecc: double flips, %0d misses, %0d uncorrectable, ECC_INFO %08x ECC_LOC %08x",
           misses, uncorr, info, loc);
  clear_ecc_log();

  // A transition moves every line, and each move rewrites its pointer
  // without reading it. The accesses that drive it allocate nothing, so no
  // pointer is read and nothing may be logged.
  rk_setup(1);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  rk_finish(1);
  wait_idle();
  dec_ecc_read(corr, uncorr, info, loc);
  if (corr != 0 || uncorr != 0 || info[0])
    fail($sformatf("after the transition ECC_CORR %0d ECC_UNCORR %0d ECC_INFO %08x, expected nothing logged",
                   corr, uncorr, info));
  residency_walk();
  if (walk_unread != 0)
    fail($sformatf("after the transition %0d valid lines still have a reverse pointer with the planted double flip",
                   walk_unread));
  foreach (lines1[i]) if (i % 4 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(lines1[i]), 1));
  finish_test("dec_rptr_ecc");
endtask

// LE-4: A DRAWN ENTRY WHOSE OWNER IS IN THE ROW BEING RELOCATED
// The draw is keyed and cannot be set from the ports. The test keeps every
// entry owned and misses in flight while each row is captured, and counts the
// misses whose drawn entry was owned, at the batch start, by a line of the
// row that its slice captured while the miss was open.
// The forked monitors of LE-4 and LE-5 write these module variables, because
// a process forked by a task cannot write the task's associative arrays in
// the Verilator build of the testbench.
longint unsigned dec_captured [SLICES][int];   // cycle at which the pointer left a row
bit dec_touched [la_t];
bit dec_le5_stop;  // module variable, since Verilator copies an automatic one into a fork

task automatic t_dec_le4();
  la_t lines[$];
  int met;
  int batches;
  dec_only("dec_le4");
  start_block();
  for (int m = 0; m < SLICES; m++) dec_fill(m, DATA_DEPTH + DATA_DEPTH / 16, 1, lines);
  rk_setup(1, 1);
  fork
    begin
      int last [SLICES];
      foreach (last[m]) last[m] = 0;
      forever begin
        @(posedge clk);
        for (int m = 0; m < SLICES; m++) begin
          if (reloc_ptr[m] == last[m] + 1) dec_captured[m][last[m]] = cycle;
          last[m] = reloc_ptr[m];
        end
      end
    end
  join_none
  met = 0;
  batches = 0;
  while (batches < 4 || (met < 8 && batches < 30)) begin
    dec_owner_t own [SLICES][int];
    la_t batch[$];
    int serial[$];
    bit old_slot;
    snapshot();
    old_slot = cur_slot;
    for (int m = 0; m < SLICES; m++) dec_owners(m, own[m]);
    for (int m = 0; m < SLICES; m++) dec_captured[m].delete();
    for (int i = 0; i < 128; i++) begin
      la_t la;
      la = rand_la(i % SLICES);
      batch.push_back(la);
      if (i % 3 == 0) serial.push_back(wr(i % PORTS, 8'(i % 16), pa_of(la), 1));
      else serial.push_back(rd(i % PORTS, 8'(i % 16), pa_of(la), 1));
    end
    wait_idle();
    snapshot();
    foreach (batch[i]) begin
      where_t w;
      int m;
      int r;
      m = slice_of(batch[i]);
      w = find_line(batch[i]);
      if (!w.found || !own[m].exists(w.dent) || own[m][w.dent].epoch != old_slot) continue;
      r = own[m][w.dent].row;
      if (dec_captured[m].exists(r) && dec_captured[m][r] >= txn[serial[i]].t_addr &&
          dec_captured[m][r] <= txn[serial[i]].t_done)
        met++;
    end
    batches++;
  end
  disable fork;
  $display("dec_le4: %0d misses drew an entry whose owner's row was captured while they were open, %0d batches, %0d transitions",
           met, batches, epochs_done);
  if (met < 8) fail($sformatf("the LE-4 window was met only %0d times", met));
  foreach (lines[i]) if (i % 16 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(lines[i]), 1));
  finish_test("dec_le4");
endtask

// LE-7: RELOCATION AT FULL OCCUPANCY
// Every data entry is owned, so captured rows hold more lines than a swap
// buffer of 16 could take. Partial writes and reads hit lines in motion.
task automatic t_dec_le7();
  la_t lines[$];
  la_t res[$];
  int worst;
  int over;
  int mid_walks;
  dec_only("dec_le7");
  start_block();
  for (int m = 0; m < SLICES; m++) dec_fill(m, DATA_DEPTH + DATA_DEPTH / 16, 0, lines);
  snapshot();
  worst = 0;
  over = 0;
  for (int m = 0; m < SLICES; m++) begin
    dec_owner_t own [int];
    dec_owners(m, own);
    if (own.size() != DATA_DEPTH)
      fail($sformatf("slice %0d holds %0d lines after the fill, expected %0d", m, own.size(),
                     DATA_DEPTH));
    foreach (own[d]) res.push_back(own[d].la);
    for (int r = 0; r < loop_rows; r++) begin
      int n;
      n = dec_row_valid(m, r);
      if (n > worst) worst = n;
      if (n > 16) over++;
    end
  end
  $display("dec_le7: up to %0d lines in one row, %0d rows over 16", worst, over);
  if (over == 0) fail("no row holds more than 16 lines at full occupancy");

  rk_setup(2, 1);
  mid_walks = 0;
  for (int round = 0; round < 8; round++) begin
    for (int i = 0; i < 500; i++) begin
      la_t la;
      int p;
      la = res[$urandom_range(res.size() - 1)];
      p = $urandom_range(PORTS - 1);
      case ($urandom_range(3))
        0: void'(wr(p, 8'($urandom_range(7)), pa_of(la) + 8 * $urandom_range(7), 0, 3));
        1: void'(wr(p, 8'($urandom_range(7)), pa_of(la), 1, 5, INCR, CACHE_WBACK, 0, 1));
        default: void'(rd(p, 8'($urandom_range(7)), pa_of(la), 1));
      endcase
      if ($urandom_range(3) == 0) @(posedge clk);
    end
    if (round % 3 == 1) begin
      wait_idle();
      residency_walk();
      if (in_transition) mid_walks++;
    end
  end
  wait_idle();
  $display("dec_le7: %0d transitions, %0d walks inside a transition", epochs_done, mid_walks);
  if (epochs_done < 2) fail($sformatf("only %0d transitions finished", epochs_done));
  foreach (res[i]) if (i % 8 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(res[i]), 1));
  finish_test("dec_le7");
endtask

// LE-5: WHOLE-CACHE INVALIDATE UNDER TRAFFIC, THEN MISSES
// Lines are installed clean, so the invalidate loses no data. Every line
// that no request touched after the start must be gone, and the fills of
// half the cache after it must never share a data entry with a line in use.
task automatic t_dec_le5();
  la_t lines[$];
  la_t hot[$];
  bit [31:0] v;
  int start;
  int survivors;
  dec_only("dec_le5");
  start_block();
  for (int m = 0; m < SLICES; m++) dec_fill(m, DATA_DEPTH + DATA_DEPTH / 16, 0, lines);
  for (int i = 0; i < 256; i++) hot.push_back(lines[$urandom_range(lines.size() - 1)]);
  foreach (hot[i]) dec_touched[hot[i]] = 1;
  dec_le5_stop = 0;
  fork
    while (!dec_le5_stop) begin
      la_t la;
      if ($urandom_range(1)) la = hot[$urandom_range(hot.size() - 1)];
      else begin
        la = rand_la();
        dec_touched[la] = 1;
      end
      void'(rd($urandom_range(PORTS - 1), 8'($urandom_range(7)), pa_of(la), 1));
      @(posedge clk);
    end
  join_none
  wait_cycles(200);
  apb_wr(REG_MNT_CTRL, MNT_INVAL_ALL);
  start = int'(cycle);
  do begin
    apb_rd(REG_MNT_STATUS, v);
    if (int'(cycle) - start > 400000) break;
  end while (!v[MNT_DONE_BIT] && !v[MNT_REJECTED_BIT]);
  dec_le5_stop = 1;
  wait_idle();
  if (v[MNT_REJECTED_BIT]) fail($sformatf("whole-cache invalidate refused, MNT_STATUS %08x", v));
  else if (!v[MNT_DONE_BIT]) fail($sformatf("whole-cache invalidate not done, MNT_STATUS %08x", v));
  else begin
    snapshot();
    survivors = 0;
    foreach (lines[i]) if (!dec_touched.exists(lines[i]) && resident(lines[i])) survivors++;
    if (survivors != 0)
      fail($sformatf("%0d lines untouched since the start survived the whole-cache invalidate",
                     survivors));
    apb_rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_MNT_DONE]) fail($sformatf("IRQ_STATUS %08x after the invalidate", v));
  end

  // misses over half the cache, then the walks
  for (int m = 0; m < SLICES; m++) begin
    la_t l[$];
    dec_fill(m, DATA_DEPTH / 2, 1, l);
  end
  finish_test("dec_le5");
endtask

// RANDOM TRAFFIC WITH REKEYING, ERRORS AND BACKPRESSURE
// Correctable flips in tags, data and reverse pointers are planted at quiet
// points, where the residency and bijection walks also run.
task automatic t_dec_rnd();
  la_t pool[$];
  int ops;
  int mid_walks;
  int planted;
  dec_only("dec_rnd");
  start_block();
  rk_setup(2, 1);
  set_backpressure(60);
  for (int i = 0; i < 2 * DATA_DEPTH * SLICES; i++) pool.push_back(rand_la());
  for (int i = 0; i < 16; i++) pool.push_back(pool[i]);
  dn_rd_err_pct = 1;
  dn_wr_err_pct = 1;
  rnd_noalloc_pct = 10;
  rnd_pt_pct = 5;
  rnd_sparse_pct = 30;
  if (!$value$plusargs("OPS=%d", ops)) ops = 6000;
  mid_walks = 0;
  planted = 0;
  for (int round = 0; round < 12; round++) begin
    rnd_traffic(pool, ops / 12);
    if (round % 3 == 2) begin
      wait_idle();
      wait_reloc_quiet();
      snapshot();
      for (int k = 0; k < 8; k++) begin
        int m;
        dec_owner_t own [int];
        int keys [$];
        int d;
        m = $urandom_range(SLICES - 1);
        dec_owners(m, own);
        foreach (own[e]) keys.push_back(e);
        if (keys.size() == 0) continue;
        d = keys[$urandom_range(keys.size() - 1)];
        case (k % 3)
          0: flip_bits(m, 3, d, 288'(1) << $urandom_range(RP_WORD_W - 1));
          1: flip_bits(m, 1 + $urandom_range(1), d, 288'(1) << $urandom_range(287));
          default: flip_bits(m, 0, own[d].bank * ROWS + own[d].row, 288'(1) << $urandom_range(45));
        endcase
        planted++;
      end
      residency_walk();
      if (in_transition) mid_walks++;
    end
  end
  wait_idle();
  dn_rd_err_pct = 0;
  dn_wr_err_pct = 0;
  set_backpressure(100);
  foreach (pool[i]) if (i % 8 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1));
  wait_idle();
  $display("dec_rnd: %0d transitions, %0d flips planted, %0d walks inside a transition, %0d downstream errors",
           epochs_done, planted, mid_walks, dn_err_given);
  if (epochs_done < 2) fail($sformatf("only %0d transitions finished", epochs_done));
  if (dn_err_given == 0) fail("no downstream error was given");
  finish_test("dec_rnd");
endtask

// DISPATCH
task automatic run_test_dec(string name, output bit found);
  found = 1;
  case (name)
    "dec_fallback": t_dec_fallback();
    "dec_draw_held": t_dec_draw_held();
    "dec_orphan": t_dec_orphan();
    "dec_rptr_ecc": t_dec_rptr_ecc();
    "dec_le4": t_dec_le4();
    "dec_le5": t_dec_le5();
    "dec_le7": t_dec_le7();
    "dec_rnd": t_dec_rnd();
    default: found = 0;
  endcase
endtask
