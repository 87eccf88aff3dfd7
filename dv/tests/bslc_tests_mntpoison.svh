// FAILED CLEAN-INVALIDATE WRITEBACKS AND THE POISONED-LINE TABLE
// Every slice holds 12 dirty lines of one window of 1,024 groups, and the
// writebacks of the 5 in its lowest rows fail. An array walk reaches them
// first, and memory answers them within a few cycles, so their lines enter
// the table while the walk still runs. They must stay listed when the
// operation completes, while the line that each slice had listed before the
// start must leave the table. A range of the same window is walked by
// address and serves as the control.
localparam int CIP_LINES = 12;           // dirty lines per slice
localparam int CIP_FAILS = 5;            // of them with a failing writeback
localparam int CIP_WALL = 0;             // whole cache, array walk
localparam int CIP_WARRAY = 1;           // range of more than 1,024 groups, array walk
localparam int CIP_WADDR = 2;            // range of 1,024 groups, address walk
localparam la_t CIP_TOP = 34'h3_FFFF_FFFF;

int cip_fail_lat = 4;                    // B latency of the first failing writeback of a slice
int cip_fail_step = 3;                   // added for each further one

typedef struct {
  la_t la;
  int row;
  int serial;                            // the full-line write that made it dirty
  bit fails;
} cip_line_t;

// A line of the window in the slice that no earlier pick took
function automatic la_t cip_pick(la_t base, int slice, ref bit used [la_t]);
  la_t la;
  do la = base + la_t'($urandom_range(4095)); while (slice_of(la) != slice || used.exists(la));
  used[la] = 1;
  return la;
endfunction

// Downstream accesses of the line from log entry start on, on every master
function automatic int cip_dn_count(la_t la, int start);
  int n;
  n = 0;
  for (int i = start; i < dn_log.size(); i++) if (dn_log[i].addr[39:6] == la) n++;
  return n;
endfunction

// LINE LISTED BEFORE THE OPERATION
// Slices 0 and 2 lose a partial write miss whose fill and write-out both
// fail. At 64 rows slices 1 and 3 lose a dirty victim instead, which takes a
// few thousand fills. At full size that would take too long, so every slice
// uses a failed fill there.
task automatic cip_prelist(int slice, la_t la);
  bit [31:0] v;
  int start;
  int s;
  if (slice % 2 == 1 && ROWS <= 64) begin
    expect_resp(wr(slice, 8'h30, pa_of(la), 1), OKAY);
    wait_idle();
    dn_wr_err[la] = DECERR;
    dn_wr_err_count[la] = 1;
    evict(la, 8 * BANKS * ROWS);
    wait_idle();
    if (dn_wr_err.exists(la)) fail($sformatf("slice %0d: victim %09x was not written back", slice, la));
    reg_rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_WB_ERR])
      fail($sformatf("slice %0d: IRQ_STATUS %08x after a failed victim writeback", slice, v));
  end else begin
    dn_rd_err[la] = SLVERR;
    dn_rd_err_count[la] = 1;
    dn_wr_err[la] = SLVERR;
    dn_wr_err_count[la] = 1;
    expect_resp(wr(slice, 8'h30, pa_of(la), 0, 5, INCR, CACHE_WBACK, 0, 1), OKAY);
    wait_dn_error(la);
    reg_rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_FILL_LOSS])
      fail($sformatf("slice %0d: IRQ_STATUS %08x after a failed write-out", slice, v));
  end
  lost[la] = 1;

  // the line is listed, so a read is refused without a memory access
  start = dn_log.size();
  s = rd(slice, 8'h31, pa_of(la), 1);
  expect_resp(s, SLVERR);
  wait_idle();
  if (cip_dn_count(la, start) != 0)
    fail($sformatf("slice %0d: read of listed line %09x before the operation went downstream", slice,
                   la));
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
endtask

function automatic mnt_req_t cip_req(int walk, la_t base);
  case (walk)
    CIP_WALL: return mnt_req(MNT_CLEAN_INV, MNT_ALL);
    CIP_WARRAY: return mnt_req(MNT_CLEAN_INV, MNT_RANGE, 0, 0, CIP_TOP);
    default: return mnt_req(MNT_CLEAN_INV, MNT_RANGE, 0, base, base + 4095);
  endcase
endfunction

// VICTIM WRITEBACK IN FLIGHT AT THE START
// A dirty line of the window is evicted and memory holds the B of its
// writeback, then answers SLVERR. The operation must wait for that B, so the
// slice reports only after it, and the line that the B adds to the table
// must leave it again. The B is held until the slice has sent its last
// writeback of the operation and 400 cycles have passed.
task automatic cip_held_victim(int walk, la_t base, ref bit used [la_t]);
  int s;
  la_t v;
  mnt_req_t r;
  la_t none[$];
  int start;
  int rs;
  int n;
  int index;
  int first_wb;
  bit [31:0] st;
  longint unsigned last_aw;
  longint unsigned released;
  where_t w;
  s = 2;
  v = cip_pick(base, s, used);
  expect_resp(wr(s, 8'h38, pa_of(v), 1), OKAY);
  wait_idle();
  dn_wr_err[v] = SLVERR;
  dn_wr_err_count[v] = 1;
  dn_b_hold[v] = 1;
  first_wb = dn_log.size();

  // fills of the slice until the line is the victim, without waiting for memory
  n = 0;
  w.found = 1;
  while (w.found && n < 8 * BANKS * ROWS) begin
    int batch [$];
    for (int i = 0; i < 64; i++) batch.push_back(wr(1 + i % 3, 8'(i % 8), pa_of(rand_la(s)), 1));
    foreach (batch[i]) wait_txn(batch[i]);
    n += 64;
    snapshot();
    w = find_line(v);
  end
  if (w.found) begin
    fail($sformatf("line %09x still resident after %0d fills", v, n));
    dn_b_hold.delete();
    return;
  end
  wait_dn_line(1, v, first_wb, index);
  lost[v] = 1;
  $display("[%0d] held victim %09x of slice %0d written back after %0d fills", cycle, v, s, n);

  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  r = cip_req(walk, base);
  mnt_snapshot();
  mnt_touch_from = next_serial;
  start = dn_log.size();
  mnt_start(r, none);
  last_aw = cycle;
  released = 0;
  while (released == 0) begin
    wait_cycles(16);
    for (int i = start; i < dn_log.size(); i++)
      if (dn_log[i].write && dn_log[i].master == s && dn_log[i].t > last_aw) last_aw = dn_log[i].t;
    reg_rd(REG_MNT_STATUS, st);
    if (st[4+s] || !(st & MNT_BUSY)) begin
      fail($sformatf("%s: MNT_STATUS %08x while the writeback of line %09x is in flight",
                     mnt_name(r), st, v));
      released = cycle;
    end else if (cycle > last_aw + 400 && cycle > mnt_t_start + 400) begin
      released = cycle;
    end
    if (int'(cycle - mnt_t_start) > 200000) begin
      fail($sformatf("%s: slice %0d still sends writebacks after 200,000 cycles", mnt_name(r), s));
      released = cycle;
    end
  end
  dn_b_hold.delete();
  $display("[%0d] %s: B of victim %09x released %0d cycles after the start", cycle, mnt_name(r), v,
           released - mnt_t_start);

  // The specification leaves open whether this failure sets WB_ERROR, since
  // it is not a writeback of the operation, so that bit is not compared.
  wait_dn_error(v);
  start = int'(cycle);
  do begin
    reg_rd(REG_MNT_STATUS, st);
    wait_cycles(16);
  end while ((st & MNT_BUSY) && int'(cycle) - start < 200000);
  $display("%s: MNT_STATUS %08x after the victim's failed B", mnt_name(r), st);
  mnt_wait(r, 200000, st[3]);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_WB_ERR, $sformatf("%s after the victim's failed B", mnt_name(r)),
             32'h1 << IRQ_WB_ERR);
  reg_expect(REG_LOSS, 32'h0, $sformatf("%s: LOSS after the victim's failed B", mnt_name(r)));
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);

  // the operation waited for the B and then removed the line from the table
  start = dn_log.size();
  rs = rd(0, 8'h39, pa_of(v), 1, 5, INCR, CACHE_WBACK);
  expect_resp(rs, OKAY);
  wait_idle();
  if (cip_dn_count(v, start) != 1)
    fail($sformatf("%s: read of line %09x, whose failed victim writeback the operation waited for, made %0d downstream accesses, 1 expected",
                   mnt_name(r), v, cip_dn_count(v, start)));
  if (rdata[rs].size() == 2 && read_line_data(rs) != mem_line(v))
    fail($sformatf("%s: line %09x, whose failed victim writeback the operation waited for, does not read memory's copy",
                   mnt_name(r), v));
endtask

task automatic t_mnt_ci_poison(string name, int walk);
  la_t base;
  la_t pre [SLICES];
  cip_line_t lines [SLICES][$];
  bit used [la_t];
  la_t none[$];
  mnt_req_t r;
  int log_start;
  int b_start;
  int value;
  bit [31:0] v;
  ecc_log_t e;
  int failed_b;
  int before_done;
  int before_last_wb;
  longint unsigned last_wb [SLICES];
  longint unsigned b_at [la_t];

  if ($value$plusargs("CIP_FAIL_LAT=%d", value)) cip_fail_lat = value;
  if ($value$plusargs("CIP_FAIL_STEP=%d", value)) cip_fail_step = value;
  start_block();
  dn_log_en = 1;

  // a window of 4,096 lines from a group boundary is 1,024 groups
  base = rand_la() & ~34'hFFF;
  for (int s = 0; s < SLICES; s++) pre[s] = cip_pick(base, s, used);
  for (int s = 0; s < SLICES; s++) cip_prelist(s, pre[s]);

  // DIRTY LINES
  for (int s = 0; s < SLICES; s++)
    for (int i = 0; i < CIP_LINES; i++) begin
      cip_line_t l;
      l = '{default: 0};
      l.la = cip_pick(base, s, used);
      l.serial = wr(0, 8'(i % 8), pa_of(l.la), 1, 5, INCR, CACHE_WBACK);
      expect_resp(l.serial, OKAY);
      lines[s].push_back(l);
    end
  wait_idle();

  // the failing writebacks are those of the lowest rows, which an array walk reaches first
  snapshot();
  for (int s = 0; s < SLICES; s++) begin
    for (int i = 0; i < lines[s].size(); i++) begin
      where_t w;
      w = find_line(lines[s][i].la);
      if (!w.found || !w.dirty)
        fail($sformatf("slice %0d: line %09x is %s before the operation", s, lines[s][i].la,
                       w.found ? "clean" : "not resident"));
      lines[s][i].row = w.found ? w.row : ROWS;
    end
    lines[s].sort with (item.row);
    for (int i = 0; i < CIP_FAILS; i++) begin
      la_t la;
      la = lines[s][i].la;
      lines[s][i].fails = 1;
      dn_wr_err[la] = i % 2 == 0 ? SLVERR : DECERR;
      dn_wr_err_count[la] = 1;
      dn_b_lat[la] = cip_fail_lat + i * cip_fail_step;
    end
  end

  // OPERATION
  r = cip_req(walk, base);
  if (walk == CIP_WADDR && r.hi[33:2] - r.lo[33:2] >= 1024)
    fail("the control range is not walked by address");
  if (walk == CIP_WARRAY && r.hi[33:2] - r.lo[33:2] < 1024)
    fail("the range is walked by address, not over the array");
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  reg_wr(REG_ECC_INFO, 32'h0);
  mnt_snapshot();
  mnt_touch_from = next_serial;
  log_start = dn_log.size();
  b_start = dn_b_log.size();
  mnt_start(r, none);
  if (mnt_ctrl_word(r) != (walk == CIP_WALL ? 32'h17 : 32'h07))
    fail($sformatf("MNT_CTRL written as %08x", mnt_ctrl_word(r)));
  mnt_wait(r, 200000, 1);
  dn_b_lat.delete();
  for (int s = 0; s < SLICES; s++)
    for (int i = 0; i < lines[s].size(); i++) if (lines[s][i].fails) lost[lines[s][i].la] = 1;

  // STATUS, LOSS AND THE LOG
  // A failed writeback sets WB_ERR and is not an array error, so the ECC log
  // stays empty and nothing is lost without its address.
  reg_expect(REG_LOSS, 32'h0, $sformatf("%s: LOSS", mnt_name(r)));
  reg_expect(REG_IRQ_STATUS, (32'h1 << IRQ_WB_ERR) | (32'h1 << IRQ_MNT_DONE),
             $sformatf("%s: IRQ_STATUS", mnt_name(r)));
  ecc_read(e);
  if (e.corr != 0 || e.uncorr != 0 || e.info != 0)
    fail($sformatf("%s: ECC log %s after failed writebacks", mnt_name(r), ecc_str(e)));
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  mnt_check_lines(r, SLICES * CIP_LINES, walk == CIP_WADDR && ROWS <= 64 ? 1 : 0);

  // WHEN THE FAILING B CAME
  foreach (last_wb[s]) last_wb[s] = 0;
  for (int i = log_start; i < dn_log.size(); i++)
    if (dn_log[i].write && dn_log[i].t <= mnt_t_done && dn_log[i].t > last_wb[dn_log[i].master])
      last_wb[dn_log[i].master] = dn_log[i].t;
  for (int i = b_start; i < dn_b_log.size(); i++)
    if (dn_b_log[i].id < 8'h40 && !b_at.exists(dn_b_log[i].addr[39:6]))
      b_at[dn_b_log[i].addr[39:6]] = dn_b_log[i].t;
  failed_b = 0;
  before_done = 0;
  before_last_wb = 0;
  for (int s = 0; s < SLICES; s++)
    for (int i = 0; i < lines[s].size(); i++) begin
      la_t la;
      if (!lines[s][i].fails) continue;
      la = lines[s][i].la;
      if (dn_wr_err.exists(la) || !b_at.exists(la)) begin
        fail($sformatf("slice %0d: line %09x got no failing writeback B", s, la));
        continue;
      end
      failed_b++;
      if (b_at[la] < mnt_t_done) before_done++;
      if (b_at[la] < last_wb[s]) before_last_wb++;
      $display("%s: slice %0d row %0d line %09x failing B at %0d cycles, the slice's last writeback at %0d, SLICE_DONE seen at %0d",
               mnt_name(r), s, lines[s][i].row, la, b_at[la] - mnt_t_start,
               last_wb[s] - mnt_t_start, mnt_slice_done_at[s] - mnt_t_start);
    end
  $display("%s: %0d failed writebacks, %0d with their B before DONE was read, %0d before the last writeback of their slice",
           mnt_name(r), failed_b, before_done, before_last_wb);
  if (failed_b != SLICES * CIP_FAILS)
    fail($sformatf("%s: %0d of %0d failing writebacks seen", mnt_name(r), failed_b,
                   SLICES * CIP_FAILS));

  // READS AFTER THE OPERATION
  for (int s = 0; s < SLICES; s++) begin
    for (int i = 0; i < lines[s].size(); i++) begin
      la_t la;
      int start;
      int rs;
      la = lines[s][i].la;
      start = dn_log.size();
      rs = rd(0, 8'h32, pa_of(la), 1, 5, INCR, CACHE_WBACK);
      expect_resp(rs, lines[s][i].fails ? SLVERR : OKAY);
      wait_idle();
      if (lines[s][i].fails) begin
        if (rresp[rs].size() != 2 || rresp[rs][0] != SLVERR || rresp[rs][1] != SLVERR)
          fail($sformatf("slice %0d: read of failed line %09x returned %p, SLVERR on both beats expected",
                         s, la, rresp[rs]));
        if (cip_dn_count(la, start) != 0)
          fail($sformatf("slice %0d: read of failed line %09x made %0d downstream accesses, the line must be listed",
                         s, la, cip_dn_count(la, start)));
      end else begin
        if (cip_dn_count(la, start) != 1)
          fail($sformatf("slice %0d: read of line %09x made %0d downstream accesses after its clean-invalidate, 1 expected",
                         s, la, cip_dn_count(la, start)));
        if (rdata[rs].size() == 2 &&
            read_line_data(rs) != {wdata[lines[s][i].serial][1], wdata[lines[s][i].serial][0]})
          fail($sformatf("slice %0d: line %09x read back without the data written before its writeback",
                         s, la));
      end
    end

    // the line listed before the start has left the table and reads memory's copy
    begin
      int start;
      int rs;
      start = dn_log.size();
      rs = rd(0, 8'h33, pa_of(pre[s]), 1, 5, INCR, CACHE_WBACK);
      expect_resp(rs, OKAY);
      wait_idle();
      if (cip_dn_count(pre[s], start) != 1)
        fail($sformatf("slice %0d: read of line %09x, listed before the operation, made %0d downstream accesses, 1 expected",
                       s, pre[s], cip_dn_count(pre[s], start)));
      if (rdata[rs].size() == 2 && read_line_data(rs) != mem_line(pre[s]))
        fail($sformatf("slice %0d: line %09x, listed before the operation, does not read memory's copy",
                       s, pre[s]));
    end
  end

  // LEAVING THE TABLE
  // Two failed lines of each slice take a partial write, which is refused,
  // and then a full-line write, which removes them. The other three leave
  // through an invalidate of their own line and then read memory's copy,
  // which the failed writeback did not change.
  for (int s = 0; s < SLICES; s++) begin
    int k;
    k = 0;
    for (int i = 0; i < lines[s].size(); i++) begin
      la_t la;
      int ws;
      int rs;
      int start;
      if (!lines[s][i].fails) continue;
      la = lines[s][i].la;
      if (k < 2) begin
        start = dn_log.size();
        expect_resp(wr(1, 8'h34, pa_of(la) + 32 * k, 0, 5, INCR, CACHE_WBACK, 0, 1), SLVERR);
        wait_idle();
        if (cip_dn_count(la, start) != 0)
          fail($sformatf("slice %0d: partial write of listed line %09x went downstream", s, la));
        ws = wr(2, 8'h35, pa_of(la), 1, 5, INCR, CACHE_WBACK);
        expect_resp(ws, OKAY);
        wait_idle();
        lost.delete(la);
        rs = rd(3, 8'h36, pa_of(la), 1, 5, INCR, CACHE_WBACK);
        expect_resp(rs, OKAY);
        wait_idle();
        if (rdata[rs].size() == 2 && read_line_data(rs) != {wdata[ws][1], wdata[ws][0]})
          fail($sformatf("slice %0d: line %09x does not read the full-line write that removed it from the table",
                         s, la));
      end else begin
        mnt_snapshot();
        mnt_touch_from = next_serial;
        mnt_run(mnt_req(MNT_INVAL, MNT_RANGE, 0, la, la), 5000);
        start = dn_log.size();
        rs = rd(3, 8'h37, pa_of(la), 1, 5, INCR, CACHE_WBACK);
        expect_resp(rs, OKAY);
        wait_idle();
        if (cip_dn_count(la, start) != 1)
          fail($sformatf("slice %0d: read of line %09x after its invalidate made %0d downstream accesses, 1 expected",
                         s, la, cip_dn_count(la, start)));
        if (rdata[rs].size() == 2 && read_line_data(rs) != mem_line(la))
          fail($sformatf("slice %0d: line %09x does not read memory's copy after its invalidate", s, la));
      end
      k++;
    end
  end
  reg_expect(REG_LOSS, 32'h0, "LOSS after the table was cleared");
  finish_test(name);
endtask

task automatic t_mnt_ci_held(string name, int walk);
  la_t base;
  bit used [la_t];
  start_block();
  dn_log_en = 1;
  base = rand_la() & ~34'hFFF;
  cip_held_victim(walk, base, used);
  finish_test(name);
endtask

task automatic run_test_mntpoison(string name, output bit found);
  found = 1;
  case (name)
    "mnt_ci_poison": t_mnt_ci_poison("mnt_ci_poison", CIP_WALL);
    "mnt_ci_poison_range": t_mnt_ci_poison("mnt_ci_poison_range", CIP_WARRAY);
    "mnt_ci_poison_addr": t_mnt_ci_poison("mnt_ci_poison_addr", CIP_WADDR);
    "mnt_ci_held": t_mnt_ci_held("mnt_ci_held", CIP_WALL);
    "mnt_ci_held_range": t_mnt_ci_held("mnt_ci_held_range", CIP_WARRAY);
    "mnt_ci_held_addr": t_mnt_ci_held("mnt_ci_held_addr", CIP_WADDR);
    default: found = 0;
  endcase
endtask
