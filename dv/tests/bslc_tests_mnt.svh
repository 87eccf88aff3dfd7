// MAINTENANCE REGISTERS
localparam bit [11:0] REG_MNT_LO_L = 12'h038;
localparam bit [11:0] REG_MNT_LO_H = 12'h03C;
localparam bit [11:0] REG_MNT_HI_L = 12'h040;
localparam bit [11:0] REG_MNT_HI_H = 12'h044;
localparam int MNT_CLEAN = 1;
localparam int MNT_INVAL = 2;
localparam int MNT_CLEAN_INV = 3;
localparam int MNT_RANGE = 0;
localparam int MNT_PART = 1;
localparam int MNT_ALL = 2;
localparam bit [31:0] MNT_BUSY = 32'h1;
localparam bit [31:0] MNT_DONE = 32'h2;
localparam bit [31:0] MNT_REJECTED = 32'h4;
localparam bit [31:0] MNT_WB_ERROR = 32'h8;
localparam bit [31:0] MNT_SLICES_DONE = 32'hF0;
localparam int STATUS_MNT_BUSY = 3;

// one operation as software programs it
typedef struct {
  int op;
  int scope;
  bit [3:0] part;
  la_t lo;
  la_t hi;
} mnt_req_t;

// a resident line at the quiet point before an operation
typedef struct {
  bit dirty;
  bit [3:0] part;
} mnt_line_t;

mnt_line_t mnt_before [la_t];
int mnt_touch_from;              // transactions from this serial on may meet the operation
int mnt_serial;                  // stand-in write of the running invalidation, 0 if none
bit mnt_lines [la_t];            // lines whose data the stand-in write may replace
longint unsigned mnt_t_start;
longint unsigned mnt_t_done;
bit mnt_refused;
int mnt_started_in_transition;   // operations started while a transition ran
longint unsigned mnt_slice_done_at [SLICES];   // first poll that saw SLICE_DONE of the slice


function automatic string mnt_name(mnt_req_t r);
  string op;
  string scope;
  case (r.op)
    MNT_CLEAN: op = "clean";
    MNT_INVAL: op = "invalidate";
    MNT_CLEAN_INV: op = "clean-invalidate";
    default: op = $sformatf("op %0d", r.op);
  endcase
  case (r.scope)
    MNT_RANGE: scope = $sformatf("range %09x to %09x", r.lo, r.hi);
    MNT_PART: scope = $sformatf("partition %0d", r.part);
    MNT_ALL: scope = "whole cache";
    default: scope = $sformatf("scope %0d", r.scope);
  endcase
  return {op, " of ", scope};
endfunction

function automatic mnt_req_t mnt_req(int op, int scope, bit [3:0] part = 0, la_t lo = 0,
                                     la_t hi = 0);
  mnt_req_t r;
  r.op = op;
  r.scope = scope;
  r.part = part;
  r.lo = lo;
  r.hi = hi;
  return r;
endfunction

// the scope of the specification's MNT_CTRL table, for a line owned by part
function automatic bit mnt_covers(mnt_req_t r, la_t la, bit [3:0] part);
  case (r.scope)
    MNT_RANGE: return la >= r.lo && la <= r.hi;
    MNT_PART: return part == r.part;
    default: return 1;
  endcase
endfunction

// RESIDENT LINES AT A QUIET POINT
task automatic mnt_snapshot();
  snapshot();
  mnt_before.delete();
  for (int s = 0; s < SLICES; s++)
    for (int b = 0; b < loop_banks; b++)
      for (int r = 0; r < loop_rows; r++) begin
        bit [287:0] word;
        mnt_line_t l;
        word = 288'(tag_img[s][b][r]);
        if (!undo_flips(s, 0, b * ROWS + r, word) || !word[38]) continue;
        l.dirty = word[37];
        l.part = word[35:32];
        mnt_before[la_of(s, word[31:0])] = l;
      end
endtask

function automatic int mnt_dirty_in(int slice);
  int n;
  n = 0;
  foreach (mnt_before[la]) if (slice_of(la) == slice && mnt_before[la].dirty) n++;
  return n;
endfunction

// STAND-IN WRITE OF AN INVALIDATION
// An invalidate drops dirty data, so a covered byte may go back to the value
// memory held at the start. The model adds that value as a write that starts
// with the operation and completes with it: writes that completed before the
// start can no longer be read once it is done, and writes that overlap it stay
// allowed. Memory writes of covered lines during the operation are added too.
// Lines that lost their data and are covered by an invalidating operation
// leave the poisoned-line table, and their bytes are memory's again. The
// extra lines are those that traffic may reach during the operation.
function automatic bit mnt_takes(mnt_req_t r, la_t la);
  if (r.op == MNT_CLEAN) return 0;
  // a clean-invalidate writes resident data back, so only lost lines change
  if (r.op == MNT_CLEAN_INV && !lost.exists(la)) return 0;
  if (r.scope == MNT_PART) return mnt_before.exists(la) && mnt_before[la].part == r.part;
  return mnt_covers(r, la, 0);
endfunction

// a request of the partition may install a line that is not resident, and a
// hit leaves the owner as it was
function automatic bit mnt_may_own(mnt_req_t r, la_t la);
  return !mnt_before.exists(la) || mnt_before[la].part == r.part;
endfunction

task automatic mnt_stand_in(mnt_req_t r, la_t extra[$]);
  txn_t t;
  hent_t e;
  mnt_lines.delete();
  if (r.op == MNT_CLEAN) return;
  foreach (hist[a]) if (mnt_takes(r, a[39:6])) mnt_lines[a[39:6]] = 1;
  foreach (mnt_before[la]) if (mnt_takes(r, la)) mnt_lines[la] = 1;
  foreach (extra[i]) begin
    if (r.scope == MNT_PART) begin
      if (r.op == MNT_INVAL && mnt_may_own(r, extra[i])) mnt_lines[extra[i]] = 1;
      continue;
    end
    // a random burst from a line reaches at most eight lines either side
    for (int k = -8; k <= 8; k++) if (mnt_takes(r, extra[i] + la_t'(k))) mnt_lines[extra[i] + la_t'(k)] = 1;
  end
  if (mnt_lines.size() == 0) return;
  t = '{default: 0};
  t.port = -1;
  t.write = 1;
  t.t_issue = cycle;
  t.t_first = cycle;
  t.t_addr = cycle;
  t.resp = OKAY;
  mnt_serial = next_serial++;
  txn[mnt_serial] = t;
  foreach (mnt_lines[la])
    for (int k = 0; k < loop_line_bytes; k++) begin
      addr_t a;
      a = {la, k[5:0]};
      hist_touch(a);
      e.serial = mnt_serial;
      e.val = mem_line(la)[8*k+:8];
      e.t_start = cycle;
      hist[a].push_back(e);
    end
endtask

always @(posedge clk)
  for (int m = 0; m < SLICES; m++)
    if (mnt_serial != 0 && !txn[mnt_serial].done && m_axi_bvalid[m] && m_axi_bready[m] &&
        m_axi_bresp[2*m+:2] == OKAY && dn_b_line[m].exists(m_axi_bid[8*m+:8])) begin
      la_t la;
      la = dn_b_line[m][m_axi_bid[8*m+:8]];
      if (mnt_lines.exists(la))
        for (int k = 0; k < loop_line_bytes; k++) begin
          addr_t a;
          hent_t e;
          a = {la, k[5:0]};
          if (!hist.exists(a)) continue;
          e.serial = mnt_serial;
          e.val = mem_line(la)[8*k+:8];
          e.t_start = cycle;
          hist[a].push_back(e);
        end
    end

// START, POLL AND COMPLETION
task automatic mnt_program(mnt_req_t r);
  addr_t lo;
  addr_t hi;
  lo = pa_of(r.lo);
  hi = pa_of(r.hi);
  reg_wr(REG_MNT_LO_L, lo[31:0]);
  reg_wr(REG_MNT_LO_H, 32'(lo[39:32]));
  reg_wr(REG_MNT_HI_L, hi[31:0]);
  reg_wr(REG_MNT_HI_H, 32'(hi[39:32]));
endtask

function automatic bit [31:0] mnt_ctrl_word(mnt_req_t r, bit start = 1);
  return 32'(start) | 32'(r.op << 1) | 32'(r.scope << 3) | (32'(r.part) << 8);
endfunction

// lines of the transactions from mnt_touch_from on
function automatic void mnt_touched(output bit any [la_t]);
  any.delete();
  foreach (txn[s]) begin
    la_t lines[$];
    if (s < mnt_touch_from || txn[s].port < 0) continue;
    line_requests(s, lines);
    foreach (lines[i]) any[lines[i]] = 1;
  end
endfunction

task automatic mnt_start(mnt_req_t r, la_t extra[$]);
  mnt_program(r);
  mnt_refused = 0;
  mnt_stand_in(r, extra);
  reg_wr(REG_MNT_CTRL, mnt_ctrl_word(r));
  mnt_t_start = cycle;
  if (in_transition) mnt_started_in_transition++;
  if (verbose) $display("[%0d] maintenance start: %s", cycle, mnt_name(r));
endtask

// poll MNT_STATUS until the operation completes; the stand-in write then completes
task automatic mnt_wait(mnt_req_t r, int limit, bit expect_wb_error = 0);
  bit [31:0] v;
  bit [31:0] st;
  int start;
  start = int'(cycle);
  foreach (mnt_slice_done_at[m]) mnt_slice_done_at[m] = 0;
  forever begin
    reg_rd(REG_MNT_STATUS, v);
    for (int m = 0; m < SLICES; m++)
      if (v[4+m] && mnt_slice_done_at[m] == 0) mnt_slice_done_at[m] = cycle;
    if (v & MNT_REJECTED) begin
      fail($sformatf("%s: the start was refused, MNT_STATUS %08x", mnt_name(r), v));
      mnt_refused = 1;
      break;
    end
    if (!(v & MNT_BUSY)) break;
    reg_rd(REG_STATUS, st);
    if (!st[STATUS_MNT_BUSY]) begin
      reg_rd(REG_MNT_STATUS, v);
      if (v & MNT_BUSY)
        fail($sformatf("%s: STATUS.MNT_BUSY reads 0 while MNT_STATUS %08x is busy", mnt_name(r), v));
    end
    if (int'(cycle) - start > limit) begin
      fail($sformatf("%s: not complete %0d cycles after its start, MNT_STATUS %08x", mnt_name(r),
                     limit, v));
      mnt_refused = 1;
      break;
    end
    wait_cycles(16);
  end
  mnt_t_done = cycle;
  if (mnt_serial != 0) begin
    txn[mnt_serial].done = 1;
    txn[mnt_serial].t_done = cycle;
    if (!mnt_refused && r.scope != MNT_PART)
      foreach (mnt_lines[la]) if (lost.exists(la)) lost.delete(la);
    mnt_serial = 0;
  end
  if (mnt_refused) return;
  if (v != (MNT_DONE | MNT_SLICES_DONE | (expect_wb_error ? MNT_WB_ERROR : 0)))
    fail($sformatf("%s: MNT_STATUS %08x at completion, expected %08x", mnt_name(r), v,
                   MNT_DONE | MNT_SLICES_DONE | (expect_wb_error ? MNT_WB_ERROR : 0)));
  reg_rd(REG_STATUS, st);
  if (st[STATUS_MNT_BUSY]) fail($sformatf("%s: STATUS.MNT_BUSY set after completion", mnt_name(r)));
  reg_rd(REG_IRQ_STATUS, st);
  if (!st[IRQ_MNT_DONE])
    fail($sformatf("%s: IRQ_STATUS %08x lacks MNT_DONE after completion", mnt_name(r), st));
  $display("[%0d] %s complete after %0d cycles", cycle, mnt_name(r), mnt_t_done - mnt_t_start);
endtask

task automatic mnt_run(mnt_req_t r, int limit, bit expect_wb_error = 0, la_t extra[$] = {});
  mnt_start(r, extra);
  mnt_wait(r, limit, expect_wb_error);
  reg_wr(REG_IRQ_STATUS, 32'h1 << IRQ_MNT_DONE);
endtask

// LINES THAT NO REQUEST MET
// A line resident at the quiet point and not requested since is acted on
// exactly as its scope says, and every other such line is left as it was.
task automatic mnt_check_lines(mnt_req_t r, int min_covered = 1, int min_outside = 1);
  bit touched [la_t];
  int covered;
  int outside;
  int kept;
  int errs;
  if (mnt_refused) return;
  mnt_touched(touched);
  snapshot();
  covered = 0;
  outside = 0;
  kept = 0;
  errs = 0;
  foreach (mnt_before[la]) begin
    where_t w;
    if (touched.exists(la)) continue;
    w = find_line(la);
    if (mnt_covers(r, la, mnt_before[la].part)) begin
      covered++;
      if (r.op == MNT_CLEAN) begin
        if (w.found) kept++;
        if (w.found && w.dirty && errs++ < 8)
          fail($sformatf("%s: line %09x is still dirty", mnt_name(r), la));
      end else if (w.found && errs++ < 8) begin
        fail($sformatf("%s: line %09x (partition %0d, %s) is still resident", mnt_name(r), la,
                       mnt_before[la].part, mnt_before[la].dirty ? "dirty" : "clean"));
      end
    end else begin
      outside++;
      if (!w.found) begin
        if (errs++ < 8)
          fail($sformatf("%s: line %09x outside the scope has left the cache", mnt_name(r), la));
      end else if ((w.dirty != mnt_before[la].dirty || w.part != mnt_before[la].part) && errs++ < 8)
        fail($sformatf("%s: line %09x outside the scope went from dirty %0d partition %0d to dirty %0d partition %0d",
                       mnt_name(r), la, mnt_before[la].dirty, mnt_before[la].part, w.dirty, w.part));
    end
  end
  $display("%s: %0d untouched lines covered (%0d kept), %0d outside", mnt_name(r), covered, kept,
           outside);
  if (covered < min_covered)
    fail($sformatf("%s: only %0d untouched lines in scope, the test needs %0d", mnt_name(r),
                   covered, min_covered));
  if (outside < min_outside)
    fail($sformatf("%s: only %0d untouched lines outside the scope, the test needs %0d",
                   mnt_name(r), outside, min_outside));
endtask

// TRAFFIC THAT MEETS AN OPERATION
// Requests of the partition under maintenance are single-line and go only to
// the lines in own[], so the model knows every line that partition may
// install. Other requests are random bursts over the pool.
task automatic mnt_traffic(la_t pool[$], la_t own[$], bit [3:0] part, bit part_scope, int count);
  for (int n = 0; n < count; n++) begin
    int p;
    bit [7:0] id;
    bit [3:0] user;
    p = $urandom_range(3);
    id = 8'($urandom_range(7));
    if (part_scope && own.size() > 0 && $urandom_range(2) == 0) begin
      la_t la;
      la = own[$urandom_range(own.size() - 1)];
      case ($urandom_range(2))
        0: void'(rd(p, id, pa_of(la), 1, 5, INCR, CACHE_WBACK, part));
        1: void'(wr(p, id, pa_of(la), 1, 5, INCR, CACHE_WBACK, part));
        default: void'(wr(p, id, pa_of(la) + 32 * $urandom_range(1), 0, 5, INCR, CACHE_WBACK, part, 1));
      endcase
    end else begin
      addr_t addr;
      int len;
      int size;
      bit [1:0] burst;
      rand_burst(pool[$urandom_range(pool.size() - 1)], addr, len, size, burst);
      do user = 4'($urandom_range(15)); while (part_scope && user == part);
      if ($urandom_range(1))
        void'(wr(p, id, addr, len, size, burst, CACHE_WBACK, user, $urandom_range(1)));
      else void'(rd(p, id, addr, len, size, burst, CACHE_WBACK, user));
    end
    if ($urandom_range(3) == 0) @(posedge clk);
  end
endtask

// lines of the window, dirty and clean, owned by part or by 6 to 9
task automatic mnt_install(la_t lines[$], bit [3:0] part);
  foreach (lines[i]) begin
    bit [3:0] user;
    user = (i % 3 == 0) ? part : 4'(6 + i % 4);
    if (i % 2 == 0) void'(wr(i % PORTS, 8'(i % 8), pa_of(lines[i]), 1, 5, INCR, CACHE_WBACK, user));
    else void'(rd(i % PORTS, 8'(i % 8), pa_of(lines[i]), 1, 5, INCR, CACHE_WBACK, user));
  end
endtask

// ONE OPERATION UNDER RANDOM TRAFFIC
// The window holds 2,048 consecutive lines and the range its middle 1,024, so
// every slice walks 256 lines by address.
int mnt_limit = 200000;

task automatic mnt_round(int op, int scope, int traffic = 400);
  la_t base;
  la_t pool[$];
  la_t hot[$];
  la_t own[$];
  bit used [la_t];
  mnt_req_t r;
  bit [3:0] part;
  part = 4'd5;
  base = rand_la() & ~34'h7FF;
  while (pool.size() < 384) begin
    la_t la;
    la = base + la_t'($urandom_range(2047));
    if (used.exists(la)) continue;
    used[la] = 1;
    pool.push_back(la);
  end
  mnt_install(pool, part);
  wait_idle();
  wait_reloc_quiet();
  mnt_snapshot();

  // hot lines meet the operation; new lines in the window are allocated after its start
  for (int i = 0; i < 48; i++) hot.push_back(pool[$urandom_range(pool.size() - 1)]);
  for (int i = 0; i < 16; i++) hot.push_back(base + la_t'($urandom_range(2047)));
  foreach (hot[i]) if (i % 2 == 0) own.push_back(hot[i]);
  r = mnt_req(op, scope, part, base + 512, base + 1535);
  mnt_touch_from = next_serial;
  fork
    mnt_traffic(hot, own, part, scope == MNT_PART, traffic);
    begin
      wait_cycles(40);
      if (scope == MNT_PART) mnt_run(r, mnt_limit, 0, own);
      else mnt_run(r, mnt_limit, 0, hot);
    end
  join
  wait_idle();
  mnt_check_lines(r, 8, scope == MNT_ALL ? 0 : 8);
  residency_walk();
endtask

task automatic t_mnt_scopes(string name, int op);
  start_block();
  set_backpressure(80);
  mnt_round(op, MNT_RANGE);
  mnt_round(op, MNT_PART);
  mnt_round(op, MNT_ALL);
  set_backpressure(100);
  finish_test(name);
endtask

// EVERY OPERATION AND SCOPE DURING TRANSITIONS
task automatic t_mnt_rekey();
  start_block();
  rk_setup(2, 1);
  set_backpressure(80);
  mnt_started_in_transition = 0;
  for (int op = MNT_CLEAN; op <= MNT_CLEAN_INV; op++)
    for (int scope = MNT_RANGE; scope <= MNT_ALL; scope++) mnt_round(op, scope);
  $display("mnt_rekey: %0d transitions finished, %0d of 9 operations started inside one",
           epochs_done, mnt_started_in_transition);
  if (epochs_done < 2) fail($sformatf("only %0d transitions finished", epochs_done));
  if (mnt_started_in_transition < 6)
    fail($sformatf("only %0d of 9 operations started inside a transition", mnt_started_in_transition));
  set_backpressure(100);
  finish_test("mnt_rekey");
endtask

// RANGES EITHER SIDE OF THE WALK SWITCH
// A range is walked by address when hi[33:2] - lo[33:2] is below 1,024.
// 4,096 lines from a start aligned to a group of four are 1,024 groups and
// 4,100 lines are 1,025. Lines just outside both ends are resident and must
// stay.
task automatic mnt_range_size(int lines, int op, int offset = 0);
  la_t lo;
  la_t hi;
  la_t pool[$];
  la_t hot[$];
  la_t none[$];
  bit used [la_t];
  mnt_req_t r;
  lo = (rand_la() & ~34'hFFF) + 34'h400 + la_t'(offset);
  hi = lo + la_t'(lines - 1);
  for (int k = 1; k <= 4; k++) begin
    pool.push_back(lo - la_t'(k));
    pool.push_back(hi + la_t'(k));
    pool.push_back(lo + la_t'(k - 1));
    pool.push_back(hi - la_t'(k - 1));
  end
  foreach (pool[i]) used[pool[i]] = 1;
  while (pool.size() < 600) begin
    la_t la;
    la = lo - 64 + la_t'($urandom_range(lines + 127));
    if (used.exists(la)) continue;
    used[la] = 1;
    pool.push_back(la);
  end
  mnt_install(pool, 4'd5);
  wait_idle();
  mnt_snapshot();
  for (int i = 0; i < 32; i++) hot.push_back(pool[16+$urandom_range(pool.size() - 17)]);
  r = mnt_req(op, MNT_RANGE, 0, lo, hi);
  mnt_touch_from = next_serial;
  fork
    mnt_traffic(hot, none, 0, 0, 200);
    begin
      wait_cycles(30);
      mnt_run(r, mnt_limit, 0, hot);
    end
  join
  wait_idle();
  mnt_check_lines(r, 100, 8);

  // both ends of the range, line by line
  snapshot();
  for (int k = 1; k <= 4; k++) begin
    where_t w;
    w = find_line(lo - la_t'(k));
    if (!w.found) fail($sformatf("%s: line %0d below the range has left", mnt_name(r), k));
    w = find_line(hi + la_t'(k));
    if (!w.found) fail($sformatf("%s: line %0d above the range has left", mnt_name(r), k));
    w = find_line(lo + la_t'(k - 1));
    if (op != MNT_CLEAN && w.found)
      fail($sformatf("%s: line %0d of the range is still resident", mnt_name(r), k - 1));
    w = find_line(hi - la_t'(k - 1));
    if (op != MNT_CLEAN && w.found)
      fail($sformatf("%s: line %0d from the end of the range is still resident", mnt_name(r),
                     k - 1));
  end
  $display("%s: %0d lines, %0d cycles", mnt_name(r), lines, mnt_t_done - mnt_t_start);
  residency_walk();
endtask

task automatic t_mnt_range();
  mnt_req_t r;
  la_t x;
  la_t y;
  la_t none[$];
  where_t w;
  start_block();
  set_backpressure(80);
  mnt_range_size(4096, MNT_CLEAN_INV);
  mnt_range_size(4100, MNT_CLEAN_INV);
  mnt_range_size(4096, MNT_CLEAN);
  mnt_range_size(4100, MNT_INVAL);
  // from a start at the last line of a group, 4,094 lines span 1,025 groups
  mnt_range_size(4094, MNT_CLEAN_INV, 3);
  mnt_range_size(4093, MNT_CLEAN_INV, 3);
  set_backpressure(100);

  // one line, and an empty range whose start lies above its end
  fresh_line(2, 1, x, w);
  fresh_line(2, 1, y, w);
  mnt_snapshot();
  mnt_touch_from = next_serial;
  r = mnt_req(MNT_INVAL, MNT_RANGE, 0, x, x);
  mnt_run(r, 5000);
  mnt_check_lines(r, 1, 1);
  mnt_snapshot();
  r = mnt_req(MNT_INVAL, MNT_RANGE, 0, y, y - 1);
  mnt_start(r, none);
  wait_cycles(8);
  begin
    bit [31:0] v;
    reg_rd(REG_MNT_STATUS, v);
    if (v & MNT_BUSY) fail($sformatf("an empty range still busy 8 cycles after its start, MNT_STATUS %08x", v));
  end
  mnt_wait(r, 5000);
  mnt_check_lines(r, 0, 1);
  finish_test("mnt_range");
endtask

// AN INVALIDATE DROPS DIRTY DATA AND CLEARS POISONED LINES
task automatic t_mnt_inval_drop();
  la_t base;
  la_t lines[$];
  la_t u;
  la_t v;
  mnt_req_t r;
  int log_start;
  start_block();
  dn_log_en = 1;
  base = rand_la() & ~34'h3FF;
  for (int i = 0; i < 256; i += 4) lines.push_back(base + la_t'(i) + la_t'($urandom_range(3)));
  install_dirty(lines);
  wait_idle();
  mnt_snapshot();
  mnt_touch_from = next_serial;
  log_start = dn_log.size();
  r = mnt_req(MNT_INVAL, MNT_RANGE, 0, base, base + 255);
  mnt_run(r, 20000);
  mnt_check_lines(r, lines.size(), 0);
  for (int i = log_start; i < dn_log.size(); i++)
    if (dn_log[i].write && dn_log[i].addr[39:6] >= base && dn_log[i].addr[39:6] <= base + 255)
      fail($sformatf("%s: downstream write of line %09x", mnt_name(r), dn_log[i].addr[39:6]));

  // the dropped bytes read back as memory holds them
  foreach (lines[i]) void'(rd(i % PORTS, 8'h10, pa_of(lines[i]), 1));
  wait_idle();

  // A poisoned line leaves the table through an invalidate or a
  // clean-invalidate, and stays through one by partition, since it has no owner.
  make_fill_loss(1, u);
  make_fill_loss(3, v);
  expect_resp(rd(0, 8'h11, pa_of(u), 1), SLVERR);
  expect_resp(rd(1, 8'h11, pa_of(v), 1), SLVERR);
  wait_idle();
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  mnt_snapshot();
  mnt_touch_from = next_serial;
  for (int p = 0; p < 16; p++) mnt_run(mnt_req(MNT_INVAL, MNT_PART, 4'(p)), 5000);
  expect_resp(rd(2, 8'h11, pa_of(u), 1), SLVERR);
  expect_resp(rd(3, 8'h11, pa_of(v), 1), SLVERR);
  wait_idle();
  mnt_run(mnt_req(MNT_INVAL, MNT_RANGE, 0, u, u), 5000);
  mnt_run(mnt_req(MNT_CLEAN_INV, MNT_RANGE, 0, v, v), 5000);
  expect_resp(rd(2, 8'h12, pa_of(u), 1), OKAY);
  expect_resp(rd(3, 8'h12, pa_of(v), 1), OKAY);
  wait_idle();
  finish_test("mnt_inval_drop");
endtask

// SLVERR ON A CLEAN WRITEBACK
// The line is still resident and is marked dirty again. A clean-invalidate
// loses the data and poisons the line.
task automatic t_mnt_wb_err();
  la_t x;
  la_t y;
  where_t w;
  bit [31:0] v;
  start_block();
  fresh_line(1, 1, x, w);
  fresh_line(2, 1, y, w);
  mon_clear();
  dn_wr_err[x] = SLVERR;
  dn_wr_err_count[x] = 1;
  mnt_snapshot();
  mnt_touch_from = next_serial;
  mnt_run(mnt_req(MNT_CLEAN, MNT_RANGE, 0, x, x), 5000, 1);
  wait_idle();
  snapshot();
  w = find_line(x);
  if (!w.found) fail("the line of the failed clean has left the cache");
  else if (!w.dirty) fail("the line of the failed clean is not dirty again");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_WB_ERR, "after the failed clean");
  if (dn_wr_err.exists(x)) fail("the clean sent no writeback");
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  expect_resp(rd(0, 8'h13, pa_of(x), 1), OKAY);
  wait_idle();

  // the next clean succeeds and clears WB_ERROR
  mnt_snapshot();
  mnt_touch_from = next_serial;
  mnt_run(mnt_req(MNT_CLEAN, MNT_RANGE, 0, x, x), 5000);
  mnt_check_lines(mnt_req(MNT_CLEAN, MNT_RANGE, 0, x, x), 1, 1);
  reg_expect(REG_IRQ_STATUS, 32'h0, "after a clean that succeeded");

  // a failed clean-invalidate loses the line
  dn_wr_err[y] = SLVERR;
  dn_wr_err_count[y] = 1;
  mnt_snapshot();
  mnt_touch_from = next_serial;
  mnt_run(mnt_req(MNT_CLEAN_INV, MNT_RANGE, 0, y, y), 5000, 1);
  lost[y] = 1;
  wait_idle();
  reg_rd(REG_IRQ_STATUS, v);
  if (!v[IRQ_WB_ERR]) fail($sformatf("IRQ_STATUS %08x after a failed clean-invalidate", v));
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  expect_resp(rd(3, 8'h14, pa_of(y), 1), SLVERR);
  wait_idle();

  // uncorrectable data: a clean sends no write and leaves the line dirty, a
  // clean-invalidate poisons it
  begin
    la_t z;
    la_t q;
    where_t wz;
    where_t wq;
    ecc_log_t e;
    int log_start;
    dn_log_en = 1;
    fresh_line(0, 1, z, wz);
    fresh_line(3, 1, q, wq);
    ecc_clear_all();
    flip_data(z, wz, 1, data_mask(2, 4, 9));
    log_start = dn_log.size();
    mnt_snapshot();
    mnt_touch_from = next_serial;
    mnt_run(mnt_req(MNT_CLEAN, MNT_RANGE, 0, z, z), 5000, 1);
    for (int i = log_start; i < dn_log.size(); i++)
      if (dn_log[i].write && dn_log[i].addr[39:6] == z)
        fail("a clean of a line with an uncorrectable word sent a write");
    snapshot();
    wz = find_line(z);
    if (!wz.found || !wz.dirty) fail("a clean of a line with an uncorrectable word left it clean or gone");
    ecc_read(e);
    ecc_expect_counts("clean of an uncorrectable word", e, 0, 1);
    ecc_expect_capture("clean of an uncorrectable word", e, 1, 1, 0, data_loc(wz, 1), 1, z, 0);
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ECC_UNCORR, "clean of an uncorrectable word");
    expect_resp(rd(1, 8'h15, pa_of(z), 1), SLVERR);
    wait_idle();
    expect_resp(wr(1, 8'h15, pa_of(z), 1), OKAY);
    wait_idle();

    ecc_clear_all();
    flip_data(q, wq, 0, data_mask(0, 1, 2));
    mnt_snapshot();
    mnt_touch_from = next_serial;
    mnt_run(mnt_req(MNT_CLEAN_INV, MNT_RANGE, 0, q, q), 5000, 1);
    lost[q] = 1;
    snapshot();
    if (find_line(q).found) fail("a clean-invalidate of a line with an uncorrectable word left it resident");
    expect_resp(rd(2, 8'h16, pa_of(q), 1), SLVERR);
    wait_idle();
    ecc_clear_all();
  end
  finish_test("mnt_wb_err");
endtask

// A START WHILE BUSY, COMPLETION AND THE MAINTENANCE-DONE INTERRUPT
task automatic t_mnt_busy();
  la_t lines[$];
  mnt_req_t r;
  mnt_req_t other;
  bit [31:0] v;
  la_t none[$];
  apb_strict = 1;
  start_block();
  for (int i = 0; i < 1024; i++) lines.push_back(rand_la());
  install_dirty(lines);
  wait_idle();
  mnt_snapshot();
  mnt_touch_from = next_serial;

  // the running operation ignores a refused start and later register writes
  mon_clear();
  r = mnt_req(MNT_CLEAN, MNT_ALL);
  other = mnt_req(MNT_INVAL, MNT_RANGE, 4'd3, lines[0], lines[0]);
  mnt_start(r, none);
  reg_rd(REG_MNT_STATUS, v);
  if (v != MNT_BUSY) fail($sformatf("MNT_STATUS %08x right after an accepted start", v));
  reg_expect(REG_STATUS, 32'h1 << STATUS_MNT_BUSY, "right after an accepted start",
             32'h1 << STATUS_MNT_BUSY);
  mnt_program(other);
  reg_wr(REG_MNT_CTRL, mnt_ctrl_word(other));
  reg_rd(REG_MNT_STATUS, v);
  if (v[2:0] != 3'b101) fail($sformatf("MNT_STATUS %08x after a start while busy", v));
  reg_wr(REG_MNT_CTRL, mnt_ctrl_word(other, 0));
  begin
    bit [31:0] w;
    int start;
    start = int'(cycle);
    do begin
      reg_rd(REG_MNT_STATUS, w);
      wait_cycles(16);
    end while ((w & MNT_BUSY) && int'(cycle) - start < 100000);
    mnt_t_done = cycle;
    if (w != (MNT_DONE | MNT_REJECTED | MNT_SLICES_DONE))
      fail($sformatf("MNT_STATUS %08x when the operation ended after a refused start", w));
  end
  mnt_check_lines(r, 100, 0);
  reg_expect(REG_MNT_CTRL, mnt_ctrl_word(other, 0), "MNT_CTRL written during the operation");
  irq_check_source("MNT_DONE", IRQ_MNT_DONE, 32'h1 << IRQ_MNT_DONE);

  // refused starts while idle keep DONE and set REJECTED
  reg_wr(REG_MNT_CTRL, 32'h1);
  reg_expect(REG_MNT_STATUS, MNT_DONE | MNT_REJECTED | MNT_SLICES_DONE, "start with OP 0");
  reg_wr(REG_MNT_CTRL, 32'h1 | 32'(MNT_CLEAN << 1) | 32'(3 << 3));
  reg_expect(REG_MNT_STATUS, MNT_DONE | MNT_REJECTED | MNT_SLICES_DONE, "start with SCOPE 3");
  reg_expect(REG_IRQ_STATUS, 32'h0, "refused starts");

  // an accepted start clears REJECTED, and an enabled MNT_DONE raises irq
  mon_clear();
  reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_MNT_DONE);
  mnt_snapshot();
  mnt_touch_from = next_serial;
  r = mnt_req(MNT_CLEAN_INV, MNT_RANGE, 0, lines[1], lines[1]);
  mnt_start(r, none);
  mnt_wait(r, 5000);
  wait_cycles(4);
  if (!irq) fail("MNT_DONE enabled: irq low after completion");
  if (irq_first(mon_base, 1) != 0 && irq_first(mon_base, 1) < mnt_t_start)
    fail("MNT_DONE enabled: irq rose before the operation started");
  reg_wr(REG_IRQ_STATUS, 32'h1 << IRQ_MNT_DONE);
  wait_cycles(4);
  if (irq) fail("irq high after MNT_DONE was cleared");
  reg_wr(REG_IRQ_ENABLE, 32'h0);

  // a start before initialization is accepted, and the walks begin once it ends
  model_reset();
  reset_block(600);
  mnt_before.delete();
  mnt_touch_from = next_serial;
  r = mnt_req(MNT_CLEAN_INV, MNT_ALL);
  mnt_start(r, none);
  reg_rd(REG_MNT_STATUS, v);
  if (v != MNT_BUSY) fail($sformatf("MNT_STATUS %08x after a start before initialization", v));
  wait_init();
  mnt_wait(r, 20000);
  apb_strict = 0;
  finish_test("mnt_busy");
endtask

// PROGRESS UNDER DEMAND
// Four ports keep 16 reads each on resident lines of slice 0 during a
// transition while a whole-cache clean-invalidate runs. The specification
// gives the engine one tag-pipeline slot in 16 while it has work. An array
// walk needs ROWS row steps and one step per dirty entry in scope, each
// locked entry adds at most T_L + 16 + Pp, and the last writeback then needs
// at most T_W for its B. Only the hammered lines can be locked, by their
// refills. T_R, T_W and T_L are taken with L = 1,000.
task automatic t_mnt_progress();
  la_t lines[$];
  la_t hot[$];
  mnt_req_t r;
  longint unsigned bound;
  longint unsigned t_w;
  longint unsigned t_r;
  longint unsigned t_l;
  int dirty_max;
  int ptr_at_start;
  int ptr_at_done;
  int ptr_trace[$];
  bit irq_trace[$];
  la_t none[$];
  start_block();
  for (int i = 0; i < 2 * BANKS * ROWS; i++) lines.push_back(rand_la());
  install_dirty(lines);
  for (int i = 0; i < 64; i++) hot.push_back(rand_la(0));
  install_clean(hot);
  wait_idle();
  rk_setup(64, 1);
  rk_access(0, 8);
  wait_cycles(50);
  if (!in_transition) fail("no transition runs before the hammer");
  mnt_snapshot();
  dirty_max = 0;
  for (int s = 0; s < SLICES; s++) if (mnt_dirty_in(s) > dirty_max) dirty_max = mnt_dirty_in(s);
  t_r = (MSHRS + 33) * 17 + 1000;
  t_w = (WBTS + 17 + 288) * 17 + 1000;
  t_l = (t_w > t_r ? t_w : t_r) + 64 + 1 + t_r;
  bound = 16 * longint'(ROWS + dirty_max) + longint'(hot.size()) * (t_l + 16 + 16) + t_w;

  for (int p = 0; p < PORTS; p++) begin
    max_rd_out[p] = 16;
    for (int i = 0; i < 8000; i++)
      void'(rd(p, 8'(i % 16), pa_of(hot[$urandom_range(hot.size() - 1)]), 1));
  end
  wait_cycles(300);
  mnt_touch_from = next_serial;
  r = mnt_req(MNT_CLEAN_INV, MNT_ALL);
  reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_MNT_DONE);
  mnt_start(r, none);
  ptr_at_start = reloc_ptr[0];
  fork
    mnt_wait(r, int'(bound) + 2000);
    while (mnt_t_done < mnt_t_start) begin
      @(posedge clk);
      ptr_trace.push_back(reloc_ptr[0]);
      irq_trace.push_back(irq);
    end
  join
  reg_wr(REG_IRQ_ENABLE, 32'h0);

  // MNT_DONE is set in the cycle after the last slice report and irq a cycle
  // later, so the operation ended two samples before irq rose
  ptr_at_done = -1;
  foreach (irq_trace[i])
    if (irq_trace[i]) begin
      ptr_at_done = i >= 2 ? ptr_trace[i-2] : ptr_at_start;
      break;
    end
  if (ptr_at_done < 0) begin
    fail("irq did not rise with MNT_DONE enabled");
    ptr_at_done = reloc_ptr[0];
  end
  $display("mnt_progress: %0d cycles under load, bound %0d (ROWS %0d, at most %0d dirty lines in a slice, %0d hammered), slice 0 pointer %0d to %0d",
           mnt_t_done - mnt_t_start, bound, ROWS, dirty_max, hot.size(), ptr_at_start, ptr_at_done);
  if (mnt_t_done - mnt_t_start > bound)
    fail($sformatf("the operation took %0d cycles under load, bound %0d", mnt_t_done - mnt_t_start,
                   bound));
  if (ar_q[0].size() == 0) fail("the hammer ended before the operation");
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);

  // the pointer steps at most once between the start and the end
  if (ptr_at_done > ptr_at_start + 1)
    fail($sformatf("slice 0 pointer went from %0d to %0d during the operation", ptr_at_start,
                   ptr_at_done));
  wait_cycles(3000);
  if (in_transition && reloc_ptr[0] == ptr_at_done && ptr_at_done < ROWS)
    fail($sformatf("slice 0 pointer still at %0d 3,000 cycles after the operation", ptr_at_done));
  for (int p = 0; p < PORTS; p++) begin
    pending_cmds -= ar_q[p].size();
    ar_q[p].delete();
  end
  u_key.endless = 0;
  u_key.hold = 0;
  wait_idle();
  for (int p = 0; p < PORTS; p++) max_rd_out[p] = 64;
  apb_wr(REG_RELOC_PERIOD, 32'd2);
  if (in_transition) rk_finish();
  finish_test("mnt_progress");
endtask

// PARTITION CAPS
// Each slice enforces PART_CAP / 4. The count a fill sees can miss the two
// commits just ahead of it, and a fill whose candidates hold no line of its
// partition follows the normal rule. With the cap at half a slice the second
// happens to one fill in 2^16, so the test allows only the two.
function automatic void mnt_owned_per_slice(output int count [SLICES][16]);
  for (int s = 0; s < SLICES; s++)
    for (int p = 0; p < 16; p++) count[s][p] = 0;
  for (int s = 0; s < SLICES; s++)
    for (int b = 0; b < loop_banks; b++)
      for (int r = 0; r < loop_rows; r++) begin
        bit [45:0] word;
        word = tag_img[s][b][r];
        if (word[38]) count[s][word[35:32]]++;
      end
endfunction

// floor_lines[s] is the least the slice must hold
task automatic caps_check(string what, int part, int cap, int floor_lines [SLICES]);
  int count [SLICES][16];
  snapshot();
  mnt_owned_per_slice(count);
  for (int s = 0; s < SLICES; s++) begin
    if (count[s][part] > cap / 4 + 2)
      fail($sformatf("%s: slice %0d holds %0d lines of partition %0d, cap %0d per slice", what, s,
                     count[s][part], part, cap / 4));
    if (count[s][part] < floor_lines[s])
      fail($sformatf("%s: slice %0d holds %0d lines of partition %0d, at least %0d expected", what,
                     s, count[s][part], part, floor_lines[s]));
  end
  $display("%s: partition %0d holds %0d %0d %0d %0d lines per slice, cap %0d", what, part,
           count[0][part], count[1][part], count[2][part], count[3][part], cap / 4);
endtask

task automatic t_caps();
  int cap;
  la_t a[$];
  la_t b[$];
  bit [31:0] occ;
  start_block();
  cap = BANKS * ROWS * 2;   // half of every slice
  reg_wr(REG_PART_CAP + 12'(4 * 1), 32'(cap));
  for (int i = 0; i < 3 * BANKS * ROWS; i++) a.push_back(rand_la());
  for (int i = 0; i < 3 * BANKS * ROWS; i++) b.push_back(rand_la());

  // Alone, the capped partition stops at its cap with half the cache free.
  // Below the cap every fill finds an invalid way, so a slice holds every
  // line it was sent up to the cap.
  for (int k = 0; k < 3; k++) begin
    int sent [SLICES];
    int floor_lines [SLICES];
    for (int i = k * BANKS * ROWS; i < (k + 1) * BANKS * ROWS; i++)
      void'(wr(i % PORTS, 8'(i % 8), pa_of(a[i]), 1, 5, INCR, CACHE_WBACK, 1));
    wait_idle();
    foreach (sent[s]) sent[s] = 0;
    for (int i = 0; i < (k + 1) * BANKS * ROWS; i++) sent[slice_of(a[i])]++;
    foreach (sent[s]) floor_lines[s] = sent[s] < cap / 4 ? sent[s] : cap / 4;
    caps_check($sformatf("partition 1 alone, round %0d", k), 1, cap, floor_lines);
  end
  reg_rd(REG_PART_OCC + 12'(16 * 1), occ);
  if (int'(occ) > cap + 8) fail($sformatf("PART_OCC[1] reads %0d, cap %0d", occ, cap));

  // Both fill, and the other partition takes the rest of the cache. A cap
  // reserves nothing, so only the upper limit is checked.
  for (int k = 0; k < 3; k++) begin
    for (int i = k * BANKS * ROWS; i < (k + 1) * BANKS * ROWS; i++) begin
      void'(wr(i % PORTS, 8'(i % 8), pa_of(b[i]), 1, 5, INCR, CACHE_WBACK, 2));
      void'(wr((i + 1) % PORTS, 8'(i % 8), pa_of(a[i] + 1), 1, 5, INCR, CACHE_WBACK, 1));
    end
    wait_idle();
    caps_check($sformatf("partitions 1 and 2, round %0d", k), 1, cap, '{default: 0});
    residency_walk();
  end
  reg_rd(REG_PART_OCC + 12'(16 * 2), occ);
  if (int'(occ) < 4 * BANKS * ROWS - cap - 8)
    fail($sformatf("PART_OCC[2] reads %0d with partition 1 capped at %0d of %0d lines", occ, cap,
                   4 * BANKS * ROWS));
  finish_test("caps");
endtask

// CROSSBAR WEIGHTS
// Four ports each keep 32 single-line reads on resident lines of slice 0, port
// p in partition p + 1, so every partition stays backlogged on a port of its
// own. The specification puts a window of N grants within 2 w lines of
// N w / S. The window is measured at the ports by completed reads, which can
// differ from the grants of the window by the 32 reads a port holds open at
// each end.
localparam int WEIGHTS_EDGE_LINES = 2 * 32;

task automatic weights_phase(la_t hot[$], int w [PORTS], int per_port);
  int first [PORTS];
  int count [PORTS];
  longint unsigned t0;
  longint unsigned t1;
  int total;
  int sum;
  for (int p = 0; p < PORTS; p++) begin
    reg_wr(REG_PART_WEIGHT + 12'(4 * (p + 1)), 32'(w[p]));
    first[p] = next_serial;
    max_rd_out[p] = 32;
    for (int i = 0; i < per_port; i++)
      void'(rd(p, 8'(i % 8), pa_of(hot[$urandom_range(hot.size() - 1)]), 1, 5, INCR, CACHE_WBACK,
               4'(p + 1)));
  end

  // the window opens after the first reload and closes while every port is backlogged
  wait_cycles(400);
  t0 = cycle;
  while (ar_q[0].size() > 64 && ar_q[1].size() > 64 && ar_q[2].size() > 64 && ar_q[3].size() > 64)
    @(posedge clk);
  t1 = cycle;
  wait_idle();
  foreach (count[p]) count[p] = 0;
  foreach (txn[s])
    if (txn[s].done && txn[s].t_done > t0 && txn[s].t_done <= t1 && txn[s].port >= 0 &&
        txn[s].user >= 1 && txn[s].user <= 4 && s >= first[0])
      count[txn[s].user-1]++;
  total = 0;
  sum = 0;
  for (int p = 0; p < PORTS; p++) begin
    total += count[p];
    sum += (w[p] == 0 ? 1 : w[p]);
  end
  $display("weights %0d %0d %0d %0d: %0d %0d %0d %0d lines in %0d cycles", w[0], w[1], w[2], w[3],
           count[0], count[1], count[2], count[3], t1 - t0);
  if (total < 2000) fail($sformatf("weights: only %0d lines in the window", total));
  for (int p = 0; p < PORTS; p++) begin
    int wp;
    real want;
    real tol;
    wp = w[p] == 0 ? 1 : w[p];
    want = real'(total) * wp / sum;
    tol = 2.0 * wp + WEIGHTS_EDGE_LINES;
    if (count[p] > want + tol || count[p] < want - tol)
      fail($sformatf("weights: partition %0d with weight %0d got %0d of %0d lines, expected %0.1f within %0.0f",
                     p + 1, w[p], count[p], total, want, tol));
  end
endtask

task automatic t_weights();
  la_t hot[$];
  int w1 [PORTS] = '{1, 2, 3, 4};
  int w2 [PORTS] = '{0, 1, 2, 0};
  int w3 [PORTS] = '{5, 1, 2, 4};
  start_block();
  for (int i = 0; i < 128; i++) hot.push_back(rand_la(0));
  install_clean(hot);
  wait_idle();
  weights_phase(hot, w1, 6000);
  weights_phase(hot, w2, 6000);
  weights_phase(hot, w3, 6000);
  for (int p = 0; p < PORTS; p++) max_rd_out[p] = 64;
  finish_test("weights");
endtask

// EPOCH_DONE THROUGH THE INTERRUPT, MASKED, ENABLED AND CLEARED
task automatic t_irq_epoch();
  apb_strict = 1;
  start_block();
  rk_setup(2);
  mon_clear();
  rk_start({$urandom, $urandom, $urandom, $urandom});
  rk_finish();
  wait_cycles(4);
  irq_check_source("EPOCH_DONE", IRQ_EPOCH_DONE, 32'h1 << IRQ_EPOCH_DONE);

  // with the cause enabled, irq rises in the cycle after the transition flag falls
  reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_EPOCH_DONE);
  mon_clear();
  rk_start({$urandom, $urandom, $urandom, $urandom});
  rk_finish();
  wait_cycles(4);
  begin
    longint unsigned ended;
    longint unsigned rise;
    ended = trans_first(mon_base, 1);
    if (ended != 0) ended = trans_first(ended, 0);
    rise = irq_first(mon_base, 1);
    if (ended == 0 || rise == 0) fail("EPOCH_DONE enabled: no end of transition or no irq seen");
    else if (rise != ended + 1)
      fail($sformatf("EPOCH_DONE enabled: the transition ended in cycle %0d and irq rose in cycle %0d",
                     ended, rise));
  end
  reg_wr(REG_IRQ_STATUS, 32'h1 << IRQ_EPOCH_DONE);
  reg_wr(REG_IRQ_ENABLE, 32'h0);
  reg_wr(REG_CTRL, 32'h0);
  apb_strict = 0;
  finish_test("irq_epoch");
endtask

// DISPATCH
// FAILED CLEANS UNDER MISSES
// Each round cleans a range of 32 dirty lines, 8 of them in slice s, so that
// the 8 cleans of the slice are in flight together. Memory holds their B and
// then answers SLVERR, so each line must be marked dirty again where it
// stands, with its data. Misses to new lines of the full slice run meanwhile.
// A miss whose candidates hold a line under clean must not take it as its
// victim, and in the decoupled build a miss that draws the data entry of such
// a line must wait for its B. That line is then evicted right behind the B
// and written back a second time.
localparam int CLEAN_MISS_ROUNDS = 8;
localparam int CLEAN_MISS_HOLD = 600;    // cycles of misses with the B held
localparam int CLEAN_MISS_AFTER = 200;   // cycles of misses after the B
localparam int CLEAN_MISS_WINDOW = 60;   // eviction right behind the B

task automatic t_mnt_clean_miss();
  la_t fill[$];
  la_t none[$];
  int s;
  int misses;
  int met;
  int behind;
  int kept;
  start_block();
  dn_log_en = 1;
  s = 0;
  for (int i = 0; i < DATA_DEPTH + DATA_DEPTH / 16; i++) fill.push_back(rand_la(s));
  install_clean(fill);
  wait_idle(100 * fill.size() + 20000);
  misses = 0;
  met = 0;
  behind = 0;
  kept = 0;
  for (int round = 0; round < CLEAN_MISS_ROUNDS; round++) begin
    la_t base;
    la_t range_lines[$];
    where_t held[$];
    mnt_req_t r;
    int first;
    int dirty;
    int start;
    longint unsigned released;

    base = rand_la() & ~34'h1F;
    for (int i = 0; i < 32; i++) range_lines.push_back(base + la_t'(i));
    install_dirty(range_lines);
    wait_idle();
    mnt_snapshot();
    dirty = 0;
    foreach (range_lines[i]) begin
      if (!mnt_before.exists(range_lines[i]) || !mnt_before[range_lines[i]].dirty) continue;
      dirty++;
      dn_wr_err[range_lines[i]] = SLVERR;
      dn_wr_err_count[range_lines[i]] = 1;
      dn_b_hold[range_lines[i]] = 1;
      if (slice_of(range_lines[i]) == s) held.push_back(find_line(range_lines[i]));
    end

    // every clean in flight, then misses while memory holds their B
    first = dn_log.size();
    mnt_touch_from = next_serial;
    r = mnt_req(MNT_CLEAN, MNT_RANGE, 0, base, base + 31);
    mnt_start(r, none);
    start = int'(cycle);
    while (count_dn_writes(range_lines, first) < dirty && int'(cycle) - start < 2000)
      @(posedge clk);
    if (count_dn_writes(range_lines, first) < dirty)
      fail($sformatf("round %0d: %0d of %0d cleans sent", round,
                     count_dn_writes(range_lines, first), dirty));
    released = cycle + CLEAN_MISS_HOLD;
    while (cycle < released + CLEAN_MISS_AFTER) begin
      la_t la;
      if (cycle >= released && dn_b_hold.size() > 0) begin
        released = cycle;
        dn_b_hold.delete();
      end
      la = rand_la(s);
      if (dn_b_hold.size() > 0)
        foreach (held[k])
          if (idf_row(slot_key[cur_slot], tag_of(la), held[k].bank, ROWS) == held[k].row) begin
            met++;
            break;
          end
      void'(rd(1 + misses % 3, 8'(misses % 8), pa_of(la), 1));
      misses++;
      wait_cycles(2);
    end
    mnt_wait(r, 20000, 1);
    reg_wr(REG_IRQ_STATUS, IRQ_ALL);
    wait_idle();

    // a line of the range stays dirty where it stands, or it was written
    // back again after its B
    snapshot();
    foreach (range_lines[i]) begin
      la_t la;
      int w1;
      int w2;
      where_t w;
      la = range_lines[i];
      if (!mnt_before.exists(la) || !mnt_before[la].dirty) continue;
      w1 = find_dn_line(1, la, first);
      w2 = w1 < 0 ? -1 : find_dn_line(1, la, w1 + 1);
      w = find_line(la);
      if (w2 >= 0) begin
        if (dn_log[w2].t < released)
          fail($sformatf("round %0d: line %09x written again before the B of its clean", round, la));
        else if (slice_of(la) == s && dn_log[w2].t < released + CLEAN_MISS_WINDOW) behind++;
      end else if (!w.found || !w.dirty) begin
        fail($sformatf("round %0d: line %09x is %s after its failed clean", round, la,
                       w.found ? "clean" : "gone"));
      end else begin
        kept++;
      end
    end
    foreach (range_lines[i]) void'(rd(i % PORTS, 8'(i % 8), pa_of(range_lines[i]), 1));
    wait_idle();
  end
  $display("mnt_clean_miss: %0d misses, %0d with a line under clean among their candidates, %0d lines evicted within %0d cycles of the B of their clean, %0d kept dirty",
           misses, met, behind, CLEAN_MISS_WINDOW, kept);
  if (met < 8) fail($sformatf("only %0d misses had a line under clean among their candidates", met));
  if (BUILD == 1 && behind < 4)
    fail($sformatf("only %0d misses drew the data entry of a line under clean", behind));
  finish_test("mnt_clean_miss");
endtask

task automatic run_test_mnt(string name, output bit found);
  found = 1;
  case (name)
    "mnt_clean": t_mnt_scopes("mnt_clean", MNT_CLEAN);
    "mnt_inval": t_mnt_scopes("mnt_inval", MNT_INVAL);
    "mnt_clean_inv": t_mnt_scopes("mnt_clean_inv", MNT_CLEAN_INV);
    "mnt_rekey": t_mnt_rekey();
    "mnt_range": t_mnt_range();
    "mnt_inval_drop": t_mnt_inval_drop();
    "mnt_wb_err": t_mnt_wb_err();
    "mnt_busy": t_mnt_busy();
    "mnt_progress": t_mnt_progress();
    "caps": t_caps();
    "irq_epoch": t_irq_epoch();
    "mnt_clean_miss": t_mnt_clean_miss();
    default: found = 0;
  endcase
endtask

// The crossbar weights test has a group of its own, because its Verilator
// runs are long, and a model of the whole maintenance group ran the shared
// machine out of memory while it compiled.
task automatic run_test_weights(string name, output bit found);
  found = 1;
  case (name)
    "weights": t_weights();
    default: found = 0;
  endcase
endtask
