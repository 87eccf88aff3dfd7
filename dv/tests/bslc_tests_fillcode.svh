// FILL RESPONSE CODES
localparam bit [1:0] FILL_CODES[3] = '{OKAY, SLVERR, DECERR};

function automatic bit [1:0] fill_code_worse(bit [1:0] first, bit [1:0] second);
  if (first == DECERR || second == DECERR) return DECERR;
  if (first == SLVERR || second == SLVERR) return SLVERR;
  return OKAY;
endfunction

function automatic string fill_code_name(bit [1:0] code);
  case (code)
    OKAY: return "OKAY";
    SLVERR: return "SLVERR";
    DECERR: return "DECERR";
    default: return $sformatf("code %0d", code);
  endcase
endfunction

function automatic string fill_code_pair(bit [1:0] first, bit [1:0] second);
  return {fill_code_name(first), "/", fill_code_name(second)};
endfunction

// downstream reads of a line logged from start on, fills and others apart
function automatic void fill_code_reads(la_t la, int start, output int fills, output int refetches,
                                        output int others);
  fills = 0;
  refetches = 0;
  others = 0;
  for (int i = start; i < dn_log.size(); i++) begin
    if (dn_log[i].write || dn_log[i].addr[39:6] != la) continue;
    if (dn_log[i].id < MSHRS) fills++;
    else if (dn_log[i].id == MID_REFETCH) refetches++;
    else others++;
  end
endfunction

// both upstream beats of a one-line read against the expected code
function automatic void fill_code_beats(string what, int s, bit [1:0] code);
  if (rresp[s].size() != 2) begin
    fail($sformatf("%s: %0d R beats, expected 2", what, rresp[s].size()));
    return;
  end
  for (int k = 0; k < 2; k++)
    if (rresp[s][k] != code)
      fail($sformatf("%s: beat %0d RRESP %s, expected %s", what, k, fill_code_name(rresp[s][k]),
                     fill_code_name(code)));
endfunction

// FILL OF A READ MISS
// An allocating line that got an error is invalidated, so the next read
// fetches it again. A line that got OKAY stays and the next read hits. A
// non-allocating line is never installed and every read fetches it.
task automatic fill_code_miss(string name, int n, bit [1:0] first, bit [1:0] second,
                              bit [3:0] cache);
  la_t x;
  int s;
  int start;
  int fills;
  int refetches;
  int others;
  bit allocating;
  bit keep;
  bit [1:0] code;
  string what;
  allocating = cache[2];
  code = fill_code_worse(first, second);
  keep = allocating && code == OKAY;
  what = $sformatf("%s fill %s ARCACHE %0h", name, fill_code_pair(first, second), cache);

  x = rand_la();
  if (!allocating) no_alloc[x] = 1;
  snapshot();
  if (resident(x)) fail($sformatf("%s: line %09x resident before its first read", what, x));
  dn_rd_beat_err[x] = '{first, second};
  start = dn_log.size();
  s = rd(n % PORTS, 8'h50 + 8'(n), pa_of(x), 1, 5, INCR, cache);
  expect_resp(s, code);
  wait_idle();
  fill_code_beats(what, s, code);
  if (dn_rd_beat_err.exists(x)) fail($sformatf("%s: no downstream read took the codes", what));
  fill_code_reads(x, start, fills, refetches, others);
  if (fills != 1 || refetches != 0 || others != 0)
    fail($sformatf("%s: %0d fills, %0d refetches and %0d other reads of line %09x, expected one fill",
                   what, fills, refetches, others, x));
  snapshot();
  if (resident(x) != keep)
    fail($sformatf("%s: line %09x resident %0d after the fill, expected %0d", what, x, resident(x),
                   keep));

  // the next read, answered with OKAY
  start = dn_log.size();
  s = rd(n % PORTS, 8'h60 + 8'(n), pa_of(x), 1, 5, INCR, cache);
  expect_resp(s, OKAY);
  wait_idle();
  fill_code_beats({what, " next read"}, s, OKAY);
  fill_code_reads(x, start, fills, refetches, others);
  if (fills != (keep ? 0 : 1) || refetches != 0 || others != 0)
    fail($sformatf("%s next read: %0d fills, %0d refetches and %0d other reads of line %09x, expected %0d fills",
                   what, fills, refetches, others, x, keep ? 0 : 1));
  snapshot();
  if (resident(x) != allocating)
    fail($sformatf("%s: line %09x resident %0d after the next read, expected %0d", what, x,
                   resident(x), allocating));
endtask

// REFETCH OF A CLEAN LINE
// Two bits of word 1 of beat 0 are flipped, so a read finds the word
// uncorrectable and the line is refetched (ID 0x40) with the codes given.
// A refetch that got an error leaves the line clean and resident with its
// word, the read returns the refetch's code and two uncorrectable errors are
// counted, and the next read refetches again. After an OKAY refetch the read
// returns memory's data, one error is counted and the next read hits.
task automatic fill_code_refetch(string name, int n, bit [1:0] first, bit [1:0] second);
  la_t x;
  la_t one[$];
  where_t w;
  int s;
  int start;
  int fills;
  int refetches;
  int others;
  bit failed;
  bit [1:0] code;
  bit [287:0] mask;
  bit [31:0] irqs;
  ecc_log_t e;
  string what;
  code = fill_code_worse(first, second);
  failed = code != OKAY;
  mask = (288'(1) << 70) | (288'(1) << 101);
  what = $sformatf("%s refetch %s", name, fill_code_pair(first, second));

  x = rand_la();
  one.push_back(x);
  install_clean(one);
  wait_idle();
  locate(x, w);
  if (!w.found) return;
  clear_ecc_log();
  flip_bits(slice_of(x), 1, w.dent, mask);
  dn_rd_beat_err[x] = '{first, second};
  start = dn_log.size();
  s = rd(n % PORTS, 8'h70 + 8'(n), pa_of(x), 1);
  expect_resp(s, code);
  wait_idle();
  fill_code_beats(what, s, code);
  if (dn_rd_beat_err.exists(x)) fail($sformatf("%s: no downstream read took the codes", what));
  fill_code_reads(x, start, fills, refetches, others);
  if (fills != 0 || refetches != 1 || others != 0)
    fail($sformatf("%s: %0d fills, %0d refetches and %0d other reads of line %09x, expected one refetch",
                   what, fills, refetches, others, x));
  ecc_read(e);
  apb_rd(REG_IRQ_STATUS, irqs);
  ecc_expect_counts(what, e, 0, failed ? 2 : 1);
  if (irqs[IRQ_ECC_UNCORR] != failed)
    fail($sformatf("%s: IRQ_STATUS %08x, ECC_UNCORR expected %0d", what, irqs, failed));
  if (!failed && !irqs[IRQ_ECC_CORR])
    fail($sformatf("%s: IRQ_STATUS %08x lacks ECC_CORR", what, irqs));
  snapshot();
  w = find_line(x);
  if (!w.found || w.dirty)
    fail($sformatf("%s: line %09x found %0d dirty %0d after the refetch, expected clean and resident",
                   what, x, w.found, w.dirty));

  // the next read
  clear_ecc_log();
  start = dn_log.size();
  s = rd(n % PORTS, 8'h78 + 8'(n), pa_of(x), 1);
  expect_resp(s, OKAY);
  wait_idle();
  fill_code_beats({what, " next read"}, s, OKAY);
  fill_code_reads(x, start, fills, refetches, others);
  if (fills != 0 || refetches != (failed ? 1 : 0) || others != 0)
    fail($sformatf("%s next read: %0d fills, %0d refetches and %0d other reads of line %09x, expected %0d refetches",
                   what, fills, refetches, others, x, failed ? 1 : 0));
  ecc_read(e);
  ecc_expect_counts({what, " next read"}, e, 0, failed ? 1 : 0);
  clear_ecc_log();
endtask

// Every pair of codes on the fill of an allocating and of a non-allocating
// read, then on a refetch. The line takes the worse code of its two beats.
task automatic fill_code_run(string name);
  int n;
  bit [31:0] irqs;
  bit [31:0] loss;
  ecc_log_t e;
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  dn_log_en = 1;
  clear_ecc_log();

  // fills, of which nothing is logged
  n = 0;
  foreach (FILL_CODES[i])
    foreach (FILL_CODES[j]) begin
      fill_code_miss(name, n, FILL_CODES[i], FILL_CODES[j], CACHE_WBACK);
      fill_code_miss(name, n + 1, FILL_CODES[i], FILL_CODES[j], CACHE_WALLOC);
      n += 2;
    end
  err_read_log(e, loss, irqs);
  if (e.info[0] || e.corr != 0 || e.uncorr != 0 || loss != 0 || irqs != 0)
    fail($sformatf("%s: after the fills %s, LOSS %08x, IRQ_STATUS %08x, expected nothing logged",
                   name, ecc_str(e), loss, irqs));

  // refetches
  n = 0;
  foreach (FILL_CODES[i])
    foreach (FILL_CODES[j]) begin
      fill_code_refetch(name, n, FILL_CODES[i], FILL_CODES[j]);
      n++;
    end
  finish_test(name);
endtask

// DISPATCH
task automatic run_test_fillcode(string name, output bit found);
  found = 1;
  case (name)
    "err_fill_codes": fill_code_run(name);
    default: found = 0;
  endcase
endtask
