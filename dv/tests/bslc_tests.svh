// HELPERS
function automatic la_t rand_la(int slice = -1);
  la_t la;
  la = {4'h0, $urandom} & 34'h0_3FFF_FFFF;
  la[33:30] = 4'h1;
  if (slice >= 0) la = la_of(slice, tag_of(la));
  return la;
endfunction

// figure names carry the build, so both builds can report in one run
function automatic string fig_name(string base);
  return BUILD == 1 ? {base, "_dec"} : base;
endfunction

function automatic string build_name();
  return BUILD == 1 ? "decoupled build" : "skewed build";
endfunction

function automatic la_t pt_la();
  la_t la;
  la = rand_la();
  la[33:30] = 4'h8;
  return la;
endfunction

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

task automatic wait_txn(int s, int limit = 100000);
  int start;
  start = int'(cycle);
  while (!txn[s].done) begin
    @(posedge clk);
    if (int'(cycle) - start > limit) begin
      fail($sformatf("serial %0d not complete after %0d cycles", s, limit));
      return;
    end
  end
endtask

function automatic bit [31:0] dn_reads();
  bit [31:0] n;
  n = 0;
  for (int m = 0; m < SLICES; m++) n += 32'(dn_ar_count[m]);
  return n;
endfunction

function automatic bit [31:0] dn_writes();
  bit [31:0] n;
  n = 0;
  for (int m = 0; m < SLICES; m++) n += 32'(dn_aw_count[m]);
  return n;
endfunction

// a random legal burst inside the 4 KiB page of its first line
task automatic rand_burst(la_t la, output addr_t addr, output int len, output int size,
                          output bit [1:0] burst);
  int kind;
  addr_t page_end;
  kind = $urandom_range(9);
  addr = pa_of(la);
  burst = INCR;
  size = 5;
  len = 1;
  case (kind)
    0, 1, 2: ;
    3: len = 2 * $urandom_range(1, 4) - 1;
    4: begin
      size = $urandom_range(4);
      len = $urandom_range(15);
      addr = addr + ($urandom_range(63) & ~((1 << size) - 1));
    end
    5: begin
      len = $urandom_range(3);
      addr = addr + $urandom_range(63);
    end
    6: begin
      size = $urandom_range(2, 5);
      len = (1 << $urandom_range(1, 4)) - 1;
      addr = addr + ($urandom_range(63) & ~((1 << size) - 1));
    end
    7: begin
      burst = FIXED;
      size = $urandom_range(5);
      len = $urandom_range(7);
      addr = addr + ($urandom_range(63) & ~((1 << size) - 1));
    end
    default: begin
      size = 5;
      len = 0;
      addr = addr + 32 * $urandom_range(1);
    end
  endcase
  if (burst == INCR) begin
    page_end = (addr | 40'hFFF) + 1;
    while ((addr & ~((40'd1 << size) - 1)) + ((len + 1) << size) > page_end) len = len / 2;
  end
endtask

// RANDOM TRAFFIC OVER A POOL OF LINES
int rnd_pt_pct = 0;          // share of pass-through transactions, on their own lines
int rnd_noalloc_pct = 0;
int rnd_sparse_pct = 20;
int rnd_write_pct = 50;

task automatic rnd_traffic(la_t pool[$], int count, int ports_mask = 4'hF);
  for (int n = 0; n < count; n++) begin
    int p;
    addr_t addr;
    int len;
    int size;
    bit [1:0] burst;
    bit [3:0] cache;
    bit [7:0] id;
    la_t la;
    int s;
    do p = $urandom_range(3); while (!ports_mask[p]);
    la = pool[$urandom_range(pool.size() - 1)];
    rand_burst(la, addr, len, size, burst);
    id = $urandom_range(7);
    cache = CACHE_WBACK;
    if ($urandom_range(99) < rnd_noalloc_pct) cache = $urandom_range(1) ? CACHE_WALLOC : CACHE_RALLOC;
    if ($urandom_range(99) < rnd_pt_pct) begin
      cache = $urandom_range(1) ? CACHE_DEVICE : CACHE_NOALLOC;
      addr[39:36] = 4'h8;
      no_alloc[addr[39:6]] = 1;
    end
    if ($urandom_range(99) < rnd_write_pct)
      s = wr(p, id, addr, len, size, burst, cache, $urandom_range(15),
             $urandom_range(99) < rnd_sparse_pct ? 1 : 0);
    else s = rd(p, id, addr, len, size, burst, cache, $urandom_range(15));
    txn[s].lock = $urandom_range(9) == 0;
    txn[s].prot = 3'($urandom);
    txn[s].qos = 4'($urandom);
    if ($urandom_range(3) == 0) @(posedge clk);
  end
endtask

task automatic set_backpressure(int pct);
  for (int p = 0; p < PORTS; p++) begin
    rready_pct[p] = pct;
    bready_pct[p] = pct;
    ar_gap_max[p] = 3;
    aw_gap_max[p] = 3;
    w_gap_max[p] = 2;
  end
  dn_ar_ready_pct = pct;
  dn_aw_ready_pct = pct;
  dn_w_ready_pct = pct;
  dn_jitter = 60;
endtask

// write full lines until every line of the list has been written once
task automatic install_dirty(la_t lines[$], bit [3:0] user = 0);
  foreach (lines[i])
    void'(wr(i % PORTS, 8'(i % 8), pa_of(lines[i]), 1, 5, INCR, CACHE_WBACK, user));
endtask

task automatic install_clean(la_t lines[$]);
  foreach (lines[i]) void'(rd(i % PORTS, 8'(i % 8), pa_of(lines[i]), 1));
endtask

// lines of one slice whose tags share a row in some bank under the current key
task automatic row_pairs(int slice, int count, output la_t first[$], output la_t second[$],
                         output int bank[$]);
  bit [31:0] owner [int];
  first.delete();
  second.delete();
  bank.delete();
  while (first.size() < count) begin
    bit [31:0] tag;
    tag = tag_of(rand_la(slice));
    for (int b = 0; b < loop_banks; b++) begin
      int key;
      key = b * ROWS + idf_row(slot_key[0], tag, b, ROWS);
      if (owner.exists(key) && owner[key] != tag) begin
        first.push_back(la_of(slice, owner[key]));
        second.push_back(la_of(slice, tag));
        bank.push_back(b);
        owner.delete(key);
        break;
      end
      owner[key] = tag;
    end
  end
endtask

// IDF CROSS-CHECK AGAINST THE VECTOR FILE
task automatic t_idf_vectors();
  int fd;
  int n;
  int bad;
  string path;
  string line;
  if (!$value$plusargs("IDF_VECTORS=%s", path)) path = "dv/tests/cases/idf_vectors.hex";
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    $display("TEST FAILED idf_vectors");
    $finish;
  end
  n = 0;
  bad = 0;
  while (!$feof(fd)) begin
    bit [127:0] key;
    bit [31:0] lane;
    bit [31:0] tag;
    bit [63:0] block;
    bit [31:0] rows [16];
    bit [191:0] c;
    int got;
    if ($fgets(line, fd) == 0) break;
    if (line.len() < 10 || line.substr(0, 1) == "//") continue;
    got = $sscanf(line, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", key,
                  lane, tag, block, rows[0], rows[1], rows[2], rows[3], rows[4], rows[5],
                  rows[6], rows[7], rows[8], rows[9], rows[10], rows[11], rows[12], rows[13],
                  rows[14], rows[15]);
    if (got != 20) begin
      fail($sformatf("%s: unreadable line '%s'", path, line));
      bad++;
      continue;
    end
    n++;
    if (idf_lane(key, lane[1:0], tag) != block) begin
      bad++;
      fail($sformatf("IDF key %032x lane %0d tag %08x: model %016x, vector %016x", key, lane,
                     tag, idf_lane(key, lane[1:0], tag), block));
    end
    c = idf_concat(key, tag);
    for (int b = 0; b < BANKS; b++)
      if (32'(c[10*b+:10]) != rows[b]) begin
        bad++;
        fail($sformatf("IDF key %032x tag %08x bank %0d: model row %0d, vector %0d", key, tag, b,
                       c[10*b+:10], rows[b]));
      end
    // row of every bank in both builds, skew s of the decoupled build taking field s
    for (int m = 0; m < 2; m++) begin
      dec_build = m[0];
      for (int b = 0; b < (m ? DEC_BANKS : BANKS); b++)
        if (idf_row(key, tag, b, 1024) != int'(rows[m ? b / DEC_WAYS : b])) begin
          bad++;
          fail($sformatf("IDF key %032x tag %08x build %0d bank %0d: model row %0d, vector %0d",
                         key, tag, m, b, idf_row(key, tag, b, 1024), rows[m ? b / DEC_WAYS : b]));
        end
    end
    dec_build = BUILD == 1;
  end
  $fclose(fd);
  // worked example of the specification
  begin
    bit [127:0] key;
    la_t la;
    int exp1024 [16] = '{1016, 69, 629, 879, 467, 381, 350, 531, 497, 162, 1013, 690, 9, 721,
                         304, 418};
    int exp128 [16] = '{120, 69, 117, 111, 83, 125, 94, 19, 113, 34, 117, 50, 9, 81, 48, 34};
    key = 128'h000102030405060708090A0B0C0D0E0F;
    la = 40'h87_6543_21C0 >> 6;
    if (la != 34'h2_1D95_0C87 || slice_of(la) != 1 || tag_of(la) != 32'h8765_4321 ||
        la_of(1, 32'h8765_4321) != la)
      fail($sformatf("address mapping of the worked example: la %09x slice %0d tag %08x", la,
                     slice_of(la), tag_of(la)));
    if (idf_lane(key, 0, 32'h8765_4321) != 64'hE5F5D3DB_E75117F8 ||
        idf_lane(key, 1, 32'h8765_4321) != 64'h09ACBF52_89F184D5 ||
        idf_lane(key, 2, 32'h8765_4321) != 64'h559044ED_68930B44)
      fail("worked example lanes differ");
    for (int m = 0; m < 2; m++) begin
      dec_build = m[0];
      for (int b = 0; b < (m ? DEC_BANKS : BANKS); b++) begin
        int f;
        f = m ? b / DEC_WAYS : b;
        if (idf_row(key, 32'h8765_4321, b, 1024) != exp1024[f])
          fail($sformatf("worked example build %0d bank %0d row %0d, expected %0d", m, b,
                         idf_row(key, 32'h8765_4321, b, 1024), exp1024[f]));
        if (idf_row(key, 32'h8765_4321, b, 128) != exp128[f])
          fail($sformatf("worked example build %0d bank %0d row %0d at 128 rows, expected %0d", m,
                         b, idf_row(key, 32'h8765_4321, b, 128), exp128[f]));
      end
    end
    dec_build = BUILD == 1;
    if (idf_f(0, 0) != 32'hCCCCCCCC) fail("F(0, 0) differs");
    if (idf_lane(0, 0, 0) != 64'h5E982076_8853EB39) fail("zero-key lane 0 of tag 0 differs");
  end
  if (n < 100) fail($sformatf("only %0d vectors read from %s", n, path));
  $display("idf_vectors: %0d vectors, %0d mismatches", n, bad);
  if (errors == 0) $display("TEST PASSED idf_vectors");
  else $display("TEST FAILED idf_vectors with %0d errors", errors);
  $finish;
endtask

task automatic expect_counts(string what, int part, int hits, int misses);
  bit [31:0] h;
  bit [31:0] m;
  apb_rd(12'h200 + 12'(16 * part), h);
  apb_rd(12'h204 + 12'(16 * part), m);
  if (int'(h) != hits || int'(m) != misses)
    fail($sformatf("%s: partition %0d counts %0d hits and %0d misses, expected %0d and %0d", what,
                   part, h, m, hits, misses));
endtask

// READS AND WRITES, HITS AND MISSES, EVERY BURST SHAPE
task automatic t_basic();
  la_t lines[$];
  la_t cold[$];
  bit [31:0] start_count;
  where_t w;
  start_block();
  for (int i = 0; i < 32; i++) lines.push_back(rand_la());
  for (int i = 0; i < 32; i++) cold.push_back(rand_la());

  // full-line write misses are installed without a fill
  start_count = dn_reads();
  install_dirty(lines, 3);
  wait_idle();
  if (dn_reads() != start_count)
    fail($sformatf("full-line write misses read memory %0d times", dn_reads() - start_count));
  expect_counts("write misses", 3, 0, 32);

  // read hits do not reach memory, and do not change the owner
  start_count = dn_reads();
  foreach (lines[i])
    void'(rd((i + 1) % PORTS, 8'(i % 4), pa_of(lines[i]), 1, 5, INCR, CACHE_WBACK, 7));
  wait_idle();
  if (dn_reads() != start_count) fail($sformatf("read hits read memory %0d times", dn_reads() - start_count));
  expect_counts("read hits", 7, 32, 0);

  // read misses fetch each line once
  start_count = dn_reads();
  foreach (cold[i]) void'(rd(i % PORTS, 8'(i % 2), pa_of(cold[i]), 1, 5, INCR, CACHE_WBACK, 9));
  wait_idle();
  if (dn_reads() - start_count != cold.size())
    fail($sformatf("%0d read misses made %0d memory reads", cold.size(), dn_reads() - start_count));
  expect_counts("read misses", 9, 0, 32);
  snapshot();
  foreach (lines[i]) begin
    w = find_line(lines[i]);
    if (!w.found || w.part != 3 || !w.dirty)
      fail($sformatf("line %09x: found %0d partition %0d dirty %0d, expected 1, 3, 1", lines[i],
                     w.found, w.part, w.dirty));
  end
  foreach (cold[i]) begin
    w = find_line(cold[i]);
    if (!w.found || w.part != 9 || w.dirty)
      fail($sformatf("line %09x: found %0d partition %0d dirty %0d, expected 1, 9, 0", cold[i],
                     w.found, w.part, w.dirty));
  end

  // partial writes to resident and new lines
  for (int i = 0; i < 16; i++) begin
    void'(wr(i % PORTS, 8'(i), pa_of(lines[i]), 1, 5, INCR, CACHE_WBACK, 0, 1));
    void'(wr(i % PORTS, 8'(i), pa_of(rand_la()), 0, 5, INCR, CACHE_WBACK, 0, 1));
  end
  wait_idle();

  // narrow, unaligned, WRAP, FIXED and multi-line bursts
  for (int i = 0; i < 8; i++) begin
    addr_t a;
    a = pa_of(lines[i]);
    void'(wr(0, 1, a + 8, 7, 2, INCR));
    void'(rd(1, 1, a + 8, 7, 2, INCR));
    void'(wr(2, 2, a + 5, 3, 5, INCR));
    void'(rd(3, 2, a + 17, 2, 5, INCR));
    void'(wr(1, 3, a + 16, 3, 3, WRAP));
    void'(rd(0, 3, a + 48, 3, 4, WRAP));
    void'(rd(2, 3, a + 32, 3, 5, WRAP));
    void'(wr(3, 4, a + 24, 3, 3, FIXED));
    void'(rd(3, 4, a + 8, 3, 2, FIXED));
    void'(rd(0, 5, pa_of(lines[i] & ~34'h3), 7, 5, INCR));
    void'(wr(1, 5, pa_of(cold[i] & ~34'h3), 7, 5, INCR, CACHE_WBACK, 0, 1));
    void'(rd(2, 6, a + 1, 30, 0, INCR));
    void'(wr(2, 6, a + 3, 12, 0, INCR));
  end
  wait_idle();

  // everything read back
  foreach (lines[i]) void'(rd(i % PORTS, 8'(7), pa_of(lines[i]), 1));
  foreach (cold[i]) void'(rd((i + 2) % PORTS, 8'(6), pa_of(cold[i]), 1));
  finish_test("basic");
endtask

// REGISTER HELPERS
localparam bit [11:0] REG_STATUS = 12'h00C;
localparam bit [11:0] REG_CTRL = 12'h008;
localparam bit [11:0] REG_IRQ_STATUS = 12'h020;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h024;
localparam bit [11:0] REG_ECC_CORR = 12'h050;
localparam bit [11:0] REG_ECC_UNCORR = 12'h054;
localparam bit [11:0] REG_ECC_INFO = 12'h058;
localparam bit [11:0] REG_ECC_LOC = 12'h05C;
localparam bit [11:0] REG_ECC_ADDR_L = 12'h060;
localparam bit [11:0] REG_ECC_ADDR_H = 12'h064;
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_BUILD = 12'h004;
localparam bit [11:0] REG_RELOC_PERIOD = 12'h010;
localparam bit [11:0] REG_RELOC_PTR = 12'h014;
localparam bit [11:0] REG_EPOCH_COUNT = 12'h018;
localparam bit [11:0] REG_LOSS = 12'h01C;
localparam bit [11:0] REG_MNT_CTRL = 12'h030;
localparam bit [11:0] REG_MNT_STATUS = 12'h034;
localparam bit [11:0] REG_PART_WEIGHT = 12'h100;
localparam bit [11:0] REG_PART_CAP = 12'h140;
localparam bit [11:0] REG_PART_HIT = 12'h200;
localparam bit [11:0] REG_PART_MISS = 12'h204;
localparam bit [11:0] REG_PART_OCC = 12'h208;
localparam int IRQ_MNT_DONE = 2;
localparam int IRQ_POISON_OVF = 3;
localparam int IRQ_EPOCH_DONE = 6;
localparam bit [31:0] IRQ_ALL = 32'h7F;
localparam int IRQ_ECC_UNCORR = 0;
localparam int IRQ_WB_ERR = 1;
localparam int IRQ_FILL_LOSS = 4;
localparam int IRQ_ECC_CORR = 5;

task automatic expect_irq_bit(int bit_index, string what);
  bit [31:0] v;
  apb_rd(REG_IRQ_STATUS, v);
  if (!v[bit_index])
    fail($sformatf("%s: IRQ_STATUS %08x lacks bit %0d", what, v, bit_index));
  wait_cycles(2);
  if (!irq) fail($sformatf("%s: irq low with IRQ_STATUS %08x enabled", what, v));
  apb_wr(REG_IRQ_STATUS, v);
  wait_cycles(3);
  apb_rd(REG_IRQ_STATUS, v);
  if (v != 0) fail($sformatf("%s: IRQ_STATUS %08x after write-one-to-clear", what, v));
  wait_cycles(2);
  if (irq) fail($sformatf("%s: irq high after clearing", what));
endtask

task automatic clear_ecc_log();
  apb_wr(REG_ECC_INFO, 32'h1);
  apb_wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
endtask

task automatic expect_ecc(string what, int corr, int uncorr, bit uncorr_info, int array,
                          int slice, bit [14:0] loc, bit line_known, la_t la);
  bit [31:0] c;
  bit [31:0] u;
  bit [31:0] info;
  bit [31:0] l;
  bit [31:0] al;
  bit [31:0] ah;
  apb_rd(REG_ECC_CORR, c);
  apb_rd(REG_ECC_UNCORR, u);
  apb_rd(REG_ECC_INFO, info);
  apb_rd(REG_ECC_LOC, l);
  apb_rd(REG_ECC_ADDR_L, al);
  apb_rd(REG_ECC_ADDR_H, ah);
  if (int'(c) != corr || int'(u) != uncorr)
    fail($sformatf("%s: ECC_CORR %0d ECC_UNCORR %0d, expected %0d and %0d", what, c, u, corr,
                   uncorr));
  if (!info[0] || info[1] != uncorr_info || info[3:2] != array || info[5:4] != slice)
    fail($sformatf("%s: ECC_INFO %08x, expected valid, uncorr %0d, array %0d, slice %0d", what,
                   info, uncorr_info, array, slice));
  if (l[14:0] != loc) fail($sformatf("%s: ECC_LOC %08x, expected %04x", what, l, loc));
  if (info[6] != line_known)
    fail($sformatf("%s: ECC_INFO.LINE_VALID %0d, expected %0d", what, info[6], line_known));
  if (line_known && {ah[7:0], al} != pa_of(la))
    fail($sformatf("%s: ECC_ADDR %02x%08x, expected %010x", what, ah[7:0], al, pa_of(la)));
endtask

// where a resident line sits, read through the backdoor
task automatic locate(la_t la, output where_t w);
  snapshot();
  w = find_line(la);
  if (!w.found) fail($sformatf("line %09x is not resident", la));
endtask

// full-line writes into one slice until the line has left the cache
task automatic evict(la_t victim, int limit = 8000);
  int s;
  int n;
  where_t w;
  s = slice_of(victim);
  n = 0;
  while (n < limit) begin
    la_t l[$];
    for (int i = 0; i < 256; i++) l.push_back(rand_la(s));
    install_dirty(l);
    wait_idle();
    n += 256;
    snapshot();
    w = find_line(victim);
    if (!w.found) return;
  end
  fail($sformatf("line %09x still resident after %0d fills", victim, limit));
endtask

// READ AND WRITE BACK MANY DIRTY LINES
task automatic t_dirty_wb();
  la_t pool[$];
  start_block();
  for (int i = 0; i < 24 * BANKS * ROWS / 4; i++) pool.push_back(rand_la());
  install_dirty(pool);
  wait_idle();
  if (dn_writes() == 0) fail("no writeback after filling the cache past its size");
  for (int i = 0; i < pool.size() / 8; i++)
    void'(wr(i % PORTS, 8'(i % 8), pa_of(pool[$urandom_range(pool.size() - 1)]) +
             32 * $urandom_range(1), $urandom_range(1), 5, INCR, CACHE_WBACK, 0, 1));
  wait_idle();
  foreach (pool[i]) void'(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1));
  $display("dirty_wb: %0d downstream writes, %0d reads", dn_writes(), dn_reads());
  finish_test("dirty_wb");
endtask

// NON-ALLOCATING ACCESSES
task automatic t_non_alloc();
  la_t a[$];
  la_t b[$];
  la_t c[$];
  bit [31:0] r0;
  bit [31:0] w0;
  start_block();
  for (int i = 0; i < 16; i++) begin
    a.push_back(rand_la());
    b.push_back(rand_la());
    c.push_back(rand_la());
    no_alloc[a[i]] = 1;
    no_alloc[b[i]] = 1;
  end
  install_dirty(c);
  wait_idle();

  // read misses without read-allocate, twice, reach memory each time
  r0 = dn_reads();
  foreach (a[i]) void'(rd(i % PORTS, 1, pa_of(a[i]), 1, 5, INCR, CACHE_WALLOC));
  wait_idle();
  foreach (a[i]) void'(rd((i + 1) % PORTS, 1, pa_of(a[i]), 1, 5, INCR, CACHE_NONE_ALLOC));
  wait_idle();
  if (dn_reads() - r0 != 2 * a.size())
    fail($sformatf("%0d non-allocating read misses made %0d memory reads", 2 * a.size(),
                   dn_reads() - r0));

  // write misses without write-allocate go around the cache
  w0 = dn_writes();
  r0 = dn_reads();
  foreach (b[i])
    void'(wr(i % PORTS, 2, pa_of(b[i]), 1, 5, INCR, i % 2 ? CACHE_RALLOC : CACHE_NONE_ALLOC, 0,
             i % 4 == 0 ? 0 : 1));
  wait_idle();
  if (dn_writes() - w0 != b.size())
    fail($sformatf("%0d non-allocating write misses made %0d memory writes", b.size(),
                   dn_writes() - w0));
  if (dn_reads() != r0) fail("non-allocating write misses read memory");

  // hits are served from the cache whatever the allocation bits
  r0 = dn_reads();
  w0 = dn_writes();
  foreach (c[i]) begin
    void'(rd(i % PORTS, 3, pa_of(c[i]), 1, 5, INCR, CACHE_WALLOC));
    void'(wr((i + 1) % PORTS, 3, pa_of(c[i]) + 32, 0, 5, INCR, CACHE_RALLOC, 0, 1));
  end
  wait_idle();
  if (dn_reads() != r0 || dn_writes() != w0)
    fail($sformatf("non-allocating hits made %0d memory reads and %0d writes", dn_reads() - r0,
                   dn_writes() - w0));
  foreach (b[i]) void'(rd(i % PORTS, 4, pa_of(b[i]), 1, 5, INCR, CACHE_WALLOC));
  foreach (c[i]) void'(rd(i % PORTS, 4, pa_of(c[i]), 1));
  finish_test("non_alloc");
endtask

// TWO LINES ON ONE ROW OF ONE BANK, BACK TO BACK
task automatic t_same_row();
  la_t first[$];
  la_t second[$];
  int bank[$];
  start_block();
  for (int s = 0; s < SLICES; s++) begin
    la_t f[$];
    la_t g[$];
    int b[$];
    row_pairs(s, 12, f, g, b);
    first = {first, f};
    second = {second, g};
    bank = {bank, b};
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
        // one port, consecutive cycles
        void'(rd(3, 1, x, 1));
        void'(rd(3, 2, y, 1));
        void'(wr(3, 1, x, 0, 5, INCR, CACHE_WBACK, 0, 1));
        void'(wr(3, 2, y, 0, 5, INCR, CACHE_WBACK, 0, 1));
      end
    endcase
    wait_idle();
    void'(rd(i % PORTS, 5, x, 1));
    void'(rd((i + 1) % PORTS, 5, y, 1));
  end
  finish_test("same_row");
endtask

// A SAME-ID BURST OVER TWO SLICES, THE SECOND ANSWERING FIRST
task automatic t_split_burst();
  la_t l0;
  la_t l2;
  int s1;
  int s2;
  int s3;
  start_block();
  do l0 = rand_la(); while (l0[5:0] == 6'h3F || slice_of(l0) == slice_of(l0 + 1));
  l2 = rand_la(slice_of(l0 + 1));
  dn_rd_lat[slice_of(l0)] = 600;
  s1 = rd(0, 8'h09, pa_of(l0), 3);
  s2 = rd(0, 8'h09, pa_of(l2), 1);
  s3 = rd(0, 8'h0A, pa_of(rand_la(slice_of(l0 + 1))), 1);
  wait_idle();
  if (!dn_fill_done.exists(l0) || !dn_fill_done.exists(l0 + 1) ||
      dn_fill_done[l0 + 1] >= dn_fill_done[l0])
    fail("the second slice did not answer first");
  if (txn[s2].t_data <= txn[s1].t_done)
    fail("a same-ID read left before the burst ahead of it");
  if (txn[s3].t_done >= txn[s1].t_done)
    $display("split_burst: the other ID did not overtake (allowed)");
  dn_rd_lat[slice_of(l0)] = 100;
  finish_test("split_burst");
endtask

// PASS-THROUGH ORDER AND ATTRIBUTES
task automatic t_pass();
  int reads [PORTS][$];
  int writes [PORTS][$];
  start_block();
  dn_log_en = 1;
  for (int p = 0; p < PORTS; p++) begin
    for (int k = 0; k < 12; k++) begin
      int s;
      la_t la;
      la = pt_la();
      no_alloc[la] = 1;
      if (k % 2) begin
        s = new_txn(p, 1, 8'($urandom_range(3)), pa_of(la), $urandom_range(15), 5, INCR,
                    k % 4 == 1 ? CACHE_DEVICE : CACHE_NOALLOC, 4'hF);
        for (int b = 0; b <= int'(txn[s].len); b++) begin
          wdata[s].push_back({8{$urandom}});
          wstrb[s].push_back($urandom);
        end
        aw_q[p].push_back(s);
        w_q[p].push_back(s);
        writes[p].push_back(s);
      end else begin
        s = new_txn(p, 0, 8'($urandom_range(3)), pa_of(la), $urandom_range(15), 4,
                    k % 4 == 0 ? INCR : WRAP, k % 4 == 0 ? CACHE_DEVICE : CACHE_NOALLOC, 4'h3);
        if (txn[s].burst == WRAP) begin
          txn[s].len = 8'd3;
          txn[s].addr = txn[s].addr + 16;
        end
        ar_q[p].push_back(s);
        reads[p].push_back(s);
      end
      txn[s].prot = 3'($urandom);
      txn[s].qos = 4'($urandom);
      txn[s].lock = $urandom_range(1);
    end
    // same ID, one cacheable and one pass-through
    void'(rd(p, 8'h20, pa_of(rand_la()), 1));
    reads[p].push_back(rd(p, 8'h20, pa_of(pt_la()), 0, 5, INCR, CACHE_DEVICE));
  end
  wait_idle();
  for (int p = 0; p < PORTS; p++) begin
    int order[$];
    for (int i = 1; i < reads[p].size(); i++)
      if (txn[reads[p][i]].t_data <= txn[reads[p][i-1]].t_data)
        fail($sformatf("port %0d pass-through read %0d answered before the one accepted ahead",
                       p, reads[p][i]));
    for (int i = 1; i < writes[p].size(); i++)
      if (txn[writes[p][i]].t_done <= txn[writes[p][i-1]].t_done)
        fail($sformatf("port %0d pass-through write %0d answered before the one accepted ahead",
                       p, writes[p][i]));
    // downstream copies, in acceptance order with unchanged attributes
    foreach (dn_log[i]) if (dn_log[i].master == p && dn_log[i].id == MID_PASS) order.push_back(i);
    if (order.size() != reads[p].size() + writes[p].size())
      fail($sformatf("master %0d carried %0d pass-through requests, port %0d sent %0d", p,
                     order.size(), p, reads[p].size() + writes[p].size()));
    else begin
      int rq[$];
      int wq[$];
      rq = reads[p];
      wq = writes[p];
      foreach (order[j]) begin
        dn_req_t d;
        int s;
        d = dn_log[order[j]];
        s = d.write ? wq.pop_front() : rq.pop_front();
        if (d.addr != txn[s].addr || d.len != txn[s].len || d.size != txn[s].size ||
            d.burst != txn[s].burst || d.cache != txn[s].cache || d.prot != txn[s].prot ||
            d.qos != txn[s].qos || d.lock)
          fail($sformatf("master %0d pass-through %s of serial %0d changed on the way", p,
                         d.write ? "write" : "read", s));
      end
    end
  end
  finish_test("pass");
endtask

// CACHEABLE AND PASS-THROUGH ACCESS TO ONE LINE
task automatic t_mixed();
  la_t x;
  la_t y;
  int w1;
  int s;
  bit [511:0] before_line;
  start_block();
  x = rand_la();
  y = rand_la();
  before_line = mem_line(x);

  // a pass-through read of a dirty line returns memory
  w1 = wr(0, 1, pa_of(x), 1);
  wait_idle();
  s = rd(1, 1, pa_of(x), 1, 5, INCR, CACHE_DEVICE);
  txn[s].no_check = 1;
  wait_idle();
  if (read_line_data(s) != before_line)
    fail("pass-through read of a dirty line did not return memory's value");

  // a pass-through write leaves the cached copy alone
  s = wr(2, 1, pa_of(x), 1, 5, INCR, CACHE_NOALLOC);
  wait_idle();
  s = rd(3, 1, pa_of(x), 1);
  txn[s].no_check = 1;
  wait_idle();
  if (read_line_data(s) != {wdata[w1][1], wdata[w1][0]})
    fail("cacheable read after a pass-through write did not return the cached line");
  lost[x] = 1;

  // a line that is not resident is fetched with the pass-through data in it
  s = wr(0, 2, pa_of(y), 1, 5, INCR, CACHE_DEVICE);
  wait_idle();
  void'(rd(1, 2, pa_of(y), 1));
  finish_test("mixed");
endtask

// DOWNSTREAM ERRORS ON FILLS AND WRITEBACKS
task automatic t_err_fill();
  la_t x;
  la_t y;
  la_t z;
  la_t w;
  la_t v;
  la_t u;
  la_t q;
  int s;
  bit found;
  start_block();
  apb_wr(REG_IRQ_ENABLE, 32'h7F);
  dn_log_en = 1;

  // allocating read miss: the requester gets the code, the waiter refetches
  x = rand_la();
  dn_rd_err[x] = SLVERR;
  dn_rd_err_count[x] = 1;
  expect_resp(rd(0, 1, pa_of(x), 1), SLVERR);
  expect_resp(rd(0, 1, pa_of(x), 1), OKAY);
  y = rand_la();
  dn_rd_err[y] = DECERR;
  dn_rd_err_count[y] = 1;
  expect_resp(rd(1, 1, pa_of(y), 1), DECERR);
  wait_idle();
  expect_resp(rd(1, 1, pa_of(y), 1), OKAY);

  // each line of a read carries its own response
  do x = rand_la(); while (x[5:0] == 6'h3F);
  dn_rd_err[x] = SLVERR;
  dn_rd_err_count[x] = 1;
  s = rd(2, 6, pa_of(x), 3);
  txn[s].exp_mode = EXP_ANY;
  wait_idle();
  if (rresp[s].size() != 4 || rresp[s][0] != SLVERR || rresp[s][1] != SLVERR ||
      rresp[s][2] != OKAY || rresp[s][3] != OKAY)
    fail($sformatf("two-line read with a failed first fill: beat responses %p", rresp[s]));

  // non-allocating read miss
  z = rand_la();
  no_alloc[z] = 1;
  dn_rd_err[z] = SLVERR;
  dn_rd_err_count[z] = 1;
  expect_resp(rd(2, 1, pa_of(z), 1, 5, INCR, CACHE_WALLOC), SLVERR);
  wait_idle();

  // partial write miss: acknowledged, its bytes still reach memory
  w = rand_la();
  dn_rd_err[w] = SLVERR;
  dn_rd_err_count[w] = 1;
  expect_resp(wr(3, 1, pa_of(w), 1, 5, INCR, CACHE_WBACK, 0, 1), OKAY);
  wait_idle();
  found = 0;
  foreach (dn_log[i]) if (dn_log[i].write && dn_log[i].id == MID_ERROUT && dn_log[i].addr[39:6] == w) found = 1;
  if (!found) fail("no write-out with ID 0x41 after the failed fill of a partial write");
  expect_resp(rd(0, 2, pa_of(w), 1), OKAY);

  // write-out fails as well: the bytes are lost and the line is poisoned
  u = rand_la();
  dn_rd_err[u] = SLVERR;
  dn_rd_err_count[u] = 1;
  dn_wr_err[u] = SLVERR;
  dn_wr_err_count[u] = 1;
  expect_resp(wr(3, 2, pa_of(u), 0, 5, INCR, CACHE_WBACK, 0, 1), OKAY);
  wait_idle();
  lost[u] = 1;
  expect_resp(rd(1, 2, pa_of(u), 1), SLVERR);
  wait_idle();
  expect_irq_bit(IRQ_FILL_LOSS, "failed write-out");

  // non-allocating write miss and pass-through carry the code
  q = rand_la();
  no_alloc[q] = 1;
  dn_wr_err[q] = DECERR;
  dn_wr_err_count[q] = 1;
  expect_resp(wr(2, 3, pa_of(q), 0, 5, INCR, CACHE_RALLOC), DECERR);
  wait_idle();
  // a failed write-around loses no cached data, so the line is not poisoned
  expect_resp(rd(2, 3, pa_of(q), 1, 5, INCR, CACHE_WALLOC), OKAY);
  wait_idle();
  q = pt_la();
  no_alloc[q] = 1;
  dn_rd_err[q] = DECERR;
  dn_rd_err_count[q] = 1;
  expect_resp(rd(1, 3, pa_of(q), 3, 5, INCR, CACHE_DEVICE), DECERR);
  q = pt_la();
  no_alloc[q] = 1;
  dn_wr_err[q] = SLVERR;
  dn_wr_err_count[q] = 1;
  s = wr(0, 3, pa_of(q), 1, 5, INCR, CACHE_NOALLOC);
  expect_resp(s, SLVERR);
  wait_idle();
  lost[q] = 1;

  // dirty victim whose writeback fails: poisoned
  v = rand_la();
  void'(wr(0, 4, pa_of(v), 1));
  wait_idle();
  dn_wr_err[v] = SLVERR;
  dn_wr_err_count[v] = 1;
  evict(v);
  wait_idle();
  lost[v] = 1;
  expect_resp(rd(2, 4, pa_of(v), 1), SLVERR);
  expect_resp(wr(3, 4, pa_of(v) + 32, 0, 5, INCR, CACHE_WBACK, 0, 1), SLVERR);
  wait_idle();
  expect_irq_bit(IRQ_WB_ERR, "failed writeback");
  // a full-line write clears the poison
  expect_resp(wr(1, 5, pa_of(v), 1), OKAY);
  wait_idle();
  lost.delete(v);
  expect_resp(rd(2, 5, pa_of(v), 1), OKAY);
  finish_test("err_fill");
endtask

// SECDED ERRORS IN TAGS AND DATA
task automatic t_ecc();
  la_t x;
  where_t w;
  int s;
  bit found;
  start_block();
  apb_wr(REG_IRQ_ENABLE, 32'h7F);
  dn_log_en = 1;

  // tag, correctable
  x = rand_la();
  void'(rd(0, 1, pa_of(x), 1));
  wait_idle();
  locate(x, w);
  clear_ecc_log();
  flip_bits(slice_of(x), 0, w.bank * ROWS + w.row, 288'(1) << 5);
  void'(rd(1, 1, pa_of(x), 1));
  wait_idle();
  expect_ecc("tag single", 1, 0, 0, 0, slice_of(x), 15'({w.bank[4:0], 10'(w.row)}), 1, x);
  expect_irq_bit(IRQ_ECC_CORR, "tag single");

  // data, correctable, dirty line
  x = rand_la();
  void'(wr(0, 2, pa_of(x), 1));
  wait_idle();
  locate(x, w);
  clear_ecc_log();
  flip_bits(slice_of(x), 1, w.dent, 288'(1) << 70);
  void'(rd(2, 2, pa_of(x), 1));
  wait_idle();
  expect_ecc("data single", 1, 0, 0, 1, slice_of(x), 15'(w.dent), 1, x);
  expect_irq_bit(IRQ_ECC_CORR, "data single");

  // data, uncorrectable, clean line: refetched
  x = rand_la();
  void'(rd(0, 3, pa_of(x), 1));
  wait_idle();
  locate(x, w);
  clear_ecc_log();
  flip_bits(slice_of(x), 2, w.dent, (288'(1) << 130) | (288'(1) << 150));
  expect_resp(rd(3, 3, pa_of(x), 1), OKAY);
  wait_idle();
  found = 0;
  foreach (dn_log[i]) if (!dn_log[i].write && dn_log[i].id == MID_REFETCH && dn_log[i].addr[39:6] == x) found = 1;
  if (!found) fail("no refetch with ID 0x40 after an uncorrectable error in a clean line");
  expect_ecc("data double clean", 0, 1, 1, 1, slice_of(x), 15'((1 << 14) | w.dent), 1, x);
  expect_irq_bit(IRQ_ECC_CORR, "data double clean");

  // data, uncorrectable, dirty line: SLVERR, then a full-line write clears it
  x = rand_la();
  void'(wr(0, 4, pa_of(x), 1));
  wait_idle();
  locate(x, w);
  clear_ecc_log();
  flip_bits(slice_of(x), 1, w.dent, (288'(1) << 3) | (288'(1) << 9));
  expect_resp(rd(1, 4, pa_of(x), 1), SLVERR);
  wait_idle();
  expect_ecc("data double dirty", 0, 1, 1, 1, slice_of(x), 15'(w.dent), 1, x);
  expect_irq_bit(IRQ_ECC_UNCORR, "data double dirty");
  expect_resp(wr(2, 4, pa_of(x), 1), OKAY);
  wait_idle();
  expect_resp(rd(3, 4, pa_of(x), 1), OKAY);
  wait_idle();

  // tag, uncorrectable, clean line: invalidated and fetched again
  x = rand_la();
  void'(rd(0, 5, pa_of(x), 1));
  wait_idle();
  locate(x, w);
  clear_ecc_log();
  flip_bits(slice_of(x), 0, w.bank * ROWS + w.row, (288'(1) << 2) | (288'(1) << 17));
  // The stored dirty bit cannot be trusted, so the slice sets its lost-data
  // flag and the read miss that follows answers SLVERR until software clears it.
  expect_resp(rd(1, 5, pa_of(x), 1), SLVERR);
  wait_idle();
  expect_ecc("tag double", 0, 1, 1, 0, slice_of(x), 15'({w.bank[4:0], 10'(w.row)}), 0, x);
  expect_irq_bit(IRQ_ECC_UNCORR, "tag double");
  begin
    bit [31:0] loss;
    apb_rd(REG_LOSS, loss);
    if (loss != (32'd1 << slice_of(x)))
      fail($sformatf("tag double: LOSS %08x, expected only slice %0d", loss, slice_of(x)));
    apb_wr(REG_LOSS, loss);
    apb_rd(REG_LOSS, loss);
    if (loss != 0) fail($sformatf("tag double: LOSS %08x after the clear", loss));
  end
  expect_resp(rd(1, 5, pa_of(x), 1), OKAY);
  wait_idle();

  // dirty victim with an uncorrectable word: not written back, poisoned
  x = rand_la();
  void'(wr(0, 6, pa_of(x), 1));
  wait_idle();
  locate(x, w);
  clear_ecc_log();
  flip_bits(slice_of(x), 2, w.dent, (288'(1) << 200) | (288'(1) << 201));
  evict(x);
  wait_idle();
  lost[x] = 1;
  foreach (dn_log[i]) if (dn_log[i].write && dn_log[i].addr[39:6] == x) fail("a poisoned dirty victim was written back");
  expect_resp(rd(2, 6, pa_of(x), 1), SLVERR);
  wait_idle();
  expect_irq_bit(IRQ_ECC_UNCORR, "dirty victim");

  // the capture keeps the first error, later ones set OVERFLOW
  begin
    la_t y;
    where_t wy;
    bit [31:0] info;
    bit [31:0] c;
    bit [31:0] al;
    x = rand_la();
    y = rand_la();
    void'(rd(0, 9, pa_of(x), 1));
    void'(rd(1, 9, pa_of(y), 1));
    wait_idle();
    locate(x, w);
    locate(y, wy);
    clear_ecc_log();
    flip_bits(slice_of(x), 1, w.dent, 288'(1) << 77);
    flip_bits(slice_of(y), 1, wy.dent, 288'(1) << 99);
    void'(rd(2, 9, pa_of(x), 1));
    wait_idle();
    void'(rd(3, 9, pa_of(y), 1));
    wait_idle();
    apb_rd(REG_ECC_INFO, info);
    apb_rd(REG_ECC_CORR, c);
    apb_rd(REG_ECC_ADDR_L, al);
    if (c != 2 || !info[0] || info[1] || !info[7])
      fail($sformatf("two corrected errors: ECC_CORR %0d ECC_INFO %08x, expected 2 and OVERFLOW", c,
                     info));
    if (info[5:4] != slice_of(x) || al != pa_of(x)[31:0])
      fail("two corrected errors: the capture does not name the first");
    clear_ecc_log();
  end

  // clean line with an uncorrectable word and requests queued behind it
  x = rand_la();
  void'(rd(0, 7, pa_of(x), 1));
  wait_idle();
  locate(x, w);
  clear_ecc_log();
  flip_bits(slice_of(x), 1, w.dent, (288'(1) << 64) | (288'(1) << 66));
  expect_resp(rd(3, 7, pa_of(x), 1), OKAY);
  expect_resp(wr(3, 7, pa_of(x), 1), OKAY);
  expect_resp(wr(3, 7, pa_of(x) + 4, 3, 3, INCR, CACHE_WBACK, 0, 1), OKAY);
  expect_resp(rd(2, 7, pa_of(x), 1), OKAY);
  wait_idle();
  void'(rd(1, 8, pa_of(x), 1));
  finish_test("ecc");
endtask
// REGISTER PORT
task automatic t_regs();
  bit [31:0] v;
  bit err;
  bit [31:0] build;
  build = {8'd32, 8'(WBTS), 8'(MSHRS), 4'($clog2(ROWS)), 3'd0, 1'(BUILD)};
  rst_n = 1'b0;
  keys_taken.delete();
  u_key.offer.delete();
  u_key.offer.push_back(test_key);
  u_key.delay_cycles = 400;
  wait_cycles(10);
  @(negedge clk);
  rst_n = 1'b1;

  // the register port works before initialization
  apb_rd(12'h000, v);
  if (v != 32'h42534C43) fail($sformatf("ID reads %08x", v));
  apb_rd(12'h004, v);
  if (v != build) fail($sformatf("BUILD reads %08x, expected %08x", v, build));
  apb_rd(REG_STATUS, v);
  if (v != 32'h10) fail($sformatf("STATUS reads %08x before the first key", v));
  apb_rd(12'h010, v);
  if (v != 32'd64) fail($sformatf("RELOC_PERIOD resets to %0d", v));
  apb_rd(12'h100, v);
  if (v != 32'd1) fail($sformatf("PART_WEIGHT[0] resets to %0d", v));
  apb_rd(12'h140 + 12'd60, v);
  if (v != 32'h10000) fail($sformatf("PART_CAP[15] resets to %08x", v));

  // read-only and unmapped offsets answer PSLVERR and change nothing
  u_apb.write(12'h000, 32'h0, err);
  if (!err) fail("write to ID without PSLVERR");
  u_apb.write(12'h004, 32'h0, err);
  if (!err) fail("write to BUILD without PSLVERR");
  apb_rd(12'h004, v);
  if (v != build) fail("BUILD changed by a refused write");
  u_apb.read(12'h028, v, err);
  if (!err || v != 0) fail($sformatf("unmapped 0x028: PSLVERR %0d data %08x", err, v));
  u_apb.read(12'h20C, v, err);
  if (!err) fail("unmapped 0x20C without PSLVERR");
  u_apb.write(12'h7F0, 32'h1, err);
  if (!err) fail("write to unmapped 0x7F0 without PSLVERR");

  // read-write registers and byte strobes of full writes
  apb_wr(12'h010, 32'h0000_1234);
  apb_rd(12'h010, v);
  if (v != 32'h1234) fail($sformatf("RELOC_PERIOD reads %08x after writing 1234", v));
  apb_wr(12'h100 + 12'd12, 32'hFFFF_FF07);
  apb_rd(12'h100 + 12'd12, v);
  if (v != 32'h07) fail($sformatf("PART_WEIGHT[3] reads %08x, reserved bits must read zero", v));
  apb_wr(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  apb_rd(REG_IRQ_ENABLE, v);
  if (v != 32'h7F) fail($sformatf("IRQ_ENABLE reads %08x after writing ones", v));
  apb_wr(REG_IRQ_ENABLE, 32'h0);
  apb_wr(12'h030, 32'h1 | (32'd3 << 3));
  wait_cycles(5);
  apb_rd(12'h034, v);
  if (v != 32'h4) fail($sformatf("maintenance start with SCOPE 3 not refused: MNT_STATUS %08x", v));
  wait_init();
  apb_rd(REG_STATUS, v);
  if (v != 32'h1) fail($sformatf("STATUS reads %08x after initialization", v));

  // no register returns a word of the key
  for (int a = 0; a < 12'h300; a += 4) begin
    u_apb.read(12'(a), v, err);
    for (int j = 0; j < 4; j++)
      if (!err && v == test_key[32*j+:32] && v != 0)
        fail($sformatf("register %03x returns key word %0d", a, j));
  end
  void'(wr(0, 1, pa_of(rand_la()), 1));
  finish_test("regs");
endtask

// RESET IN THE MIDDLE OF TRAFFIC
task automatic t_reset_mid();
  la_t pool[$];
  start_block();
  for (int i = 0; i < 512; i++) pool.push_back(rand_la());
  set_backpressure(80);
  rnd_traffic(pool, 1500);
  wait_cycles(400 + $urandom_range(400));
  if (live.size() == 0) fail("no traffic open when reset was asserted");
  $display("[%0d] reset with %0d transactions open", cycle, live.size());
  #3;
  rst_n = 1'b0;
  #1;
  model_reset();
  keys_taken.delete();
  wait_cycles(5);
  if (s_axi_arready != 0 || s_axi_awready != 0 || s_axi_wready != 0 || s_axi_rvalid != 0 ||
      s_axi_bvalid != 0)
    fail("upstream handshake signals active in reset");
  test_key = {$urandom, $urandom, $urandom, $urandom};
  u_key.offer.delete();
  u_key.offer.push_back(test_key);
  wait_cycles(10);
  @(negedge clk);
  rst_n = 1'b1;
  wait_init();
  rnd_traffic(pool, 1500);
  wait_idle();
  foreach (pool[i]) void'(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1));
  finish_test("reset_mid");
endtask

// RANDOM STATE IN EVERY ARRAY WORD BEFORE RESET RELEASE
task automatic t_rand_init();
  la_t pool[$];
  start_block(20, 1);
  residency_walk();
  if (walk_valid != 0) fail($sformatf("%0d valid tag entries after initialization", walk_valid));
  for (int i = 0; i < 1024; i++) pool.push_back(rand_la());
  rnd_traffic(pool, 3000);
  wait_idle();
  foreach (pool[i]) void'(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1));
  finish_test("rand_init");
endtask

// ENTROPY SOURCE LATE AFTER RESET
task automatic t_key_delay();
  bit [31:0] status;
  la_t pool[$];
  int late;
  late = 3000;
  rst_n = 1'b0;
  keys_taken.delete();
  u_key.offer.delete();
  u_key.offer.push_back(test_key);
  u_key.delay_cycles = late;
  wait_cycles(10);
  @(negedge clk);
  rst_n = 1'b1;
  for (int p = 0; p < PORTS; p++) begin
    void'(rd(p, 1, pa_of(rand_la()), 1));
    void'(wr(p, 1, pa_of(rand_la()), 1));
  end
  while (keys_taken.size() == 0) begin
    @(posedge clk);
    if (s_axi_arready != 0 || s_axi_awready != 0 || s_axi_wready != 0)
      fail("upstream READY before the first key");
    if (live.size() != 0) fail("a transfer was accepted before the first key");
    if (int'(cycle) % 500 == 0) begin
      apb_rd(REG_STATUS, status);
      if (status != 32'h10) fail($sformatf("STATUS %08x while waiting for the key", status));
    end
    if (cycle > 2 * late + 1000) begin
      fail("the first key was never taken");
      break;
    end
  end
  wait_init();

  // CTRL.REKEY_EN is still 0 from reset, so a second key is refused
  u_key.offer.push_back(~test_key);
  u_key.delay_cycles = 5;
  for (int i = 0; i < 256; i++) pool.push_back(rand_la());
  rnd_traffic(pool, 600);
  wait_idle();
  if (keys_taken.size() != 1) fail("a second key was taken while CTRL.REKEY_EN was 0");
  apb_rd(REG_STATUS, status);
  if (status[4] || !status[0]) fail($sformatf("STATUS %08x after the first key", status));
  finish_test("key_delay");
endtask

// DESIGN REVIEW CASES
// OP-1: full-line write miss, then at once a read of the line, then silence
task automatic t_op1();
  start_block();
  for (int i = 0; i < 16; i++) begin
    la_t x;
    x = rand_la();
    void'(wr(i % PORTS, 1, pa_of(x), 1));
    if (i % 2) @(posedge clk);
    void'(rd((i + i / 4) % PORTS, 1, pa_of(x), 1));
    wait_idle(20000);
  end
  finish_test("op1");
endtask

// OP-2: partial writes from two ports to one resident line behind a busy data queue
task automatic t_op2();
  la_t hot[$];
  start_block();
  for (int s = 0; s < SLICES; s++) begin
    la_t l[$];
    for (int i = 0; i < 64; i++) l.push_back(rand_la(s));
    install_dirty(l);
    hot = {hot, l};
  end
  wait_idle();
  for (int r = 0; r < 16; r++) begin
    la_t x;
    int s;
    x = hot[$urandom_range(hot.size() - 1)];
    s = slice_of(x);
    for (int k = 0; k < 48; k++) begin
      la_t h;
      do h = hot[$urandom_range(hot.size() - 1)]; while (slice_of(h) != s);
      void'(rd(2 + k % 2, 8'(k % 8), pa_of(h), 1));
    end
    wait_cycles(6);
    void'(wr(0, 1, pa_of(x) + 32 * (r % 2), r % 3, 5, INCR, CACHE_WBACK, 0, 1));
    void'(wr(1, 1, pa_of(x) + 8, 5, 3, INCR, CACHE_WBACK, 0, 1));
    @(posedge clk);
    void'(rd(0, 2, pa_of(x), 1));
    void'(rd(1, 2, pa_of(x), 1));
    wait_idle();
    void'(rd(2, 3, pa_of(x), 1));
  end
  finish_test("op2");
endtask

// OP-3: second write of a line while its writeback is in flight, memory reordering
task automatic t_op3();
  la_t v[$];
  start_block();
  dn_log_en = 1;
  for (int i = 0; i < 4; i++) v.push_back(rand_la(i));
  install_dirty(v);
  wait_idle();
  for (int m = 0; m < SLICES; m++) dn_wr_lat[m] = 400;
  dn_jitter = 300;
  foreach (v[i]) begin
    bit seen;
    int start;
    la_t churn[$];
    for (int k = 0; k < 8 * BANKS * ROWS; k++) churn.push_back(rand_la(slice_of(v[i])));
    // stop the churn as soon as the victim's writeback has been issued
    seen = 0;
    start = dn_log.size();
    foreach (churn[k]) begin
      void'(wr(k % PORTS, 8'(k % 8), pa_of(churn[k]), 1));
      if (k % 64 == 63) begin
        wait_idle();
        for (int j = start; j < dn_log.size(); j++)
          if (dn_log[j].write && dn_log[j].addr[39:6] == v[i]) seen = 1;
        if (seen) break;
      end
    end
    if (!seen) begin
      fail($sformatf("line %09x was never written back", v[i]));
      continue;
    end
    void'(wr(0, 2, pa_of(v[i]), 1, 5, INCR, CACHE_RALLOC, 0, 1));
    void'(wr(1, 2, pa_of(v[i]), 1));
    wait_idle();
    evict(v[i]);
    void'(rd(2, 2, pa_of(v[i]), 1, 5, INCR, CACHE_WALLOC));
    wait_idle();
  end
  dn_jitter = 0;
  for (int m = 0; m < SLICES; m++) dn_wr_lat[m] = 100;
  finish_test("op3");
endtask

// OP-4: long pass-through read beside read hits into one port
task automatic t_op4();
  la_t hot[$];
  start_block();
  for (int i = 0; i < 64; i++) hot.push_back(rand_la());
  install_dirty(hot);
  wait_idle();
  for (int r = 0; r < 8; r++) begin
    la_t p;
    p = pt_la() & ~34'h3;
    no_alloc[p] = 1;
    no_alloc[p + 1] = 1;
    no_alloc[p + 2] = 1;
    no_alloc[p + 3] = 1;
    for (int k = 0; k < 24; k++) begin
      void'(rd(0, 8'(k % 4), pa_of(hot[$urandom_range(hot.size() - 1)]), 1));
      if (k == 4) void'(rd(0, 8'h10 + r, pa_of(p), 15, 4, INCR, r % 2 ? CACHE_DEVICE : CACHE_NOALLOC));
      if (k == 12) void'(rd(0, 8'h10 + r, pa_of(p), 7, 5, INCR, CACHE_DEVICE));
    end
    for (int k = 0; k < 24; k++)
      void'(rd(1 + k % 3, 8'(k % 4), pa_of(hot[$urandom_range(hot.size() - 1)]), 1));
  end
  finish_test("op4");
endtask

// OP-5: slow 4 KiB pass-through write beside dirty misses in the same slice
task automatic t_op5();
  la_t page;
  la_t l[$];
  int s;
  start_block();
  page = pt_la() & ~34'h3F;
  for (int i = 0; i < 64; i++) no_alloc[page + i] = 1;
  w_gap_max[1] = 6;
  s = wr(1, 8'h31, pa_of(page), 255, 4, INCR, CACHE_DEVICE);
  for (int i = 0; i < 3 * BANKS * ROWS / 2; i++) l.push_back(rand_la(1));
  foreach (l[i]) begin
    void'(wr(i % 2 ? 0 : 2 + i % 2, 8'(i % 8), pa_of(l[i]), 1));
    if (i % 8 == 0) void'(rd(1, 8'(i % 4), pa_of(l[i]), 1));
  end
  wait_idle();
  w_gap_max[1] = 0;
  void'(rd(3, 8'h31, pa_of(page), 255, 4, INCR, CACHE_NOALLOC));
  finish_test("op5");
endtask

// OP-8: many requests to a few lines
task automatic t_op8();
  la_t pool[$];
  longint unsigned total;
  int n;
  start_block();
  for (int i = 0; i < 4; i++) pool.push_back(rand_la());
  rnd_sparse_pct = 50;
  rnd_traffic(pool, 2000);
  wait_idle();
  total = 0;
  n = 0;
  foreach (txn[s]) if (txn[s].done) begin
    total += txn[s].t_done - txn[s].t_addr;
    n++;
  end
  $display("op8: %0d transactions on 4 lines, mean %0d cycles from address to completion", n,
           n ? total / n : 0);
  finish_test("op8");
endtask

// OP-9: maximum-length pass-through read during read traffic on its port
task automatic t_op9();
  la_t pool[$];
  la_t page;
  start_block();
  page = pt_la() & ~34'h3F;
  for (int i = 0; i < 64; i++) no_alloc[page + i] = 1;
  for (int i = 0; i < 256; i++) pool.push_back(rand_la());
  install_dirty(pool);
  wait_idle();
  for (int k = 0; k < 200; k++) begin
    void'(rd(0, 8'(k % 8), pa_of(pool[$urandom_range(pool.size() - 1)]), 1));
    if (k == 20) void'(rd(0, 8'h40, pa_of(page), 255, 4, INCR, CACHE_DEVICE));
    if (k == 120) void'(rd(0, 8'h41, pa_of(page), 127, 5, INCR, CACHE_NOALLOC));
  end
  finish_test("op9");
endtask

// PROTOCOL MODEL CASES
localparam int CE1_B_HOLD = 400;      // write-out B held back, well inside L
localparam int CE1_MIN_HOLD = 200;

// two-beat line write with some strobes low, answered OKAY
function automatic int partial_line_write(int port, bit [7:0] id, la_t la);
  int s;
  s = wr(port, id, pa_of(la), 1, 5, INCR, CACHE_WBACK, 0, 1);
  wstrb[s][0][0] = 1'b1;
  wstrb[s][1][31] = 1'b0;
  expect_resp(s, OKAY);
  return s;
endfunction

// memory line once the bytes of write s have landed on a fresh line
function automatic bit [511:0] line_after(int s, la_t la);
  bit [511:0] v;
  for (int k = 0; k < loop_line_bytes; k++) begin
    if (wstrb[s][k / 32][k % 32]) v[8*k+:8] = wdata[s][k / 32][8*(k%32)+:8];
    else v[8*k+:8] = base_byte({la, k[5:0]});
  end
  return v;
endfunction

// first downstream write of the line with this ID, logged from start on
function automatic int find_dn_write(bit [7:0] id, la_t la, int start);
  for (int i = start; i < dn_log.size(); i++)
    if (dn_log[i].write && dn_log[i].id == id && dn_log[i].addr[39:6] == la) return i;
  return -1;
endfunction

task automatic wait_dn_write(bit [7:0] id, la_t la, int start, output int index,
                             input int limit = 5000);
  int t0;
  t0 = int'(cycle);
  index = find_dn_write(id, la, start);
  while (index < 0) begin
    if (int'(cycle) - t0 > limit) begin
      fail($sformatf("no downstream write of line %09x with ID %02x within %0d cycles", la, id,
                     limit));
      return;
    end
    @(posedge clk);
    index = find_dn_write(id, la, start);
  end
endtask

function automatic int find_b(bit [7:0] id, la_t la, int start);
  for (int i = start; i < dn_b_log.size(); i++)
    if (dn_b_log[i].id == id && dn_b_log[i].addr[39:6] == la) return i;
  return -1;
endfunction

// index in dn_log of the first read or write of the line logged from start on, -1 if none
function automatic int find_dn_line(bit write, la_t la, int start);
  for (int i = start; i < dn_log.size(); i++)
    if (dn_log[i].write == write && dn_log[i].addr[39:6] == la) return i;
  return -1;
endfunction

task automatic wait_dn_line(bit write, la_t la, int start, output int index,
                            input int limit = 2000);
  int t0;
  t0 = int'(cycle);
  index = find_dn_line(write, la, start);
  while (index < 0) begin
    if (int'(cycle) - t0 > limit) begin
      fail($sformatf("no downstream %s of line %09x within %0d cycles", write ? "write" : "read",
                     la, limit));
      return;
    end
    @(posedge clk);
    index = find_dn_line(write, la, start);
  end
endtask

function automatic int count_dn_reads(la_t lines[$], int start);
  bit want [la_t];
  int n;
  foreach (lines[i]) want[lines[i]] = 1;
  n = 0;
  for (int i = start; i < dn_log.size(); i++)
    if (!dn_log[i].write && want.exists(dn_log[i].addr[39:6])) n++;
  return n;
endfunction

function automatic int count_dn_writes(la_t lines[$], int start);
  bit want [la_t];
  int n;
  foreach (lines[i]) want[lines[i]] = 1;
  n = 0;
  for (int i = start; i < dn_log.size(); i++)
    if (dn_log[i].write && want.exists(dn_log[i].addr[39:6])) n++;
  return n;
endfunction

task automatic wait_dn_reads(la_t lines[$], int start, int count, input int limit = 2000);
  int t0;
  t0 = int'(cycle);
  while (count_dn_reads(lines, start) < count) begin
    if (int'(cycle) - t0 > limit) begin
      fail($sformatf("%0d of %0d downstream reads seen after %0d cycles",
                     count_dn_reads(lines, start), count, limit));
      return;
    end
    @(posedge clk);
  end
endtask

// CE-1: two failed fills with merged bytes in one slice while the first
// write-out's B is held back by memory
task automatic t_ce1();
  bit [31:0] status;
  start_block();
  dn_log_en = 1;
  for (int slice = 0; slice < SLICES; slice++) begin
    la_t x;
    la_t y;
    int wx;
    int wy;
    int rx_early;
    int rx;
    int ry;
    int aw_x;
    int aw_y;
    int b_x;
    int log_start;
    int b_start;
    bit [511:0] want_x;
    bit [511:0] want_y;

    x = rand_la(slice);
    do y = rand_la(slice); while (y == x);
    dn_rd_err[x] = SLVERR;
    dn_rd_err_count[x] = 1;
    dn_rd_err[y] = SLVERR;
    dn_rd_err_count[y] = 1;
    dn_b_delay[x] = CE1_B_HOLD;
    log_start = dn_log.size();
    b_start = dn_b_log.size();

    // X fails its fill and its write-out goes out, then Y misses behind it
    wx = partial_line_write(slice, 8'(1 + slice), x);
    wait_dn_write(MID_ERROUT, x, log_start, aw_x);
    if (aw_x < 0) break;
    if (!txn[wx].done)
      fail($sformatf("write of line %09x not acknowledged before its write-out", x));
    wy = partial_line_write((slice + 1) % PORTS, 8'(2 + slice), y);
    rx_early = rd((slice + 2) % PORTS, 8'(3 + slice), pa_of(x), 1);
    expect_resp(rx_early, OKAY);
    wait_idle();
    want_x = line_after(wx, x);
    want_y = line_after(wy, y);

    // the collision took place, and the second write-out waited for the first B
    b_x = find_b(MID_ERROUT, x, b_start);
    aw_y = find_dn_write(MID_ERROUT, y, log_start);
    if (b_x < 0 || aw_y < 0) begin
      fail($sformatf("slice %0d: write-out B of %09x or write-out of %09x missing", slice, x, y));
      break;
    end
    if (dn_b_log[b_x].t - dn_log[aw_x].t < CE1_MIN_HOLD)
      fail($sformatf("slice %0d: write-out B of %09x after %0d cycles, the case needs %0d", slice,
                     x, dn_b_log[b_x].t - dn_log[aw_x].t, CE1_MIN_HOLD));
    if (!dn_fill_done.exists(y) || dn_fill_done[y] >= dn_b_log[b_x].t)
      fail($sformatf("slice %0d: fill of %09x did not fail while the B of %09x was held", slice,
                     y, x));
    if (dn_log[aw_y].t <= dn_b_log[b_x].t)
      fail($sformatf("slice %0d: write-out of %09x at %0d while that of %09x waits for B to %0d",
                     slice, y, dn_log[aw_y].t, x, dn_b_log[b_x].t));
    if (txn[wx].resp != OKAY || txn[wy].resp != OKAY)
      fail($sformatf("slice %0d: write responses %0d and %0d, both must be OKAY", slice,
                     txn[wx].resp, txn[wy].resp));

    // memory holds the acknowledged bytes and nothing else of the writes
    if (mem_line(x) !== want_x)
      fail($sformatf("slice %0d: memory line %09x %x, expected %x", slice, x, mem_line(x),
                     want_x));
    if (mem_line(y) !== want_y)
      fail($sformatf("slice %0d: memory line %09x %x, expected %x", slice, y, mem_line(y),
                     want_y));
    if (read_line_data(rx_early) !== want_x)
      fail($sformatf("slice %0d: read of %09x during the held B returned %x", slice, x,
                     read_line_data(rx_early)));

    // later reads see the written bytes
    rx = rd((slice + 3) % PORTS, 8'(4 + slice), pa_of(x), 1);
    ry = rd(slice, 8'(5 + slice), pa_of(y), 1);
    expect_resp(rx, OKAY);
    expect_resp(ry, OKAY);
    wait_idle();
    if (read_line_data(rx) !== want_x || read_line_data(ry) !== want_y)
      fail($sformatf("slice %0d: reads after the write-outs returned other data", slice));
    dn_b_delay.delete(x);
  end

  // the write-outs succeeded, so no status bit is set
  apb_rd(REG_IRQ_STATUS, status);
  if (status != 0) fail($sformatf("IRQ_STATUS %08x after successful write-outs", status));
  finish_test("ce1");
endtask

// RANDOM TRAFFIC WITH BACKPRESSURE ON EVERY CHANNEL
task automatic t_rnd();
  la_t pool[$];
  int ops;
  int spread;
  start_block();
  set_backpressure(60);
  for (int i = 0; i < 4 * BANKS * ROWS / 2; i++) pool.push_back(rand_la());
  for (int i = 0; i < 16; i++) pool.push_back(pool[i]);
  rnd_noalloc_pct = 10;
  rnd_pt_pct = 5;

  // a quarter of the lines, hot lines among them, with read latencies of their own
  if ($value$plusargs("DN_RD_LAT_SPREAD=%d", spread))
    for (int i = 0; i < 4 * BANKS * ROWS / 2; i += 4)
      dn_rd_lat_line[pool[i]].push_back($urandom_range(spread, 10));
  if (!$value$plusargs("OPS=%d", ops)) ops = 6000;
  rnd_traffic(pool, ops);
  wait_idle();
  set_backpressure(100);
  foreach (pool[i]) if (i % 4 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1));
  finish_test("rnd");
endtask

// RANDOM TRAFFIC WITH RANDOM DOWNSTREAM ERRORS
task automatic t_rnd_err();
  la_t pool[$];
  start_block();
  set_backpressure(80);
  for (int i = 0; i < 3 * BANKS * ROWS; i++) pool.push_back(rand_la());
  dn_rd_err_pct = 2;
  dn_wr_err_pct = 2;
  rnd_noalloc_pct = 10;
  rnd_pt_pct = 5;
  rnd_traffic(pool, 4000);
  wait_idle();
  if (dn_err_given == 0) fail("no downstream error was given");
  dn_rd_err_pct = 0;
  dn_wr_err_pct = 0;
  foreach (pool[i]) if (i % 4 == 0) void'(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1));
  $display("rnd_err: %0d downstream errors given", dn_err_given);
  finish_test("rnd_err");
endtask

// UNLOADED READ-HIT LATENCY
task automatic t_lat_rd_hit();
  la_t l[$];
  int worst;
  int sum;
  start_block();
  for (int i = 0; i < 32; i++) l.push_back(rand_la());
  install_dirty(l);
  wait_idle();
  worst = 0;
  sum = 0;
  foreach (l[i]) begin
    int s;
    s = rd(i % PORTS, 1, pa_of(l[i]), 1);
    wait_txn(s);
    wait_cycles(10);
    sum += int'(txn[s].t_data - txn[s].t_addr);
    if (int'(txn[s].t_data - txn[s].t_addr) > worst) worst = int'(txn[s].t_data - txn[s].t_addr);
  end
  $display("FIGURE %s %0d cycles target 24 (%s, worst of %0d single-line hits, mean %0d.%0d, ROWS %0d, AR to first R beat)",
           fig_name("lat_rd_hit"), worst, build_name(), l.size(), sum / l.size(), (10 * sum / l.size()) % 10, ROWS);
  if (worst > 24) fail($sformatf("unloaded read-hit latency %0d cycles, target 24", worst));
  finish_test("lat_rd_hit");
endtask

// READ-HIT THROUGHPUT
task automatic t_perf_rd_hit();
  la_t ws[$];
  longint unsigned beats0;
  longint unsigned beats1;
  longint unsigned t0;
  int window;
  real bytes;
  start_block();
  for (int i = 0; i < BANKS * ROWS * SLICES / 2; i++) ws.push_back(34'h1_0000_0000 + i);
  install_dirty(ws);
  wait_idle(4 * ws.size() + 20000);
  for (int p = 0; p < PORTS; p++) begin
    max_rd_out[p] = 16;
    rready_pct[p] = 100;
    ar_gap_max[p] = 0;
  end
  for (int k = 0; k < 3000; k++)
    for (int p = 0; p < PORTS; p++)
      void'(rd(p, 8'($urandom_range(15)), pa_of(ws[$urandom_range(ws.size() - 1)]), 1));
  wait_cycles(500);
  window = 2000;
  beats0 = 0;
  for (int p = 0; p < PORTS; p++) beats0 += r_beats[p];
  t0 = cycle;
  wait_cycles(window);
  beats1 = 0;
  for (int p = 0; p < PORTS; p++) beats1 += r_beats[p];
  bytes = 32.0 * real'(beats1 - beats0) / real'(cycle - t0);
  $display("FIGURE %s %0.1f bytes/cycle target 115.2 (%s, four ports, 16 single-line reads outstanding each, uniform over %0d resident lines, %0d-cycle window)",
           fig_name("perf_rd_hit"), bytes, build_name(), ws.size(), cycle - t0);
  if (bytes < 115.2) fail($sformatf("read-hit throughput %0.1f bytes/cycle, target 115.2", bytes));
  finish_test("perf_rd_hit");
endtask

// STREAMING READ MISSES WITH DIRTY WRITEBACKS
task automatic t_perf_stream();
  la_t fill[$];
  longint unsigned busy0 [SLICES];
  longint unsigned aw0;
  longint unsigned t0;
  int window;
  real worst;
  la_t next;
  start_block();
  for (int i = 0; i < BANKS * ROWS * SLICES; i++) fill.push_back(34'h1_0000_0000 + i);
  install_dirty(fill);
  wait_idle(4 * fill.size() + 20000);
  for (int p = 0; p < PORTS; p++) begin
    max_rd_out[p] = 32;
    rready_pct[p] = 100;
    ar_gap_max[p] = 0;
  end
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
  wait_cycles(window);
  worst = 100.0;
  for (int m = 0; m < SLICES; m++) begin
    real pct;
    pct = 100.0 * real'(dn_r_busy[m] - busy0[m]) / real'(cycle - t0);
    $display("perf_stream: master %0d R busy %0.1f%%", m, pct);
    if (pct < worst) worst = pct;
  end
  $display("FIGURE %s %0.1f %% target 85 (%s, least busy downstream R channel, INCR bursts of 4 lines, cache pre-dirtied, rekeying off, read latency %0d, write latency %0d, %0d writebacks in a %0d-cycle window)",
           fig_name("perf_stream"), worst, build_name(), dn_rd_lat[0], dn_wr_lat[0], dn_writes() - aw0, cycle - t0);
  if (dn_writes() == aw0) fail("no dirty writeback during the streaming window");
  if (worst < 85.0) fail($sformatf("downstream R busy %0.1f%%, target 85%%", worst));
  finish_test("perf_stream");
endtask
// DISPATCH
`include "bslc_tests_rekey.svh"
`include "bslc_tests_review.svh"
`include "bslc_tests_regs.svh"
`include "bslc_tests_mnt.svh"
`include "bslc_bound.svh"
`include "bslc_tests_dec.svh"
`include "bslc_tests_retry.svh"
`include "bslc_tests_err.svh"
`include "bslc_tests_stuck.svh"
`include "bslc_tests_reach.svh"
`include "bslc_tests_mntx.svh"
`include "bslc_tests_dec2.svh"
`include "bslc_tests_wbt.svh"
`include "bslc_tests_fillcode.svh"
`include "bslc_tests_mntpoison.svh"

// GROUP SELECTION
// A model built with BSLC_TB_GROUP_<NAME> dispatches that group alone, so that
// a Verilator model inlines the tasks of one group only. Without such a define
// every group is dispatched. A new group needs a line in each list below.
`ifdef BSLC_TB_GROUP_CORE
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_CORE
`endif
`ifdef BSLC_TB_GROUP_REKEY
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_REKEY
`endif
`ifdef BSLC_TB_GROUP_REVIEW
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_REVIEW
`endif
`ifdef BSLC_TB_GROUP_REGS
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_REGS
`endif
`ifdef BSLC_TB_GROUP_DEC
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_DEC
`endif
`ifdef BSLC_TB_GROUP_MNT
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_MNT
`endif
`ifdef BSLC_TB_GROUP_WEIGHTS
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_WEIGHTS
`endif
`ifdef BSLC_TB_GROUP_RETRY
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_RETRY
`endif
`ifdef BSLC_TB_GROUP_ERR
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_ERR
`endif
`ifdef BSLC_TB_GROUP_REACH
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_REACH
`endif
`ifdef BSLC_TB_GROUP_MNTX
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_MNTX
`endif
`ifdef BSLC_TB_GROUP_DEC2
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_DEC2
`endif
`ifdef BSLC_TB_GROUP_WBT
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_WBT
`endif
`ifdef BSLC_TB_GROUP_FILLCODE
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_FILLCODE
`endif
`ifdef BSLC_TB_GROUP_MNTPOISON
`define BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_MNTPOISON
`endif

`ifndef BSLC_TB_ONE_GROUP
`define BSLC_TB_RUN_CORE
`define BSLC_TB_RUN_REKEY
`define BSLC_TB_RUN_REVIEW
`define BSLC_TB_RUN_REGS
`define BSLC_TB_RUN_DEC
`define BSLC_TB_RUN_MNT
`define BSLC_TB_RUN_WEIGHTS
`define BSLC_TB_RUN_RETRY
`define BSLC_TB_RUN_ERR
`define BSLC_TB_RUN_REACH
`define BSLC_TB_RUN_MNTX
`define BSLC_TB_RUN_DEC2
`define BSLC_TB_RUN_WBT
`define BSLC_TB_RUN_FILLCODE
`define BSLC_TB_RUN_MNTPOISON
`endif

// CORE GROUP
task automatic run_test_core(string name, output bit found);
  found = 1;
  case (name)
    "idf_vectors": t_idf_vectors();
    "basic": t_basic();
    "dirty_wb": t_dirty_wb();
    "non_alloc": t_non_alloc();
    "same_row": t_same_row();
    "split_burst": t_split_burst();
    "pass": t_pass();
    "mixed": t_mixed();
    "err_fill": t_err_fill();
    "ecc": t_ecc();
    "regs": t_regs();
    "reset_mid": t_reset_mid();
    "rand_init": t_rand_init();
    "key_delay": t_key_delay();
    "op1": t_op1();
    "op2": t_op2();
    "op3": t_op3();
    "op4": t_op4();
    "op5": t_op5();
    "op8": t_op8();
    "op9": t_op9();
    "ce1": t_ce1();
    "rnd": t_rnd();
    "rnd_err": t_rnd_err();
    "lat_rd_hit": t_lat_rd_hit();
    "perf_rd_hit": t_perf_rd_hit();
    "perf_stream": t_perf_stream();
    default: found = 0;
  endcase
endtask

task automatic run_test(string name);
  bit found;
  found = 0;
`ifdef BSLC_TB_RUN_CORE
  if (!found) run_test_core(name, found);
`endif
`ifdef BSLC_TB_RUN_REKEY
  if (!found) run_test_rekey(name, found);
`endif
`ifdef BSLC_TB_RUN_REVIEW
  if (!found) run_test_review(name, found);
`endif
`ifdef BSLC_TB_RUN_REGS
  if (!found) run_test_regs(name, found);
`endif
`ifdef BSLC_TB_RUN_DEC
  if (!found) run_test_dec(name, found);
`endif
`ifdef BSLC_TB_RUN_MNT
  if (!found) run_test_mnt(name, found);
`endif
`ifdef BSLC_TB_RUN_WEIGHTS
  if (!found) run_test_weights(name, found);
`endif
`ifdef BSLC_TB_RUN_RETRY
  if (!found) run_test_retry(name, found);
`endif
`ifdef BSLC_TB_RUN_ERR
  if (!found) run_test_err(name, found);
`endif
`ifdef BSLC_TB_RUN_REACH
  if (!found) run_test_reach(name, found);
`endif
`ifdef BSLC_TB_RUN_MNTX
  if (!found) run_test_mntx(name, found);
`endif
`ifdef BSLC_TB_RUN_DEC2
  if (!found) run_test_dec2(name, found);
`endif
`ifdef BSLC_TB_RUN_WBT
  if (!found) run_test_wbt(name, found);
`endif
`ifdef BSLC_TB_RUN_FILLCODE
  if (!found) run_test_fillcode(name, found);
`endif
`ifdef BSLC_TB_RUN_MNTPOISON
  if (!found) run_test_mntpoison(name, found);
`endif
  if (!found) begin
    fail($sformatf("unknown test %s", name));
    $display("TEST FAILED %s", name);
    $finish;
  end
endtask
