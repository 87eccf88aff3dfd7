// ERROR PATH HELPERS
localparam int ERR_SLICE = 2;

// the ECC log and LOSS as the test reads them at the end of a fault
task automatic err_read_log(output ecc_log_t e, output bit [31:0] loss, output bit [31:0] irqs);
  ecc_read(e);
  apb_rd(REG_LOSS, loss);
  apb_rd(REG_IRQ_STATUS, irqs);
endtask

// downstream reads of a line with one ID, logged from start on
function automatic int err_dn_reads(la_t la, bit [7:0] id, int start);
  int n;
  n = 0;
  for (int i = start; i < dn_log.size(); i++)
    if (!dn_log[i].write && dn_log[i].id == id && dn_log[i].addr[39:6] == la) n++;
  return n;
endfunction

// STUCK TAG BITS
// A stuck cell is modelled in the tag RAM model: at every falling edge the
// stuck bits of one word are forced to their value, so that every read sees
// them whatever was written. The word the block last wrote is kept from the
// write port and put back when the fault is released, so that the residency
// walk sees what the block meant to store.
//
// Every read of the word at the RAM port is taken as a lookup that reports
// what it reads, and the rules of the tag repair table are applied to it: an
// error at a free location is reported as read and marks it repaired, an
// error at a repaired location retires it as uncorrectable, a clean read
// frees it, and a retired location reports nothing.
localparam int ERR_FREE = 0;
localparam int ERR_REPAIRED = 1;
localparam int ERR_RETIRED = 2;

int err_stuck_slice = -1;
int err_stuck_bank;
int err_stuck_row;
tag_word_t err_stuck_mask;
tag_word_t err_stuck_value;
tag_word_t err_stuck_intended;
bit err_stuck_armed;              // intended word not yet taken from the array
int err_stuck_writes;
int err_stuck_reads;
int err_stuck_reads_off;          // reads that met a bit off
int err_stuck_state;              // repair table state of the location
int err_stuck_corr;               // errors the rules report
int err_stuck_uncorr;
int err_stuck_first_kind;         // bits off at the first reported error
tag_word_t err_stuck_first_word;  // word the block meant at that read
bit [31:0] err_stuck_lost [$];    // dirty tags invalidated as uncorrectable
event err_stuck_restore_ev;
int err_stuck_restore_slice = -1;
bit err_stuck_clearing;           // the LOSS poll of a two-bit fault runs

function automatic void err_stuck_read();
  int off;
  off = $countones((err_stuck_intended ^ err_stuck_value) & err_stuck_mask);
  err_stuck_reads++;
  if (off != 0) err_stuck_reads_off++;
  if (err_stuck_state == ERR_RETIRED) return;
  if (off == 0) begin
    if (err_stuck_state == ERR_REPAIRED) err_stuck_state = ERR_FREE;
    return;
  end
  if (err_stuck_first_kind == 0) begin
    err_stuck_first_kind = off;
    err_stuck_first_word = err_stuck_intended;
  end
  if (err_stuck_state == ERR_FREE && off == 1) err_stuck_corr++;
  else err_stuck_uncorr++;
  if ((err_stuck_state == ERR_REPAIRED || off > 1) && err_stuck_intended[TE_VALID_BIT] &&
      err_stuck_intended[TE_DIRTY_BIT]) begin
    err_stuck_lost.push_back(err_stuck_intended[31:0]);
    lost[la_of(err_stuck_slice, err_stuck_intended[31:0])] = 1;
  end
  err_stuck_state = err_stuck_state == ERR_FREE ? ERR_REPAIRED : ERR_RETIRED;
endfunction

`ifndef BSLC_TB_NETLIST
for (genvar es = 0; es < SLICES; es++) begin : g_err_stuck
  for (genvar eb = 0; eb < TAG_BANKS; eb++) begin : g_bank
    always @(negedge clk) begin
      if (err_stuck_slice == es && err_stuck_bank == eb) begin
        tag_word_t word;
        word = tag_word_t'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.mem[err_stuck_row]);
        if (err_stuck_armed) begin
          err_stuck_intended = word;
          err_stuck_armed = 0;
        end
        word = (word & ~err_stuck_mask) | (err_stuck_value & err_stuck_mask);
        u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.mem[err_stuck_row] = word;
      end
    end

    // reads and writes of the stuck word at the RAM model's ports
    always @(posedge clk) begin
      if (err_stuck_slice == es && err_stuck_bank == eb && !err_stuck_armed) begin
        if (u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.re &&
            int'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.raddr) == err_stuck_row)
          err_stuck_read();
        if (u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.we &&
            int'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.waddr) == err_stuck_row) begin
          err_stuck_intended = tag_word_t'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.wdata);
          err_stuck_writes++;
        end
      end
    end

    always @(err_stuck_restore_ev) begin
      if (err_stuck_restore_slice == es && err_stuck_bank == eb)
        u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.mem[err_stuck_row] = err_stuck_intended;
    end
  end
end
`endif

task automatic err_stuck_on(int slice, int bank, int row, tag_word_t mask, tag_word_t value);
  @(negedge clk);
`ifdef BSLC_TB_NETLIST
  fail("the array backdoor is left out on the netlist");
`endif
  err_stuck_bank = bank;
  err_stuck_row = row;
  err_stuck_mask = mask;
  err_stuck_value = value;
  err_stuck_writes = 0;
  err_stuck_reads = 0;
  err_stuck_reads_off = 0;
  err_stuck_state = ERR_FREE;
  err_stuck_corr = 0;
  err_stuck_uncorr = 0;
  err_stuck_first_kind = 0;
  err_stuck_lost.delete();
  err_stuck_armed = 1;
  err_stuck_slice = slice;
  @(posedge clk);
endtask

// release the cells and put back the word the block last wrote
task automatic err_stuck_off();
  @(negedge clk);
  #1;
  err_stuck_restore_slice = err_stuck_slice;
  err_stuck_slice = -1;
  ->err_stuck_restore_ev;
  #1;
  err_stuck_restore_slice = -1;
endtask

// The capture holds the first reported error. A corrected entry gives the
// line address, an uncorrectable one none.
task automatic err_stuck_capture(string name, ecc_log_t e, int s, int b, int r);
  bit uncorr;
  la_t la;
  uncorr = err_stuck_first_kind > 1;
  la = la_of(s, err_stuck_first_word[31:0]);
  if (!e.info[0] || e.info[1] != uncorr || e.info[3:2] != 2'd0 || e.info[5:4] != 2'(s) ||
      e.info[6] != !uncorr || e.info[7] != (e.corr + e.uncorr > 1))
    fail($sformatf("%s: %s, expected VALID, UNCORR %0d, ARRAY 0, SLICE %0d, LINE_VALID %0d, OVERFLOW %0d",
                   name, ecc_str(e), uncorr, s, !uncorr, e.corr + e.uncorr > 1));
  if (e.info[15:8] == 0 || e.info[15] || e.info[31:16] != 0)
    fail($sformatf("%s: tag syndrome field of ECC_INFO %08x", name, e.info));
  if (e.loc != 32'({5'(b), 10'(r)}))
    fail($sformatf("%s: ECC_LOC %08x, expected bank %0d row %0d", name, e.loc, b, r));
  if (!uncorr && err_stuck_first_word[TE_VALID_BIT] && {e.addr_h, e.addr_l} != {24'h0, pa_of(la)})
    fail($sformatf("%s: ECC_ADDR %02x_%08x, expected %010x", name, e.addr_h, e.addr_l, pa_of(la)));
  if (uncorr && (e.addr_h != 0 || e.addr_l != 0))
    fail($sformatf("%s: ECC_ADDR %02x_%08x without LINE_VALID", name, e.addr_h, e.addr_l));
endtask

// lines of a slice whose row in one bank is the given row under the current key
function automatic void err_row_lines(int slice, int bank, int row, int count, ref la_t lines[$]);
  while (lines.size() < count) begin
    la_t la;
    la = rand_la(slice);
    if (idf_row(slot_key[cur_slot], tag_of(la), bank, ROWS) == row) lines.push_back(la);
  end
endfunction

// In the decoupled build a fill takes the skew with more invalid tags, so
// lines that meet one row only of one skew seldom fill it. These lines have
// the row in both skews, so their 24 tags fill and then churn.
function automatic void err_both_skews(int slice, int row, int count, ref la_t lines[$]);
  while (lines.size() < count) begin
    la_t la;
    la = rand_la(slice);
    if (idf_row(slot_key[cur_slot], tag_of(la), 0, ROWS) == row &&
        idf_row(slot_key[cur_slot], tag_of(la), DEC_WAYS, ROWS) == row)
      lines.push_back(la);
  end
endfunction

// Random traffic over lines that meet the stuck word, with the fault in place
// for the whole of it. Every request must complete within its own bound, which
// the per-request watchdog checks, and the walk at the end checks the arrays
// and the occupancy counters.
task automatic err_stuck(string name, int bits, bit value);
  la_t pool[$];
  la_t hot[$];
  int s;
  int b;
  int r;
  int ops;
  tag_word_t mask;
  tag_word_t stuck;
  ecc_log_t e;
  bit [31:0] loss;
  bit [31:0] loss_seen;
  bit [31:0] irqs;
  s = ERR_SLICE;
  b = BUILD == 1 ? 0 : 5;
  r = $urandom_range(ROWS - 1);
  // valid and tag bit 0 stuck at 0, dirty and epoch stuck at 1
  if (value == 0) mask = bits == 1 ? tag_word_t'(1) << TE_VALID_BIT :
                                     (tag_word_t'(1) << TE_VALID_BIT) | tag_word_t'(1);
  else mask = bits == 1 ? tag_word_t'(1) << TE_DIRTY_BIT :
                          (tag_word_t'(1) << TE_DIRTY_BIT) | (tag_word_t'(1) << TE_EPOCH_BIT);
  stuck = value ? mask : '0;
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  set_backpressure(80);
  if (BUILD == 1) err_both_skews(s, r, 32, hot);
  else err_row_lines(s, b, r, 32, hot);
  foreach (hot[i]) pool.push_back(hot[i]);
  for (int i = 0; i < 96; i++) pool.push_back(rand_la(i % 2 == 0 ? s : -1));
  $display("%s: slice %0d bank %0d row %0d, mask %015x stuck at %0d, %0d lines meet the row",
           name, s, b, r, mask, value, hot.size());

  // Once an uncorrectable error has set the lost-data flag, misses of the
  // slice fail, so any line of the slice that a burst can reach may fail.
  foreach (pool[i])
    for (int k = -8; k <= 8; k++)
      if (slice_of(pool[i] + la_t'(k)) == s) err_ok[pool[i] + la_t'(k)] = 1;
  clear_ecc_log();
  err_stuck_on(s, b, r, mask, stuck);
  if (!$value$plusargs("OPS=%d", ops)) ops = 1500;

  // Two stuck bits at 0 agree with an invalid entry, so after an invalidation
  // the location is freed, and under the lost-data flag only full-line writes
  // fill it again. The flag is cleared now and then, so that misses keep
  // installing lines there. The poll runs on a module variable, because a
  // forked process in Verilator gets a copy of an automatic variable that it
  // only reads, and the poll would then never stop.
  loss_seen = 0;
  err_stuck_clearing = bits == 2;
  fork
    while (err_stuck_clearing) begin
      bit [31:0] v;
      wait_cycles(200);
      apb_rd(REG_LOSS, v);
      loss_seen |= v;
      if (v != 0) apb_wr(REG_LOSS, v);
    end
  join_none
  rnd_traffic(pool, ops);
  wait_idle();
  err_stuck_clearing = 0;
  wait_cycles(260);
  set_backpressure(100);
  err_read_log(e, loss, irqs);
  loss_seen |= loss;
  err_stuck_off();
  err_ok.delete();
  $display("%s: %0d reads of the word, %0d with a bit off, %0d writes, table state %0d, %0d and %0d errors expected, %0d dirty lines lost; %s LOSS %x IRQ_STATUS %x",
           name, err_stuck_reads, err_stuck_reads_off, err_stuck_writes, err_stuck_state,
           err_stuck_corr, err_stuck_uncorr, err_stuck_lost.size(), ecc_str(e), loss, irqs);

  // the fault has to have been met, and a single stuck bit retires its location
  if (err_stuck_reads_off == 0) fail($sformatf("%s: no read of the stuck word met a bit off", name));
  if (bits == 1 && err_stuck_state != ERR_RETIRED)
    fail($sformatf("%s: the rules never retired the location", name));

  // the log as the repair table rules give it
  if (e.corr != 32'(err_stuck_corr) || e.uncorr != 32'(err_stuck_uncorr))
    fail($sformatf("%s: %s, expected ECC_CORR %0d and ECC_UNCORR %0d", name, ecc_str(e),
                   err_stuck_corr, err_stuck_uncorr));
  if (err_stuck_first_kind != 0) err_stuck_capture(name, e, s, b, r);
  if (err_stuck_corr != 0 && !irqs[IRQ_ECC_CORR])
    fail($sformatf("%s: IRQ_STATUS %08x lacks ECC_CORR", name, irqs));
  if (err_stuck_uncorr != 0) begin
    if (loss_seen != (32'd1 << s))
      fail($sformatf("%s: LOSS read %08x, expected slice %0d alone", name, loss_seen, s));
    if (!irqs[IRQ_ECC_UNCORR]) fail($sformatf("%s: IRQ_STATUS %08x lacks ECC_UNCORR", name, irqs));
  end else if (loss_seen != 0) begin
    fail($sformatf("%s: LOSS read %08x without an uncorrectable error", name, loss_seen));
  end
  apb_wr(REG_LOSS, loss);
  clear_ecc_log();

  // A retired location reads as an invalid entry and is never written again,
  // so the walk is given an invalid word that the block wrote elsewhere.
  if (err_stuck_state == ERR_RETIRED) begin
    snapshot();
    write_tag(s, b, r, rk_invalid_word());
  end

  // the lines read back once the fault is gone
  foreach (pool[i])
    if (!lost.exists(pool[i])) expect_resp(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1), OKAY);
  wait_idle();
  finish_test(name);
endtask

// RELOCATION MERGE BEFORE THE SOURCE READ (SKEWED BUILD)
// As in the motion-write tests, a flood of read hits keeps the destination
// passes of a captured row waiting behind demand. As soon as the pointer shows
// the capture, two bits of one word of each captured line's source entry are
// flipped and the line takes a partial write into that word. Whenever the
// write merged, before or after the source read, it must be answered as a
// partial write to the line out of motion: SLVERR with the word left poisoned
// for a dirty line, OKAY after a refetch for a clean one.
localparam int ERR_MERGE_SLICE = 1;
localparam int ERR_MERGE_WORD = 2;      // word 2 of beat 1: bytes 48 to 55 of the line
localparam int ERR_MERGE_BEAT = 1;
localparam int ERR_MERGE_LINES = 4;     // lines of a row written, all flipped in one half cycle
// On a design that answered such writes at once, the flood held each
// destination pass 116 to 153 cycles behind the AW of its line's write, and
// the write merged and was answered 20 to 50 cycles ahead of the pass. A pass
// at least this far behind the AW is taken as a merge before the source read.
localparam int ERR_MERGE_EARLY = 100;

// tag writes of one slice, from the RAM models' write ports
int err_tlog_slice = -1;
tag_event_t err_tlog [$];

`ifndef BSLC_TB_NETLIST
for (genvar es = 0; es < SLICES; es++) begin : g_err_tlog
  for (genvar eb = 0; eb < TAG_BANKS; eb++) begin : g_bank
    always @(posedge clk) begin
      if (err_tlog_slice == es && u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.we) begin
        tag_event_t e;
        e.t = cycle;
        e.bank = eb;
        e.row = int'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.waddr);
        e.word = tag_word_t'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.wdata);
        err_tlog.push_back(e);
      end
    end
  end
end
`endif

// flip bits of a stored word in this half cycle, recorded as flip_bits does
task automatic err_flip_now(int slice, int array, int index, bit [287:0] mask);
  flip_t f;
  poke_slice = slice;
  poke_array = array;
  poke_index = index;
  poke_mask = mask;
  ->poke_ev;
  #1;
  f.slice = slice;
  f.array = array;
  f.index = index;
  f.orig = poke_orig;
  f.mask = mask;
  flips.push_back(f);
endtask

task automatic err_merge(string name, bit dirty);
  int s;
  int flipped;
  int early;
  int merged_clean;
  int log_start;
  bit [287:0] mask;
  bit [31:0] strb;
  ecc_log_t e;
  bit [31:0] irqs;
  la_t written[$];
  bit done_lines [la_t];          // lines written in motion, kept out of the floods
  if (BUILD == 1) begin
    $display("TEST FAILED %s: this test needs the skewed build", name);
    $finish;
  end
  s = ERR_MERGE_SLICE;
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  rk_setup(64);
  dn_log_en = 1;
  rk_fill(s, BANKS * ROWS / 2, dirty);
  mask = (288'(1) << (64 * ERR_MERGE_WORD + 9)) | (288'(1) << (64 * ERR_MERGE_WORD + 44));
  strb = 32'h0E << (8 * ERR_MERGE_WORD);
  rk_start({$urandom, $urandom, $urandom, $urandom});
  clear_ecc_log();
  log_start = dn_log.size();
  flipped = 0;
  early = 0;
  merged_clean = 0;
  err_tlog_slice = s;

  for (int t = 0; t < 8 && reloc_ptr[s] < ROWS - 4; t++) begin
    rk_entry_t lines[$];
    la_t flood[$];
    int p;
    int n;
    int start;
    int sw [int];
    longint unsigned t_gone [int];
    wait_reloc_quiet();
    snapshot();
    p = reloc_ptr[s];
    rk_row_lines(s, p, lines);
    while (lines.size() > ERR_MERGE_LINES) lines.pop_back();
    foreach (lines[i])
      if (lines[i].dirty != dirty) fail($sformatf("%s: line %09x dirty %0d", name, lines[i].la,
                                                  lines[i].dirty));
    for (int b = 0; b < loop_banks; b++)
      for (int r = p + 4; r < ROWS; r++)
        if (tag_img[s][b][r][38] && tag_img[s][b][r][36] == cur_slot && flood.size() < 64 &&
            !done_lines.exists(la_of(s, tag_img[s][b][r][31:0])))
          flood.push_back(la_of(s, tag_img[s][b][r][31:0]));
    if (lines.size() == 0 || flood.size() == 0) begin
      rk_access(s, rk_need(s, p + 1));
      continue;
    end
    err_tlog.delete();
    n = rk_need(s, p + 2) + 96;
    for (int i = 0; i < n; i++)
      void'(rd(rk_next_port(), 8'(i % 4), pa_of(flood[i % flood.size()]) + 32 * (i % 2), 0));

    // the capture, then the flips and the writes in the next half cycle
    start = int'(cycle);
    while (reloc_ptr[s] == p && int'(cycle) - start < 10000) @(posedge clk);
    if (reloc_ptr[s] == p) begin
      fail($sformatf("%s: row %0d not captured", name, p));
      break;
    end
    @(negedge clk);
    foreach (lines[i]) err_flip_now(s, 1 + ERR_MERGE_BEAT, lines[i].bank * ROWS + p, mask);
    foreach (lines[i]) begin
      sw[i] = wr(rk_next_port(), 8'h28 + 8'(i), pa_of(lines[i].la) + 32 * ERR_MERGE_BEAT, 0, 5,
                 INCR, CACHE_WBACK, 0, 2);
      wstrb[sw[i]][0] = strb;
      expect_resp(sw[i], dirty ? SLVERR : OKAY);
      written.push_back(lines[i].la);
      done_lines[lines[i].la] = 1;
      flipped++;
    end
    wait_idle();
    wait_reloc_quiet();

    // when each line left its source, and how its destination was first written
    foreach (lines[i]) begin
      bit dest_seen;
      dest_seen = 0;
      foreach (err_tlog[k]) begin
        tag_word_t wd;
        wd = err_tlog[k].word;
        if (err_tlog[k].bank == lines[i].bank && err_tlog[k].row == p) begin
          if (!t_gone.exists(i) && (!wd[38] || wd[31:0] != tag_of(lines[i].la)))
            t_gone[i] = err_tlog[k].t;
          continue;
        end
        if (!dest_seen && wd[38] && wd[31:0] == tag_of(lines[i].la)) begin
          dest_seen = 1;
          if (!dirty && wd[37]) merged_clean++;
        end
      end
      if (!t_gone.exists(i)) begin
        fail($sformatf("%s: line %09x never left row %0d", name, lines[i].la, p));
        continue;
      end
      if (!dest_seen) fail($sformatf("%s: line %09x has no destination", name, lines[i].la));
      if (txn[sw[i]].beats == 1 && txn[sw[i]].t_addr + ERR_MERGE_EARLY <= t_gone[i]) early++;
    end
  end
  err_tlog_slice = -1;
  $display("%s: %0d lines written in motion, %0d of them at least %0d cycles ahead of their pass, %0d clean lines first written dirty at their destination",
           name, flipped, early, ERR_MERGE_EARLY, merged_clean);
  if (early == 0) fail($sformatf("%s: the case did not take place", name));

  // A write that merges at the source reads the word itself. In a dirty line
  // the word stays poisoned there, and the source read and every later move
  // of the line find it again. In a clean line the write's refetch leaves
  // the source read nothing to find.
  ecc_read(e);
  apb_rd(REG_IRQ_STATUS, irqs);
  if (e.corr != 0 || e.uncorr < 32'(flipped) || (!dirty && e.uncorr != 32'(flipped)))
    fail($sformatf("%s: %s, expected no correctable and %0d%s uncorrectable errors", name,
                   ecc_str(e), flipped, dirty ? " or more" : ""));
  if (!e.info[0] || !e.info[1] || e.info[3:2] != 2'd1 || e.info[5:4] != 2'(s) || !e.info[6])
    fail($sformatf("%s: capture %s, expected an uncorrectable data error of slice %0d", name,
                   ecc_str(e), s));
  if (dirty && !irqs[IRQ_ECC_UNCORR])
    fail($sformatf("%s: IRQ_STATUS %08x lacks ECC_UNCORR", name, irqs));
  if (!dirty && (!irqs[IRQ_ECC_CORR] || irqs[IRQ_ECC_UNCORR]))
    fail($sformatf("%s: IRQ_STATUS %08x, expected ECC_CORR alone", name, irqs));
  foreach (written[i]) begin
    int refetches;
    refetches = err_dn_reads(written[i], MID_REFETCH, log_start);
    if (dirty ? refetches != 0 : refetches != 1)
      fail($sformatf("%s: %0d refetches of line %09x", name, refetches, written[i]));
  end

  // A dirty line keeps the word poisoned until a full-line write. A clean one
  // reads back memory's data under the written bytes, which the model checks.
  foreach (written[i]) expect_resp(rd(i % PORTS, 8'h24, pa_of(written[i]), 1), dirty ? SLVERR : OKAY);
  wait_idle();
  if (dirty) begin
    foreach (written[i]) expect_resp(wr(i % PORTS, 8'h25, pa_of(written[i]), 1), OKAY);
    wait_idle();
    foreach (written[i]) expect_resp(rd(i % PORTS, 8'h26, pa_of(written[i]), 1), OKAY);
    wait_idle();
  end
  finish_test(name);
endtask

// FAILED REFETCH OF A CLEAN LINE
// A clean line with an uncorrectable word is refetched, and memory answers
// the refetch with an error. A read and then a partial write into the failing
// word are the requesters. Each finds the word once before the refetch and
// once when it completes as for a dirty line, so two errors are counted.
// After the read the line stays clean and the next access refetches it, and
// after the write it is dirty with the word poisoned.
task automatic err_refetch(string name, bit [1:0] code);
  la_t x;
  la_t y;
  la_t one[$];
  where_t w;
  int log_start;
  int sr;
  int sw;
  int s;
  ecc_log_t e;
  bit [31:0] irqs;
  bit [287:0] mask;
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  dn_log_en = 1;
  mask = (288'(1) << 70) | (288'(1) << 101);    // word 1

  // a read waits for the refetch
  x = rand_la(1);
  one.push_back(x);
  install_clean(one);
  wait_idle();
  locate(x, w);
  s = slice_of(x);
  clear_ecc_log();
  flip_bits(s, 1, w.dent, mask);
  dn_rd_err[x] = code;
  dn_rd_err_count[x] = 1;
  log_start = dn_log.size();
  sr = rd(0, 8'h31, pa_of(x), 1);
  expect_resp(sr, code);
  wait_idle();
  if (err_dn_reads(x, MID_REFETCH, log_start) != 1)
    fail($sformatf("%s: %0d refetches of line %09x, expected 1", name,
                   err_dn_reads(x, MID_REFETCH, log_start), x));
  ecc_read(e);
  apb_rd(REG_IRQ_STATUS, irqs);
  ecc_expect_counts({name, " read"}, e, 0, 2);
  ecc_expect_capture({name, " read"}, e, 1, 1, s, {1'b0, 14'(w.dent)}, 1, x, 1);
  if (!irqs[IRQ_ECC_UNCORR])
    fail($sformatf("%s read: IRQ_STATUS %08x lacks ECC_UNCORR", name, irqs));
  snapshot();
  if (!resident(x)) fail($sformatf("%s: line %09x left the cache after the failed refetch", name, x));

  // the next access refetches, and memory answers
  clear_ecc_log();
  log_start = dn_log.size();
  expect_resp(rd(1, 8'h32, pa_of(x), 1), OKAY);
  wait_idle();
  if (err_dn_reads(x, MID_REFETCH, log_start) != 1)
    fail($sformatf("%s: %0d refetches of line %09x on the access after, expected 1", name,
                   err_dn_reads(x, MID_REFETCH, log_start), x));
  ecc_read(e);
  ecc_expect_counts({name, " second read"}, e, 0, 1);

  // a partial write into the failing word waits for the refetch
  y = rand_la(3);
  one.delete();
  one.push_back(y);
  install_clean(one);
  wait_idle();
  locate(y, w);
  s = slice_of(y);
  clear_ecc_log();
  flip_bits(s, 1, w.dent, mask);
  dn_rd_err[y] = code;
  dn_rd_err_count[y] = 1;
  log_start = dn_log.size();
  sw = wr(2, 8'h33, pa_of(y), 0, 5, INCR, CACHE_WBACK, 0, 2);
  wstrb[sw][0] = 32'h0000_3C00;               // bytes 10 to 13, inside word 1
  expect_resp(sw, code);
  wait_idle();
  if (err_dn_reads(y, MID_REFETCH, log_start) != 1)
    fail($sformatf("%s: %0d refetches of line %09x for the write, expected 1", name,
                   err_dn_reads(y, MID_REFETCH, log_start), y));
  ecc_read(e);
  apb_rd(REG_IRQ_STATUS, irqs);
  ecc_expect_counts({name, " write"}, e, 0, 2);
  if (!irqs[IRQ_ECC_UNCORR])
    fail($sformatf("%s write: IRQ_STATUS %08x lacks ECC_UNCORR", name, irqs));

  // The write left the line dirty with the word still poisoned, so a read
  // fails without a refetch until a full-line write replaces the word. The
  // other words of the beat still hold memory's data.
  log_start = dn_log.size();
  expect_resp(rd(3, 8'h34, pa_of(y), 1), SLVERR);
  wait_idle();
  if (err_dn_reads(y, MID_REFETCH, log_start) != 0)
    fail($sformatf("%s: line %09x refetched after the failed write had made it dirty", name, y));
  snapshot();
  w = find_line(y);
  if (!w.found || !w.dirty)
    fail($sformatf("%s: line %09x found %0d dirty %0d after the failed write", name, y, w.found,
                   w.dirty));
  else
    for (int k = 0; k < BEAT_BYTES; k++)
      if (k / 8 != 1 && col_img[s][0][w.dent][8*k+:8] != mem_line(y)[8*k+:8])
        fail($sformatf("%s: byte %0d of line %09x holds %02x after the failed write, memory %02x",
                       name, k, y, col_img[s][0][w.dent][8*k+:8], mem_line(y)[8*k+:8]));
  expect_resp(wr(0, 8'h35, pa_of(y), 1), OKAY);
  wait_idle();
  expect_resp(rd(1, 8'h36, pa_of(y), 1), OKAY);
  wait_idle();
  finish_test(name);
endtask

// OWNER RECORDS
// The owner record RAM is reached only where the build has one, so its
// backdoor is compiled in by the test lines that use it.
localparam bit [5:0] ERR_OWNER_PART0 = 6'b000001;
localparam bit [5:0] ERR_OWNER_VALID = 6'b010000;

function automatic bit [5:0] err_owner_word(bit valid, bit [3:0] part);
  return {^{valid, part}, valid, part};
endfunction

int err_owner_slice = -1;
int err_owner_index;
bit [5:0] err_owner_mask;
bit [5:0] err_owner_read;
event err_owner_ev;

`ifndef BSLC_TB_NETLIST
for (genvar es = 0; es < SLICES; es++) begin : g_err_owner
  for (genvar eb = 0; eb < TAG_BANKS; eb++) begin : g_bank
    always @(err_owner_ev) begin
      if (err_owner_slice == es && err_owner_index / ROWS == eb) begin
        err_owner_read = 6'(u_dut.g_slice[es].u_slice.u_sctl.u_occ.g_bank[eb].u_owner_ram.mem[err_owner_index % ROWS]);
        u_dut.g_slice[es].u_slice.u_sctl.u_occ.g_bank[eb].u_owner_ram.mem[err_owner_index % ROWS] =
            err_owner_read ^ err_owner_mask;
      end
    end
  end
end
`endif

// flip bits of one record, a zero mask only reads it
task automatic err_owner_flip(int slice, int bank, int row, bit [5:0] mask, output bit [5:0] word);
  @(negedge clk);
`ifdef BSLC_TB_NETLIST
  fail("the owner-record backdoor is left out on the netlist");
`endif
  err_owner_slice = slice;
  err_owner_index = bank * ROWS + row;
  err_owner_mask = mask;
  ->err_owner_ev;
  #1;
  word = err_owner_read;
  err_owner_slice = -1;
endtask

task automatic err_occ(int part, output int n);
  bit [31:0] v;
  apb_rd(REG_PART_OCC + 12'(16 * part), v);
  n = int'(v[16:0]);
endtask

// An owner-record error is correctable, names the tag location and no line.
task automatic err_owner_log(string what, int s, int bank, int row, int min_corr, int max_corr);
  ecc_log_t e;
  bit [31:0] loss;
  bit [31:0] irqs;
  err_read_log(e, loss, irqs);
  if (e.corr < 32'(min_corr) || e.corr > 32'(max_corr) || e.uncorr != 0)
    fail($sformatf("%s: %s, expected %0d to %0d correctable errors and no uncorrectable one", what,
                   ecc_str(e), min_corr, max_corr));
  if (!e.info[0] || e.info[1] || e.info[3:2] != 2'd3 || e.info[5:4] != 2'(s) || e.info[6] ||
      e.info[15:8] != 0 || e.info[31:16] != 0)
    fail($sformatf("%s: %s, expected VALID, UNCORR 0, ARRAY 3, SLICE %0d, LINE_VALID 0, SYNDROME 0",
                   what, ecc_str(e), s));
  if (e.loc != 32'({5'(bank), 10'(row)}))
    fail($sformatf("%s: ECC_LOC %08x, expected bank %0d row %0d", what, e.loc, bank, row));
  if (e.addr_l != 0 || e.addr_h != 0)
    fail($sformatf("%s: ECC_ADDR %02x_%08x without LINE_VALID", what, e.addr_h, e.addr_l));
  if (!irqs[IRQ_ECC_CORR] || irqs[IRQ_ECC_UNCORR])
    fail($sformatf("%s: IRQ_STATUS %08x, expected ECC_CORR alone", what, irqs));
  if (loss != 0) fail($sformatf("%s: LOSS %08x after an owner-record error", what, loss));
endtask

// The record of an invalid location claims a line, and then the record of a
// resident line names another partition. The counters must stay equal to the
// lines they count, which the walk at the end checks as well.
task automatic err_owner(string name);
  la_t x;
  la_t hot[$];
  where_t w;
  int s;
  int b2;
  int r2;
  int occ [16];
  int now;
  bit [5:0] word;
  bit [5:0] after;
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  s = ERR_SLICE;

  // a dirty line of partition 5, and lines of every partition in the other
  // slices, which the evictions below leave alone
  x = rand_la(s);
  expect_resp(wr(0, 8'h40, pa_of(x), 1, 5, INCR, CACHE_WBACK, 4'd5), OKAY);
  for (int i = 0; i < 16; i++)
    void'(wr(i % PORTS, 8'h41, pa_of(rand_la((s + 1 + i % 3) % SLICES)), 1, 5, INCR, CACHE_WBACK,
             4'(i)));
  wait_idle();
  locate(x, w);
  err_owner_flip(s, w.bank, w.row, 6'b0, word);
  if (word != err_owner_word(1, 5))
    fail($sformatf("%s: owner record of line %09x reads %06b, expected %06b", name, x, word,
                   err_owner_word(1, 5)));
  foreach (occ[p]) err_occ(p, occ[p]);

  // an invalid location whose record claims a line of partition 0, then a
  // read miss of partition 7 that meets it
  snapshot();
  b2 = -1;
  for (int b = 0; b < loop_banks && b2 < 0; b++)
    for (int r = 0; r < loop_rows && b2 < 0; r++)
      if (!tag_img[s][b][r][TE_VALID_BIT]) begin
        b2 = b;
        r2 = r;
      end
  if (b2 < 0) begin
    fail($sformatf("%s: no invalid location in slice %0d", name, s));
    finish_test(name);
  end
  clear_ecc_log();
  err_owner_flip(s, b2, r2, ERR_OWNER_VALID, word);
  if (word != err_owner_word(0, 0))
    fail($sformatf("%s: owner record of invalid bank %0d row %0d reads %06b", name, b2, r2, word));
  err_row_lines(s, b2, r2, 1, hot);
  expect_resp(rd(2, 8'h43, pa_of(hot[0]), 1, 5, INCR, CACHE_WBACK, 4'd7), OKAY);
  wait_idle();
  err_owner_log({name, " invalid location"}, s, b2, r2, 1, 1);
  err_owner_flip(s, b2, r2, 6'b0, after);
  snapshot();
  if (!tag_img[s][b2][r2][TE_VALID_BIT] && after != err_owner_word(0, 0))
    fail($sformatf("%s: owner record of invalid bank %0d row %0d reads %06b after the read", name,
                   b2, r2, after));
  err_occ(0, now);
  if (now != occ[0]) fail($sformatf("%s: PART_OCC[0] %0d, %0d before the flip", name, now, occ[0]));
  err_occ(7, now);
  if (now != occ[7] + 1)
    fail($sformatf("%s: PART_OCC[7] %0d after one fill, %0d before", name, now, occ[7]));

  // the partition bit flipped, so the record names partition 4 with bad parity
  foreach (occ[p]) err_occ(p, occ[p]);
  clear_ecc_log();
  err_owner_flip(s, w.bank, w.row, ERR_OWNER_PART0, word);
  expect_resp(rd(1, 8'h42, pa_of(x), 1), OKAY);
  wait_idle();
  err_owner_log({name, " resident line"}, s, w.bank, w.row, 1, 1);
  err_owner_flip(s, w.bank, w.row, 6'b0, after);
  if (after != err_owner_word(1, 5))
    fail($sformatf("%s: owner record of line %09x reads %06b after the read, expected %06b", name,
                   x, after, err_owner_word(1, 5)));
  for (int p = 0; p < 16; p++) begin
    err_occ(p, now);
    if (now != occ[p])
      fail($sformatf("%s: PART_OCC[%0d] %0d after the read, %0d before the flip", name, p, now,
                     occ[p]));
  end
  evict(x);
  wait_idle();
  err_occ(5, now);
  if (now != occ[5] - 1)
    fail($sformatf("%s: PART_OCC[5] %0d after the eviction, expected %0d", name, now, occ[5] - 1));
  err_occ(4, now);
  if (now != occ[4]) fail($sformatf("%s: PART_OCC[4] %0d after the eviction, expected %0d", name, now, occ[4]));

  finish_test(name);
endtask

// DISPATCH
task automatic run_test_err(string name, output bit found);
  found = 1;
  case (name)
    "err_stuck_tag1_s0": err_stuck(name, 1, 0);
    "err_stuck_tag1_s1": err_stuck(name, 1, 1);
    "err_stuck_tag2_s0": err_stuck(name, 2, 0);
    "err_stuck_tag2_s1": err_stuck(name, 2, 1);
    "err_stuck_col": err_stuck_col(name, 0);
    "err_stuck_col_rekey": err_stuck_col(name, 1);
    "err_stuck_five": err_stuck_five(name);
    "err_merge_dirty": err_merge(name, 1);
    "err_merge_clean": err_merge(name, 0);
    "err_refetch_slverr": err_refetch(name, SLVERR);
    "err_refetch_decerr": err_refetch(name, DECERR);
    "err_owner": err_owner(name);
    default: found = 0;
  endcase
endtask
