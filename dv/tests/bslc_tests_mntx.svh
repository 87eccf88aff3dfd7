// MAINTENANCE IN A TRANSITION
// The transition is held part way: demand comes only from the test, and the
// relocation period is kept long while lines are installed, so that a fill
// meets rows on both sides of the pointer and lands under either key. Each
// operation starts with the pointer mid-way and runs with a short period
// under non-allocating reads, so that rows can move while it walks.
localparam int MNTX_HOLD_PERIOD = 256;
localparam int MNTX_MOVE_PERIOD = 4;
localparam int MNTX_LINES = 128;

int mntx_in_transition;
int mntx_rows_moved;             // pointer steps between the starts and completions

// lines of the last snapshot that an operation covers, by key slot
function automatic void mntx_split(mnt_req_t r, output int old_lines, output int new_lines,
                                   output int old_dirty, output int new_dirty);
  old_lines = 0;
  new_lines = 0;
  old_dirty = 0;
  new_dirty = 0;
  foreach (mnt_before[la]) begin
    where_t w;
    if (!mnt_covers(r, la, mnt_before[la].part)) continue;
    w = find_line(la);
    if (!w.found) continue;
    if (w.epoch == cur_slot) begin
      old_lines++;
      if (w.dirty) old_dirty++;
    end else begin
      new_lines++;
      if (w.dirty) new_dirty++;
    end
  end
endfunction

task automatic mntx_round(int op, int scope, bit wide);
  la_t base;
  la_t pool[$];
  bit used [la_t];
  bit [511:0] mem_before [la_t];
  mnt_req_t r;
  la_t none[$];
  la_t dropped[$];
  int old_lines;
  int new_lines;
  int old_dirty;
  int new_dirty;
  int log_start;
  int span;
  int errs;
  bit [31:0] st;

  // a window of 2,048 lines with its middle 1,024 as the range, walked by
  // address, or of 8,192 lines with 4,100 from a group start, walked over
  // the array
  span = wide ? 8192 : 2048;
  base = rand_la() & ~la_t'(span - 1);
  while (pool.size() < MNTX_LINES) begin
    la_t la;
    la = base + la_t'($urandom_range(span - 1));
    if (used.exists(la)) continue;
    used[la] = 1;
    pool.push_back(la);
  end
  if (wide) r = mnt_req(op, scope, 4'd5, base + 2048, base + 2048 + 4099);
  else r = mnt_req(op, scope, 4'd5, base + 512, base + 1535);
  mnt_install(pool, 4'd5);
  wait_idle();
  wait_reloc_quiet();
  mnt_snapshot();

  // the scope must hold lines of both keys, and dirty ones for a writeback
  mntx_split(r, old_lines, new_lines, old_dirty, new_dirty);
  $display("[%0d] %s: %0d lines in scope under the current key (%0d dirty), %0d under the next (%0d dirty), pointers %0d %0d %0d %0d",
           cycle, mnt_name(r), old_lines, old_dirty, new_lines, new_dirty, reloc_ptr[0],
           reloc_ptr[1], reloc_ptr[2], reloc_ptr[3]);
  if (old_lines < 4 || new_lines < 4)
    fail($sformatf("%s: %0d lines in scope under the current key and %0d under the next, the test needs 4 of each",
                   mnt_name(r), old_lines, new_lines));
  if (op != MNT_INVAL && (old_dirty < 2 || new_dirty < 2))
    fail($sformatf("%s: %0d dirty lines in scope under the current key and %0d under the next, the test needs 2 of each",
                   mnt_name(r), old_dirty, new_dirty));
  foreach (mnt_before[la]) if (mnt_before[la].dirty) mem_before[la] = mem_line(la);

  reg_rd(REG_STATUS, st);
  if (!st[RK_STATUS_TRANSITION])
    fail($sformatf("%s: STATUS %08x shows no transition before the start", mnt_name(r), st));
  log_start = dn_log.size();
  mnt_touch_from = next_serial;
  apb_wr(RK_RELOC_PERIOD, 32'(MNTX_MOVE_PERIOD));
  fork
    begin
      mnt_start(r, none);
      if (in_transition) mntx_in_transition++;
      else fail($sformatf("%s: started outside a transition", mnt_name(r)));
      foreach (reloc_ptr[m]) mntx_rows_moved -= reloc_ptr[m];
      mnt_wait(r, 100000);
      foreach (reloc_ptr[m]) mntx_rows_moved += reloc_ptr[m];
    end
    for (int m = 0; m < SLICES; m++) rk_pace(m, 2 * MNTX_MOVE_PERIOD);
  join
  apb_wr(RK_RELOC_PERIOD, 32'(MNTX_HOLD_PERIOD));

  // completion interrupt, enabled for MNT_DONE alone
  wait_cycles(4);
  if (!irq) fail($sformatf("%s: irq low after completion with MNT_DONE enabled", mnt_name(r)));
  reg_wr(REG_IRQ_STATUS, 32'h1 << IRQ_MNT_DONE);
  wait_cycles(4);
  if (irq) fail($sformatf("%s: irq high after MNT_DONE was cleared", mnt_name(r)));
  reg_rd(REG_STATUS, st);
  if (!st[RK_STATUS_TRANSITION] || epochs_done != 0)
    fail($sformatf("%s: the transition ended during the operation", mnt_name(r)));
  wait_idle();
  mnt_check_lines(r, 8, scope == MNT_ALL ? 0 : 8);

  // each covered line acted on once: written back exactly once when dirty
  // (clean, clean-invalidate) or never (invalidate), and memory holds the
  // written data
  snapshot();
  errs = 0;
  foreach (mnt_before[la]) begin
    where_t w;
    int writes;
    int want;
    if (!mnt_covers(r, la, mnt_before[la].part)) continue;
    w = find_line(la);
    writes = rk_dn_writes_of(la, log_start);
    want = (op != MNT_INVAL && mnt_before[la].dirty) ? 1 : 0;
    if (op == MNT_CLEAN && !w.found && errs++ < 8)
      fail($sformatf("%s: line %09x left the cache", mnt_name(r), la));
    if (writes != want && errs++ < 8)
      fail($sformatf("%s: %s line %09x written back %0d times, expected %0d", mnt_name(r),
                     mnt_before[la].dirty ? "dirty" : "clean", la, writes, want));
    if (!mnt_before[la].dirty) continue;
    if (op == MNT_INVAL) begin
      if (mem_line(la) != mem_before[la] && errs++ < 8)
        fail($sformatf("%s: memory of the dropped line %09x changed", mnt_name(r), la));
      if (dropped.size() < 8) dropped.push_back(la);
    end else begin
      for (int k = 0; k < loop_line_bytes; k++) begin
        string seen;
        if (!final_ok({la, k[5:0]}, mem_line(la)[8*k+:8], seen)) begin
          if (errs++ < 8)
            fail($sformatf("%s: memory byte %0d of line %09x holds %02x, allowed %s", mnt_name(r),
                           k, la, mem_line(la)[8*k+:8], seen));
          break;
        end
      end
    end
  end

  // a dropped line reads memory's data again
  foreach (dropped[i]) begin
    int s;
    s = rd(i % PORTS, 8'h28, pa_of(dropped[i]), 1);
    wait_txn(s, 20000);
    if (read_line_data(s) != mem_before[dropped[i]])
      fail($sformatf("%s: dropped line %09x does not read memory's data", mnt_name(r), dropped[i]));
  end
  wait_idle();
endtask

task automatic t_mntx_rekey();
  start_block();
  dn_log_en = 1;
  reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_MNT_DONE);
  rk_setup(8);
  rk_start(test_key ^ 128'h5A5A_0F0F_3C3C_9696_A5A5_F0F0_C3C3_6969);
  rk_advance(4'hF, ROWS * 3 / 8);
  apb_wr(RK_RELOC_PERIOD, 32'(MNTX_HOLD_PERIOD));
  mntx_in_transition = 0;
  mntx_rows_moved = 0;
  for (int op = MNT_CLEAN; op <= MNT_CLEAN_INV; op++)
    for (int scope = MNT_RANGE; scope <= MNT_ALL; scope++)
      mntx_round(op, scope, op == MNT_INVAL && scope == MNT_RANGE);
  $display("mntx_rekey: %0d of 9 operations started inside the transition, %0d pointer steps during them, pointers %0d %0d %0d %0d",
           mntx_in_transition, mntx_rows_moved, reloc_ptr[0], reloc_ptr[1], reloc_ptr[2],
           reloc_ptr[3]);
  if (mntx_in_transition != 9)
    fail($sformatf("only %0d of 9 operations started inside the transition", mntx_in_transition));
  if (mntx_rows_moved == 0) fail("no pointer stepped between the start and the completion of an operation");
  reg_wr(REG_IRQ_ENABLE, 32'h0);

  // the transition then ends as usual
  apb_wr(RK_RELOC_PERIOD, 32'd1);
  rk_finish();
  if (epochs_done != 1) fail($sformatf("%0d transitions finished, expected 1", epochs_done));
  finish_test("mntx_rekey");
endtask

// PARTIAL WRITES TO A DIRTY LINE WITH AN UNCORRECTABLE WORD
// Word 1 of beat 0 holds a double flip. A write into part of it is not
// applied there and returns SLVERR, a write into word 0 alone is applied and
// returns OKAY, and a write that covers word 1 makes it good again.
task automatic t_mntx_pw_poison();
  la_t x;
  where_t w;
  int s;
  int sw;
  int ok_write;
  bit [31:0] uncorr_before;
  bit [31:0] uncorr_after;
  bit [31:0] irqs;
  ecc_log_t e;
  start_block();
  dn_log_en = 1;
  for (int slice = 0; slice < SLICES; slice++) begin
    fresh_line(slice, 1, x, w);
    s = slice_of(x);
    clear_ecc_log();
    reg_rd(REG_ECC_UNCORR, uncorr_before);
    flip_data(x, w, 0, data_mask(1, 5, 40));

    // bytes 10 to 13, inside the poisoned word
    sw = wr(slice, 8'h21, pa_of(x), 0, 5, INCR, CACHE_WBACK, 0, 2);
    wstrb[sw][0] = 32'h0000_3C00;
    expect_resp(sw, SLVERR);
    wait_idle();
    $display("[%0d] slice %0d: write into the poisoned word of line %09x answered at cycle %0d",
             cycle, slice, x, txn[sw].t_done);
    ecc_read(e);
    ecc_expect_capture($sformatf("slice %0d write into the poisoned word", slice), e, 1, 1, s,
                       data_loc(w, 0), 1, x, 0);
    if (e.info[15:8] == 0)
      fail($sformatf("slice %0d: no syndrome captured for the poisoned word, %s", slice, ecc_str(e)));

    // the word now holds the poison pattern, and bytes 14 and 15 still fail
    sw = wr((slice + 2) % PORTS, 8'h26, pa_of(x), 0, 5, INCR, CACHE_WBACK, 0, 2);
    wstrb[sw][0] = 32'h0000_C000;
    expect_resp(sw, SLVERR);
    wait_idle();

    // bytes 0 to 3, in the good word 0 of the same beat
    ok_write = wr((slice + 1) % PORTS, 8'h22, pa_of(x), 0, 5, INCR, CACHE_WBACK, 0, 2);
    wstrb[ok_write][0] = 32'h0000_000F;
    expect_resp(ok_write, OKAY);
    wait_idle();
    snapshot();
    w = find_line(x);
    if (!w.found || !w.dirty)
      fail($sformatf("slice %0d: line %09x found %0d dirty %0d after the writes", slice, x, w.found,
                     w.dirty));
    else if (col_img[s][0][w.dent][31:0] != wdata[ok_write][0][31:0])
      fail($sformatf("slice %0d: bytes 0 to 3 of line %09x hold %08x, the OKAY write gave %08x",
                     slice, x, col_img[s][0][w.dent][31:0], wdata[ok_write][0][31:0]));

    // the word stays poisoned, so the line still reads SLVERR
    expect_resp(rd((slice + 2) % PORTS, 8'h23, pa_of(x), 1), SLVERR);
    wait_idle();

    // bytes 8 to 15 cover word 1 and make it good
    sw = wr((slice + 3) % PORTS, 8'h24, pa_of(x), 0, 5, INCR, CACHE_WBACK, 0, 2);
    wstrb[sw][0] = 32'h0000_FF00;
    expect_resp(sw, OKAY);
    wait_idle();
    expect_resp(rd(slice, 8'h25, pa_of(x), 1), OKAY);
    wait_idle();
    reg_rd(REG_ECC_UNCORR, uncorr_after);
    reg_rd(REG_IRQ_STATUS, irqs);
    if (uncorr_after - uncorr_before < 2)
      fail($sformatf("slice %0d: ECC_UNCORR went from %0d to %0d over the failed write and read",
                     slice, uncorr_before, uncorr_after));
    if (!irqs[IRQ_ECC_UNCORR])
      fail($sformatf("slice %0d: IRQ_STATUS %08x lacks ECC_UNCORR", slice, irqs));
    foreach (dn_log[i])
      if (dn_log[i].addr[39:6] == x && dn_log[i].id == MID_REFETCH)
        fail($sformatf("slice %0d: the dirty line %09x was refetched", slice, x));
  end
  finish_test("mntx_pw_poison");
endtask

// PARTIAL WRITES INTO A POISONED WORD OF A DIRTY LINE IN MOTION
// Skewed build. The word is flipped before its row is captured, so the source
// read finds it and the swap entry carries its poison. A flood of read hits on
// ports 0 to 2 holds the destination passes back, which then come 110 to 160
// cycles after the capture. The writes leave port 3 at offsets from the
// capture that step by 4 cycles over lines and rows from 0 to 188 cycles, so
// that some meet the line before its source read, some around its pass and
// some after it, at its destination.
// Every write must get SLVERR, and the word must stay poisoned at the
// destination until a full-line write.
localparam int MNTX_SWAP_ROWS = 12;
localparam int MNTX_SWAP_PORT = 3;
localparam int MNTX_SWAP_STEP = 4;

task automatic t_mntx_swap_poison();
  int s;
  int flipped;
  int ahead;
  int near_pass;
  int log_start;
  bit [287:0] mask;
  bit [31:0] strb;
  ecc_log_t e;
  bit [31:0] irqs;
  la_t written[$];
  bit done_lines [la_t];
  if (BUILD == 1) begin
    $display("TEST FAILED mntx_swap_poison: this test needs the skewed build");
    $finish;
  end
  s = ERR_MERGE_SLICE;
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  rk_setup(64);
  dn_log_en = 1;
  rk_fill(s, BANKS * ROWS / 2, 1);
  mask = (288'(1) << (64 * ERR_MERGE_WORD + 9)) | (288'(1) << (64 * ERR_MERGE_WORD + 44));
  strb = 32'h0E << (8 * ERR_MERGE_WORD);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  clear_ecc_log();
  log_start = dn_log.size();
  flipped = 0;
  ahead = 0;
  near_pass = 0;
  err_tlog_slice = s;

  for (int t = 0; t < MNTX_SWAP_ROWS && reloc_ptr[s] < ROWS - 4; t++) begin
    rk_entry_t lines[$];
    la_t flood[$];
    int p;
    int n;
    int start;
    int sw [int];
    longint unsigned t_gone [int];
    longint unsigned t_cap;
    wait_reloc_quiet();
    snapshot();
    p = reloc_ptr[s];
    rk_row_lines(s, p, lines);
    while (lines.size() > ERR_MERGE_LINES) lines.pop_back();
    for (int b = 0; b < loop_banks; b++)
      for (int r = p + 4; r < ROWS; r++)
        if (tag_img[s][b][r][38] && tag_img[s][b][r][36] == cur_slot && flood.size() < 64 &&
            !done_lines.exists(la_of(s, tag_img[s][b][r][31:0])))
          flood.push_back(la_of(s, tag_img[s][b][r][31:0]));
    if (lines.size() == 0 || flood.size() == 0) begin
      rk_access(s, rk_need(s, p + 1));
      continue;
    end
    foreach (lines[i]) begin
      if (!lines[i].dirty) fail($sformatf("line %09x of row %0d is clean", lines[i].la, p));
      flip_bits(s, 1 + ERR_MERGE_BEAT, lines[i].bank * ROWS + p, mask);
      done_lines[lines[i].la] = 1;
      flipped++;
    end
    err_tlog.delete();
    n = rk_need(s, p + 2) + 96;
    for (int i = 0; i < n; i++)
      void'(rd(i % 3, 8'(i % 4), pa_of(flood[i % flood.size()]) + 32 * (i % 2), 0));

    // the capture, then each write at its offset
    start = int'(cycle);
    while (reloc_ptr[s] == p && int'(cycle) - start < 10000) @(posedge clk);
    if (reloc_ptr[s] == p) begin
      fail($sformatf("row %0d not captured", p));
      break;
    end
    t_cap = cycle;
    while (sw.size() < lines.size() && int'(cycle) - start < 10000) begin
      foreach (err_tlog[k]) begin
        tag_word_t wd;
        wd = err_tlog[k].word;
        foreach (lines[i])
          if (!t_gone.exists(i) && err_tlog[k].t >= t_cap && err_tlog[k].bank == lines[i].bank &&
              err_tlog[k].row == p && (!wd[38] || wd[31:0] != tag_of(lines[i].la)))
            t_gone[i] = err_tlog[k].t;
      end
      foreach (lines[i])
        if (!sw.exists(i) && cycle >= t_cap + MNTX_SWAP_STEP * (ERR_MERGE_LINES * t + i)) begin
          sw[i] = wr(MNTX_SWAP_PORT, 8'h28 + 8'(i), pa_of(lines[i].la) + 32 * ERR_MERGE_BEAT, 0,
                     5, INCR, CACHE_WBACK, 0, 2);
          wstrb[sw[i]][0] = strb;
          expect_resp(sw[i], SLVERR);
          written.push_back(lines[i].la);
        end
      @(posedge clk);
    end
    wait_idle();
    wait_reloc_quiet();

    // answered ahead of the pass, or accepted within 24 cycles of it
    foreach (lines[i]) begin
      foreach (err_tlog[k]) begin
        tag_word_t wd;
        wd = err_tlog[k].word;
        if (!t_gone.exists(i) && err_tlog[k].t >= t_cap && err_tlog[k].bank == lines[i].bank &&
            err_tlog[k].row == p && (!wd[38] || wd[31:0] != tag_of(lines[i].la)))
          t_gone[i] = err_tlog[k].t;
      end
      if (!sw.exists(i)) fail($sformatf("line %09x of row %0d was not written", lines[i].la, p));
      else if (!t_gone.exists(i)) fail($sformatf("line %09x never left row %0d", lines[i].la, p));
      else if (txn[sw[i]].done && txn[sw[i]].t_done < t_gone[i]) ahead++;
      else if (txn[sw[i]].t_addr + 24 >= t_gone[i] && txn[sw[i]].t_addr <= t_gone[i] + 24) near_pass++;
    end
  end
  err_tlog_slice = -1;
  $display("mntx_swap_poison: %0d poisoned lines written in motion, %0d answered ahead of their pass, %0d others accepted within 24 cycles of it",
           flipped, ahead, near_pass);
  if (ahead == 0) fail("no write was answered ahead of the destination pass of its line");
  if (near_pass == 0) fail("no write was accepted within 24 cycles of the destination pass of its line");

  // each write found the poisoned word, at the source or in the swap entry
  ecc_read(e);
  apb_rd(REG_IRQ_STATUS, irqs);
  if (e.uncorr < 32'(flipped) || !e.info[1] || e.info[3:2] != 2'd1 || e.info[5:4] != 2'(s))
    fail($sformatf("%s, expected %0d or more uncorrectable data errors of slice %0d", ecc_str(e),
                   flipped, s));
  if (!irqs[IRQ_ECC_UNCORR]) fail($sformatf("IRQ_STATUS %08x lacks ECC_UNCORR", irqs));
  foreach (written[i])
    if (err_dn_reads(written[i], MID_REFETCH, log_start) != 0)
      fail($sformatf("the dirty line %09x was refetched", written[i]));

  // the word stays poisoned at the destination until a full-line write
  foreach (written[i]) expect_resp(rd(i % PORTS, 8'h24, pa_of(written[i]), 1), SLVERR);
  wait_idle();
  foreach (written[i]) expect_resp(wr(i % PORTS, 8'h25, pa_of(written[i]), 1), OKAY);
  wait_idle();
  foreach (written[i]) expect_resp(rd(i % PORTS, 8'h26, pa_of(written[i]), 1), OKAY);
  wait_idle();
  finish_test("mntx_swap_poison");
endtask

// TAG REPAIR TABLE FULL OF RETIRED LOCATIONS
// Four locations of one slice get a stuck tag bit in turn, each the entry of
// a clean line that is then read once. Each is repaired and then retired by
// the repeated lookup. In mntx_repair_two one lookup also meets single flips
// at two locations, once with the table empty and once with three retired,
// where the second error is reported while the first may still be recorded
// as repaired in the last entry. A fifth location then takes a
// single flip: with four retired entries it is not recorded, is corrected,
// and its line hits. A retired location is never written again, so the lines
// filled afterwards over the rows of the four must all go elsewhere.
// In mntx_repair_limit the fifth location gets a bit of its line's tag stuck
// at 0 instead, so the repair never holds and the table cannot record it.
// The read reaches the repeat limit: four passes count a correctable error
// each, the fifth invalidates the clean entry as a correctable error with
// no loss and excludes it, and the sixth misses and fetches the line.
localparam int MNTX_REPAIR_LIMIT = 4;    // repeats before exclusions, from the specification
localparam int MNTX_REPAIR_FILLS = 96;   // fills over the row of each retired location

task automatic mntx_tag_counts(output bit [31:0] corr, output bit [31:0] uncorr);
  reg_rd(REG_ECC_CORR, corr);
  reg_rd(REG_ECC_UNCORR, uncorr);
endtask

// one lookup that reads single flips at two locations: the entry of a clean
// line and a location of another bank in a row that the lookup reads
task automatic mntx_two_flips(int s, where_t spots[$], int retired);
  la_t y;
  where_t w;
  int other_bank;
  int other_row;
  bit [31:0] corr0;
  bit [31:0] uncorr0;
  bit [31:0] corr1;
  bit [31:0] uncorr1;
  bit [31:0] loss;
  bit taken;
  do begin
    fresh_line(s, 0, y, w);
    other_bank = (w.bank + 1) % loop_banks;
    other_row = idf_row(slot_key[cur_slot], tag_of(y), other_bank, ROWS);
    taken = 0;
    foreach (spots[i])
      if ((spots[i].bank == w.bank && spots[i].row == w.row) ||
          (spots[i].bank == other_bank && spots[i].row == other_row))
        taken = 1;
  end while (taken || !w.found);
  clear_ecc_log();
  mntx_tag_counts(corr0, uncorr0);
  flip_tag(y, w, tag_mask(3));
  flip_bits(s, 0, other_bank * ROWS + other_row, tag_mask(3));
  expect_resp(rd(1, 8'h2D, pa_of(y), 1), OKAY);
  wait_idle();
  mntx_tag_counts(corr1, uncorr1);
  apb_rd(REG_LOSS, loss);
  $display("[%0d] two flips in one lookup with %0d retired locations (bank %0d row %0d and bank %0d row %0d): ECC_CORR +%0d, ECC_UNCORR +%0d, LOSS %x",
           cycle, retired, w.bank, w.row, other_bank, other_row, corr1 - corr0, uncorr1 - uncorr0,
           loss);
  if (corr1 - corr0 != 2 || uncorr1 - uncorr0 != 0 || loss != 0)
    fail($sformatf("two flips in one lookup with %0d retired locations: ECC_CORR and ECC_UNCORR stepped by %0d and %0d and LOSS reads %08x, expected 2, 0 and 0",
                   retired, corr1 - corr0, uncorr1 - uncorr0, loss));
  snapshot();
  if (!find_line(y).found) fail($sformatf("line %09x left the cache after two corrections", y));
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
endtask

task automatic t_mntx_repair_full(string name, bit two_flips, bit stuck_fifth = 0);
  int s;
  la_t lines[$];
  where_t spots[$];
  tag_word_t retired_word [4];
  bit [31:0] corr0;
  bit [31:0] uncorr0;
  bit [31:0] corr1;
  bit [31:0] uncorr1;
  bit [31:0] loss;
  ecc_log_t e;
  la_t x;
  where_t w;
  int sr;
  s = ERR_SLICE;
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  dn_log_en = 1;

  // five clean lines at five different locations of the slice
  while (lines.size() < 5) begin
    bit clash;
    fresh_line(s, 0, x, w);
    clash = 0;
    foreach (spots[i]) if (spots[i].bank == w.bank && spots[i].row == w.row) clash = 1;
    if (clash || !w.found) continue;
    lines.push_back(x);
    spots.push_back(w);
  end

  // four stuck bits, one location at a time: repaired, then retired
  for (int k = 0; k < 4; k++) begin
    tag_word_t mask;
    tag_word_t stuck;
    if (two_flips && (k == 0 || k == 3)) mntx_two_flips(s, spots, k);
    snapshot();
    w = find_line(lines[k]);
    if (!w.found || w.bank != spots[k].bank || w.row != spots[k].row) begin
      fail($sformatf("line %09x moved before its fault", lines[k]));
      continue;
    end
    mask = tag_word_t'(1) << 3;
    stuck = ~tag_img[s][w.bank][w.row] & mask;
    clear_ecc_log();
    mntx_tag_counts(corr0, uncorr0);
    err_stuck_on(s, w.bank, w.row, mask, stuck);
    sr = rd(k % PORTS, 8'h2A, pa_of(lines[k]), 1);
    expect_resp(sr, SLVERR);
    wait_idle();
    ecc_read(e);
    mntx_tag_counts(corr1, uncorr1);
    err_stuck_off();
    apb_rd(REG_LOSS, loss);
    $display("[%0d] location %0d (bank %0d row %0d): %0d reads of the word, table state %0d, %s LOSS %x",
             cycle, k, w.bank, w.row, err_stuck_reads, err_stuck_state, ecc_str(e), loss);
    if (err_stuck_state != ERR_RETIRED)
      fail($sformatf("location %0d: the rules did not retire it in %0d reads", k, err_stuck_reads));
    if (corr1 - corr0 != 1 || uncorr1 - uncorr0 != 1)
      fail($sformatf("location %0d: ECC_CORR and ECC_UNCORR stepped by %0d and %0d, expected 1 and 1",
                     k, corr1 - corr0, uncorr1 - uncorr0));
    if (!e.info[0] || e.info[1] || e.info[3:2] != 2'd0 || e.info[5:4] != 2'(s) || !e.info[6] ||
        !e.info[7] || e.loc != 32'(tag_loc(w)) || {e.addr_h, e.addr_l} != {24'h0, pa_of(lines[k])})
      fail($sformatf("location %0d: capture %s, expected the correctable error of line %09x at bank %0d row %0d with OVERFLOW",
                     k, ecc_str(e), lines[k], w.bank, w.row));
    if (loss != (32'd1 << s))
      fail($sformatf("location %0d: LOSS %08x after the retirement, expected slice %0d", k, loss, s));
    apb_wr(REG_LOSS, 32'd1 << s);
    reg_wr(REG_IRQ_STATUS, IRQ_ALL);

    // a retired location reads as invalid and is never written, so the walk
    // gets an invalid word that the block wrote elsewhere
    snapshot();
    retired_word[k] = rk_invalid_word();
    write_tag(s, w.bank, w.row, retired_word[k]);
  end

  // a fifth location with a single flip, while the table holds four retired entries
  snapshot();
  w = find_line(lines[4]);
  if (!w.found) fail($sformatf("line %09x of the fifth location has left the cache", lines[4]));
  else if (stuck_fifth) begin
    tag_word_t mask;
    int k;
    // the lowest tag bit at 1, so that the invalid entry agrees with the cell
    k = -1;
    for (int b = 0; b < 32 && k < 0; b++) if (tag_img[s][w.bank][w.row][b]) k = b;
    if (k < 0) k = 0;
    mask = tag_word_t'(1) << k;
    clear_ecc_log();
    mntx_tag_counts(corr0, uncorr0);
    err_stuck_on(s, w.bank, w.row, mask, '0);
    expect_resp(rd(0, 8'h2B, pa_of(lines[4]), 1), OKAY);
    wait_idle();
    mntx_tag_counts(corr1, uncorr1);
    err_stuck_off();
    apb_rd(REG_LOSS, loss);
    $display("[%0d] fifth location stuck (bank %0d row %0d, tag bit %0d): %0d reads of the word, ECC_CORR +%0d, ECC_UNCORR +%0d, LOSS %x",
             cycle, w.bank, w.row, k, err_stuck_reads, corr1 - corr0, uncorr1 - uncorr0, loss);
    if (corr1 - corr0 != MNTX_REPAIR_LIMIT + 1 || uncorr1 - uncorr0 != 0 || loss != 0)
      fail($sformatf("fifth location stuck: ECC_CORR and ECC_UNCORR stepped by %0d and %0d and LOSS reads %08x, expected %0d, 0 and 0",
                     corr1 - corr0, uncorr1 - uncorr0, loss, MNTX_REPAIR_LIMIT + 1));
    snapshot();
    w = find_line(lines[4]);
    if (!w.found)
      fail($sformatf("line %09x is not resident after its refetch", lines[4]));
    else if (w.bank == spots[4].bank && w.row == spots[4].row)
      fail($sformatf("line %09x was filled again into its excluded location", lines[4]));
    expect_resp(rd(1, 8'h2E, pa_of(lines[4]), 1), OKAY);
    wait_idle();
  end else begin
    clear_ecc_log();
    mntx_tag_counts(corr0, uncorr0);
    flip_tag(lines[4], w, tag_mask(3));
    expect_resp(rd(0, 8'h2B, pa_of(lines[4]), 1), OKAY);
    wait_idle();
    ecc_read(e);
    mntx_tag_counts(corr1, uncorr1);
    apb_rd(REG_LOSS, loss);
    if (corr1 - corr0 != 1 || uncorr1 - uncorr0 != 0 || loss != 0)
      fail($sformatf("fifth location: ECC_CORR and ECC_UNCORR stepped by %0d and %0d and LOSS reads %08x, expected 1, 0 and 0",
                     corr1 - corr0, uncorr1 - uncorr0, loss));
    if (!e.info[0] || e.info[1] || e.info[7] || e.loc != 32'(tag_loc(w)))
      fail($sformatf("fifth location: capture %s, expected one correctable error at bank %0d row %0d",
                     ecc_str(e), w.bank, w.row));
    snapshot();
    w = find_line(lines[4]);
    if (!w.found || w.bank != spots[4].bank || w.row != spots[4].row)
      fail($sformatf("line %09x left its location after the correction", lines[4]));
  end

  // fills over the rows of the retired locations never write them
  for (int k = 0; k < 4; k++) begin
    la_t fill[$];
    err_row_lines(s, spots[k].bank, spots[k].row, MNTX_REPAIR_FILLS, fill);
    install_clean(fill);
    wait_idle();
  end
  snapshot();
  for (int k = 0; k < 4; k++)
    if (tag_word_t'(tag_img[s][spots[k].bank][spots[k].row]) != retired_word[k])
      fail($sformatf("retired location %0d (bank %0d row %0d) was written: %015x", k,
                     spots[k].bank, spots[k].row, tag_img[s][spots[k].bank][spots[k].row]));

  // the lines of the retired locations read memory again
  for (int k = 0; k < 4; k++) expect_resp(rd(k % PORTS, 8'h2C, pa_of(lines[k]), 1), OKAY);
  wait_idle();
  finish_test(name);
endtask

// DISPATCH
task automatic run_test_mntx(string name, output bit found);
  found = 1;
  case (name)
    "mntx_rekey": t_mntx_rekey();
    "mntx_pw_poison": t_mntx_pw_poison();
    "mntx_swap_poison": t_mntx_swap_poison();
    "mntx_repair_full": t_mntx_repair_full(name, 0);
    "mntx_repair_two": t_mntx_repair_full(name, 1);
    "mntx_repair_limit": t_mntx_repair_full(name, 0, 1);
    default: found = 0;
  endcase
endtask
