localparam int ACC_RO = 0;
localparam int ACC_RW = 1;
localparam int ACC_W1C = 2;
localparam int ACC_WC = 3;

typedef struct {
  bit [11:0] offset;
  string name;
  int access;
  bit [31:0] reset;
  bit [31:0] bits;            // bits that exist, every other bit is reserved
} reg_spec_t;

reg_spec_t reg_map [$];

function automatic void reg_add(bit [11:0] offset, string name, int access, bit [31:0] reset,
                                bit [31:0] bits);
  reg_spec_t r;
  r.offset = offset;
  r.name = name;
  r.access = access;
  r.reset = reset;
  r.bits = bits;
  reg_map.push_back(r);
endfunction

// BUILD and STATUS take the values of the first phase after reset release,
// before the first key
function automatic void reg_map_build();
  bit [31:0] build;
  build = {8'd32, 8'(WBTS), 8'(MSHRS), 4'($clog2(ROWS)), 3'd0, 1'(BUILD)};
  reg_map.delete();
  reg_add(REG_ID, "ID", ACC_RO, 32'h42534C43, 32'hFFFF_FFFF);
  reg_add(REG_BUILD, "BUILD", ACC_RO, build, 32'hFFFF_FFF1);
  reg_add(REG_CTRL, "CTRL", ACC_RW, 32'h0, 32'h1);
  reg_add(REG_STATUS, "STATUS", ACC_RO, 32'h10, 32'h1F);
  reg_add(REG_RELOC_PERIOD, "RELOC_PERIOD", ACC_RW, 32'd64, 32'hFFFF);
  reg_add(REG_RELOC_PTR, "RELOC_PTR", ACC_RO, 32'h0, 32'h7FF);
  reg_add(REG_EPOCH_COUNT, "EPOCH_COUNT", ACC_RO, 32'h0, 32'hFFFF_FFFF);
  reg_add(REG_LOSS, "LOSS", ACC_W1C, 32'h0, 32'hF);
  reg_add(REG_IRQ_STATUS, "IRQ_STATUS", ACC_W1C, 32'h0, IRQ_ALL);
  reg_add(REG_IRQ_ENABLE, "IRQ_ENABLE", ACC_RW, 32'h0, IRQ_ALL);
  reg_add(REG_MNT_CTRL, "MNT_CTRL", ACC_RW, 32'h0, 32'hF1E);
  reg_add(REG_MNT_STATUS, "MNT_STATUS", ACC_RO, 32'h0, 32'hFF);
  reg_add(12'h038, "MNT_LO_L", ACC_RW, 32'h0, 32'hFFFF_FFC0);
  reg_add(12'h03C, "MNT_LO_H", ACC_RW, 32'h0, 32'hFF);
  reg_add(12'h040, "MNT_HI_L", ACC_RW, 32'h0, 32'hFFFF_FFC0);
  reg_add(12'h044, "MNT_HI_H", ACC_RW, 32'h0, 32'hFF);
  reg_add(REG_ECC_CORR, "ECC_CORR", ACC_RO, 32'h0, 32'hFFFF_FFFF);
  reg_add(REG_ECC_UNCORR, "ECC_UNCORR", ACC_RO, 32'h0, 32'hFFFF_FFFF);
  reg_add(REG_ECC_INFO, "ECC_INFO", ACC_WC, 32'h0, 32'hFFFF);
  reg_add(REG_ECC_LOC, "ECC_LOC", ACC_RO, 32'h0, 32'h7FFF);
  reg_add(REG_ECC_ADDR_L, "ECC_ADDR_L", ACC_RO, 32'h0, 32'hFFFF_FFC0);
  reg_add(REG_ECC_ADDR_H, "ECC_ADDR_H", ACC_RO, 32'h0, 32'hFF);
  for (int p = 0; p < 16; p++) begin
    reg_add(REG_PART_WEIGHT + 12'(4 * p), $sformatf("PART_WEIGHT[%0d]", p), ACC_RW, 32'd1, 32'hFF);
    reg_add(REG_PART_CAP + 12'(4 * p), $sformatf("PART_CAP[%0d]", p), ACC_RW, 32'h10000,
            32'h1FFFF);
    reg_add(REG_PART_HIT + 12'(16 * p), $sformatf("PART_HIT[%0d]", p), ACC_RO, 32'h0,
            32'hFFFF_FFFF);
    reg_add(REG_PART_MISS + 12'(16 * p), $sformatf("PART_MISS[%0d]", p), ACC_RO, 32'h0,
            32'hFFFF_FFFF);
    reg_add(REG_PART_OCC + 12'(16 * p), $sformatf("PART_OCC[%0d]", p), ACC_RO, 32'h0, 32'h1FFFF);
  end
endfunction

function automatic int reg_find(bit [11:0] offset);
  foreach (reg_map[i]) if (reg_map[i].offset == offset) return i;
  return -1;
endfunction

// PORT MONITOR
// Every sample is the value of the cycle that ends at the clock edge, and
// mon_cycle numbers those cycles. An APB write takes effect at the edge that
// ends its access phase, and a hardware event at the edge that ends the cycle
// it happens in, so both are named by that cycle.
typedef struct {
  longint unsigned t;          // access phase
  bit write;
  bit [11:0] addr;
  bit [31:0] wdata;
  bit [3:0] strb;
} apb_access_t;

longint unsigned mon_cycle;
longint unsigned mon_base;
bit mon_irq [$];               // irq of cycles mon_base, mon_base + 1, ...
apb_access_t mon_apb [$];
longint unsigned mon_ar [PORTS][$];
longint unsigned mon_r [PORTS][$];   // first R beat of each burst
longint unsigned mon_dn_b [$];       // downstream B with an error code
bit [7:0] mon_dn_bid [$];
bit mon_r_open [PORTS];
bit apb_strict;
bit mon_rst_n;
longint unsigned mon_release;
bit mon_key_ready [$];         // key_ready of cycles mon_base, mon_base + 1, ...
bit mon_trans [$];             // transition flag of the key controller
int mon_ptr_min [$];           // lowest relocation pointer over the slices
longint unsigned mon_key_taken [$];
int pready_late;

always @(posedge clk) begin
  mon_cycle++;
  mon_irq.push_back(irq);
  mon_key_ready.push_back(key_ready);
  mon_trans.push_back(tap_trans);
  begin
    int lowest;
    lowest = int'(tap_ptr[0]);
    if (int'(tap_ptr[1]) < lowest) lowest = int'(tap_ptr[1]);
    if (int'(tap_ptr[2]) < lowest) lowest = int'(tap_ptr[2]);
    if (int'(tap_ptr[3]) < lowest) lowest = int'(tap_ptr[3]);
    mon_ptr_min.push_back(lowest);
  end
  if (key_valid && key_ready) mon_key_taken.push_back(mon_cycle);
  if (apb_psel && apb_penable && apb_pready) begin
    apb_access_t a;
    a.t = mon_cycle;
    a.write = apb_pwrite;
    a.addr = apb_paddr;
    a.wdata = apb_pwdata;
    a.strb = apb_pstrb;
    mon_apb.push_back(a);
  end
  for (int p = 0; p < PORTS; p++) begin
    if (s_axi_arvalid[p] && s_axi_arready[p]) mon_ar[p].push_back(mon_cycle);
    if (s_axi_rvalid[p] && s_axi_rready[p]) begin
      if (!mon_r_open[p]) mon_r[p].push_back(mon_cycle);
      mon_r_open[p] = !s_axi_rlast[p];
    end
  end
  for (int m = 0; m < SLICES; m++)
    if (m_axi_bvalid[m] && m_axi_bready[m] && m_axi_bresp[2*m+:2] != OKAY) begin
      mon_dn_b.push_back(mon_cycle);
      mon_dn_bid.push_back(m_axi_bid[8*m+:8]);
    end

  // APB rules of the port table, in the tests of this file
  if (apb_strict) begin
    if (!rst_n && !mon_rst_n && apb_pready) fail("PREADY high in reset");
    if (!rst_n && !mon_rst_n && apb_pslverr) fail("PSLVERR high in reset");
    if (apb_psel && apb_penable && !apb_pready && rst_n && mon_cycle > mon_release + 3)
      fail($sformatf("APB wait state in the access phase of %03x", apb_paddr));
    if (apb_psel && apb_penable && apb_pready && (apb_pwrite || apb_pslverr) && apb_prdata != 0)
      fail($sformatf("PRDATA %08x on a %s of %03x, must be zero", apb_prdata,
                     apb_pslverr ? "refused access" : "write", apb_paddr));
  end
  mon_rst_n = rst_n;
end

always @(posedge rst_n) mon_release = mon_cycle;

function automatic void mon_clear();
  mon_base = mon_cycle + 1;
  mon_irq.delete();
  mon_key_ready.delete();
  mon_trans.delete();
  mon_ptr_min.delete();
  mon_key_taken.delete();
  mon_apb.delete();
  mon_dn_b.delete();
  mon_dn_bid.delete();
  for (int p = 0; p < PORTS; p++) begin
    mon_ar[p].delete();
    mon_r[p].delete();
  end
endfunction

// irq in cycle t, -1 before the monitor was cleared
function automatic int irq_at(longint unsigned t);
  if (t < mon_base || t - mon_base >= mon_irq.size()) return -1;
  return int'(mon_irq[t-mon_base]);
endfunction

// first cycle at or after t with irq at the given level, 0 if none
function automatic longint unsigned irq_first(longint unsigned t, bit level);
  for (longint unsigned c = (t < mon_base ? mon_base : t); c - mon_base < mon_irq.size(); c++)
    if (mon_irq[c-mon_base] == level) return c;
  return 0;
endfunction

function automatic int key_ready_at(longint unsigned t);
  if (t < mon_base || t - mon_base >= mon_key_ready.size()) return -1;
  return int'(mon_key_ready[t-mon_base]);
endfunction

function automatic longint unsigned key_ready_first(longint unsigned t, bit level);
  for (longint unsigned c = (t < mon_base ? mon_base : t); c - mon_base < mon_key_ready.size(); c++)
    if (mon_key_ready[c-mon_base] == level) return c;
  return 0;
endfunction

function automatic longint unsigned trans_first(longint unsigned t, bit level);
  for (longint unsigned c = (t < mon_base ? mon_base : t); c - mon_base < mon_trans.size(); c++)
    if (mon_trans[c-mon_base] == level) return c;
  return 0;
endfunction

// last APB read of offset, 0 if none
function automatic longint unsigned apb_read_cycle(bit [11:0] addr);
  for (int i = mon_apb.size() - 1; i >= 0; i--)
    if (!mon_apb[i].write && mon_apb[i].addr == addr) return mon_apb[i].t;
  return 0;
endfunction

// last APB write to offset, 0 if none
function automatic longint unsigned apb_write_cycle(bit [11:0] addr);
  for (int i = mon_apb.size() - 1; i >= 0; i--)
    if (mon_apb[i].write && mon_apb[i].addr == addr) return mon_apb[i].t;
  return 0;
endfunction

// REGISTER ACCESS WITH THE PORT RULES
task automatic reg_rd(bit [11:0] addr, output bit [31:0] data, input bit want_err = 0);
  bit err;
  u_apb.read(addr, data, err);
  if (u_apb.last_waits != 0)
    fail($sformatf("APB read of %03x took %0d wait states", addr, u_apb.last_waits));
  if (err != want_err)
    fail($sformatf("APB read of %03x: PSLVERR %0d, expected %0d", addr, err, want_err));
  if (err && data != 0) fail($sformatf("refused read of %03x returned %08x", addr, data));
  // let the monitor log the access phase before the caller looks for it
  #1;
endtask

task automatic reg_wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                      bit want_err = 0);
  bit err;
  u_apb.write_strb(addr, data, strb, err);
  if (u_apb.last_waits != 0)
    fail($sformatf("APB write of %03x took %0d wait states", addr, u_apb.last_waits));
  if (err != want_err)
    fail($sformatf("APB write of %03x: PSLVERR %0d, expected %0d", addr, err, want_err));
  if (u_apb.last_prdata != 0)
    fail($sformatf("APB write of %03x returned PRDATA %08x", addr, u_apb.last_prdata));
  #1;
endtask

task automatic reg_expect(bit [11:0] addr, bit [31:0] want, string what, bit [31:0] mask = '1);
  bit [31:0] v;
  reg_rd(addr, v);
  if ((v & mask) != (want & mask))
    fail($sformatf("%s: %03x reads %08x, expected %08x under mask %08x", what, addr, v, want,
                   mask));
endtask

function automatic bit [31:0] strb_mask(bit [3:0] strb);
  bit [31:0] m;
  for (int b = 0; b < 4; b++) m[8*b+:8] = {8{strb[b]}};
  return m;
endfunction

// reset with the key held back, so that the registers can be read before
// initialization
task automatic reset_block(int key_delay);
  rst_n = 1'b0;
  keys_taken.delete();
  u_key.offer.delete();
  u_key.offer.push_back(test_key);
  u_key.delay_cycles = key_delay;
  wait_cycles(10);
  @(negedge clk);
  rst_n = 1'b1;

  // PREADY follows the reset synchronizer. Reset rises in the middle of
  // cycle 1, so the two cycles of the synchronizer end with cycle 2 or 3.
  for (int c = 1; c <= 4; c++) begin
    @(posedge clk);
    if (c <= 2 && apb_pready) fail($sformatf("PREADY high %0d cycles after reset release", c));
    if (c == 4 && !apb_pready) fail($sformatf("PREADY low %0d cycles after reset release", c));
  end
endtask

// every register against its reset value, STATUS as given
task automatic check_reset_values(string what, bit [31:0] status);
  foreach (reg_map[i]) begin
    bit [31:0] v;
    bit [31:0] want;
    want = reg_map[i].offset == REG_STATUS ? status : reg_map[i].reset;
    reg_rd(reg_map[i].offset, v);
    if (v != want)
      fail($sformatf("%s: %s reads %08x, reset value %08x", what, reg_map[i].name, v, want));
  end
endtask

// every RW register written with the pattern and read back under its bits
task automatic check_rw_all(bit [31:0] pattern);
  foreach (reg_map[i]) begin
    bit [31:0] v;
    bit [31:0] want;
    if (reg_map[i].access != ACC_RW) continue;
    // a start bit would start an operation
    want = pattern & reg_map[i].bits;
    reg_wr(reg_map[i].offset, reg_map[i].offset == REG_MNT_CTRL ? pattern & ~32'h1 : pattern);
    reg_rd(reg_map[i].offset, v);
    if (v != want)
      fail($sformatf("%s written %08x reads %08x, expected %08x", reg_map[i].name, pattern, v,
                     want));
  end
endtask

task automatic restore_rw_resets();
  foreach (reg_map[i])
    if (reg_map[i].access == ACC_RW) reg_wr(reg_map[i].offset, reg_map[i].reset);
endtask

// ARRAY ERRORS
// position of bit k (0 to 71) of code word w of a data beat
function automatic int data_pos(int word, int k);
  return k < 64 ? 64 * word + k : COL_CHECK_LSB + 8 * word + (k - 64);
endfunction

function automatic bit [287:0] data_mask(int word, int k0, int k1 = -1);
  bit [287:0] m;
  m = 288'(1) << data_pos(word, k0);
  if (k1 >= 0) m |= 288'(1) << data_pos(word, k1);
  return m;
endfunction

function automatic bit [287:0] tag_mask(int k0, int k1 = -1);
  bit [287:0] m;
  m = 288'(1) << k0;
  if (k1 >= 0) m |= 288'(1) << k1;
  return m;
endfunction

function automatic int entry_of(where_t w);
  return w.bank * ROWS + w.row;
endfunction

typedef struct {
  bit [31:0] corr;
  bit [31:0] uncorr;
  bit [31:0] info;
  bit [31:0] loc;
  bit [31:0] addr_l;
  bit [31:0] addr_h;
} ecc_log_t;

task automatic ecc_read(output ecc_log_t e);
  reg_rd(REG_ECC_CORR, e.corr);
  reg_rd(REG_ECC_UNCORR, e.uncorr);
  reg_rd(REG_ECC_INFO, e.info);
  reg_rd(REG_ECC_LOC, e.loc);
  reg_rd(REG_ECC_ADDR_L, e.addr_l);
  reg_rd(REG_ECC_ADDR_H, e.addr_h);
endtask

function automatic string ecc_str(ecc_log_t e);
  return $sformatf("CORR %0d UNCORR %0d INFO %08x LOC %08x ADDR %02x_%08x", e.corr, e.uncorr,
                   e.info, e.loc, e.addr_h, e.addr_l);
endfunction

// the captured error, fields as the ECC_INFO and ECC_LOC tables give them
task automatic ecc_expect_capture(string what, ecc_log_t e, bit uncorr, int array, int slice,
                                  bit [14:0] loc, bit line_known, la_t la, bit overflow);
  if (!e.info[0] || e.info[1] != uncorr || e.info[3:2] != 2'(array) || e.info[5:4] != 2'(slice) ||
      e.info[6] != line_known || e.info[7] != overflow)
    fail($sformatf("%s: %s, expected VALID, UNCORR %0d, ARRAY %0d, SLICE %0d, LINE_VALID %0d, OVERFLOW %0d",
                   what, ecc_str(e), uncorr, array, slice, line_known, overflow));
  if (e.info[31:16] != 0) fail($sformatf("%s: ECC_INFO reserved bits set, %08x", what, e.info));
  if (array == 0 && e.info[15]) fail($sformatf("%s: tag syndrome uses bit 15, %08x", what, e.info));
  if (e.loc != 32'(loc)) fail($sformatf("%s: ECC_LOC %08x, expected %04x", what, e.loc, loc));
  if (line_known && {e.addr_h, e.addr_l} != {24'h0, pa_of(la)})
    fail($sformatf("%s: ECC_ADDR %02x_%08x, expected %010x", what, e.addr_h, e.addr_l, pa_of(la)));
  if (!line_known && (e.addr_h != 0 || e.addr_l != 0))
    fail($sformatf("%s: ECC_ADDR %02x_%08x without LINE_VALID", what, e.addr_h, e.addr_l));
endtask

task automatic ecc_expect_counts(string what, ecc_log_t e, int corr, int uncorr);
  if (e.corr != 32'(corr) || e.uncorr != 32'(uncorr))
    fail($sformatf("%s: %s, expected ECC_CORR %0d and ECC_UNCORR %0d", what, ecc_str(e), corr,
                   uncorr));
endtask

function automatic bit [14:0] tag_loc(where_t w);
  return {5'(w.bank), 10'(w.row)};
endfunction

function automatic bit [14:0] data_loc(where_t w, int beat);
  return {1'(beat), 14'(w.dent)};
endfunction

task automatic ecc_clear_all();
  reg_wr(REG_ECC_INFO, 32'h0);
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
endtask

// a resident line of the given slice, dirty or clean
task automatic fresh_line(int slice, bit dirty, output la_t la, output where_t w,
                          input bit [3:0] user = 0);
  la = rand_la(slice);
  if (dirty) void'(wr(slice, 8'h20, pa_of(la), 1, 5, INCR, CACHE_WBACK, user));
  else void'(rd(slice, 8'h20, pa_of(la), 1, 5, INCR, CACHE_WBACK, user));
  wait_idle();
  locate(la, w);
endtask

// lines of one slice never overlap in their data entries, so the tests may
// flip words of different lines at once
task automatic flip_data(la_t la, where_t w, int beat, bit [287:0] mask);
  flip_bits(slice_of(la), 1 + beat, w.dent, mask);
endtask

task automatic flip_tag(la_t la, where_t w, bit [287:0] mask);
  flip_bits(slice_of(la), 0, entry_of(w), mask);
endtask

// COUNTERS AGAINST THE REFERENCE MODEL
// Every cacheable line request of a transaction accepted since the last reset
// release is counted once in its partition, and the first request for a line
// since reset cannot hit.
int model_reqs [16];
int model_lines [16];

function automatic void line_requests(int s, ref la_t lines[$]);
  la_t prev;
  lines.delete();
  for (int beat = 0; beat <= int'(txn[s].len); beat++) begin
    la_t la;
    la = la_t'(beat_addr(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, beat) >> 6);
    if (beat == 0 || la != prev) lines.push_back(la);
    prev = la;
  end
endfunction

// A line requested by one partition only gives that partition a miss. So does
// a line whose first request completed before any other request of the line
// was accepted, because that request reached the slice first.
function automatic void model_counts();
  bit [15:0] parts [la_t];
  int first [la_t];
  longint unsigned next_accept [la_t];
  foreach (model_reqs[p]) begin
    model_reqs[p] = 0;
    model_lines[p] = 0;
  end
  foreach (txn[s]) begin
    la_t lines[$];
    if (!txn[s].accepted || !txn[s].done || txn[s].t_addr <= release_cycle) continue;
    if (!cacheable(txn[s].cache)) continue;
    line_requests(s, lines);
    foreach (lines[i]) begin
      la_t la;
      la = lines[i];
      model_reqs[txn[s].user]++;
      if (!parts.exists(la)) parts[la] = 0;
      parts[la][txn[s].user] = 1'b1;
      if (!first.exists(la)) begin
        first[la] = s;
        next_accept[la] = 64'hFFFF_FFFF_FFFF_FFFF;
      end else if (first[la] != s) begin
        if (txn[s].t_addr < txn[first[la]].t_addr) begin
          if (txn[first[la]].t_addr < next_accept[la]) next_accept[la] = txn[first[la]].t_addr;
          first[la] = s;
        end else if (txn[s].t_addr < next_accept[la]) begin
          next_accept[la] = txn[s].t_addr;
        end
      end
    end
  end
  foreach (parts[la]) begin
    bit single;
    single = 0;
    for (int p = 0; p < 16; p++)
      if (parts[la] == 16'(1 << p)) begin
        model_lines[p]++;
        single = 1;
      end
    if (!single && txn[first[la]].t_done < next_accept[la]) model_lines[txn[first[la]].user]++;
  end
endfunction

// end of every top-level test, once the block is idle; occupancy is compared
// by the residency walk
task automatic check_counters();
  int lines_all;
  model_counts();
  for (int p = 0; p < 16; p++) begin
    bit [31:0] h;
    bit [31:0] m;
    apb_rd(REG_PART_HIT + 12'(16 * p), h);
    apb_rd(REG_PART_MISS + 12'(16 * p), m);
    if (h + m != 32'(model_reqs[p]))
      fail($sformatf("partition %0d counts %0d hits and %0d misses, the model has %0d line requests",
                     p, h, m, model_reqs[p]));
    if (m < 32'(model_lines[p]))
      fail($sformatf("partition %0d counts %0d misses, %0d lines must have missed in it first", p,
                     m, model_lines[p]));
  end
endtask

// TESTS

// REGISTER MAP, ACCESS TYPES AND THE APB RULES
task automatic t_regs_map();
  bit [31:0] v;
  bit [31:0] status_idle;
  ecc_log_t e;
  la_t x;
  where_t w;
  apb_strict = 1;
  reg_map_build();
  // the specification gives the skewed value, and DECOUPLED is bit 0
  if (ROWS == 1024 && MSHRS == 64 && WBTS == 64 &&
      reg_map[reg_find(REG_BUILD)].reset != (32'h204040A0 | 32'(dec_build)))
    fail($sformatf("the BUILD value of the full-size build is %08x, the specification gives %08x",
                   reg_map[reg_find(REG_BUILD)].reset, 32'h204040A0 | 32'(dec_build)));
  reset_block(600);

  // reset values before the first key, then after initialization
  check_reset_values("before the key", 32'h10);
  wait_init();
  check_reset_values("after initialization", 32'h01);

  // RW registers keep exactly their bits
  check_rw_all(32'hFFFF_FFFF);
  check_rw_all(32'hA5A5_5A5A);
  check_rw_all(32'h0);
  restore_rw_resets();

  // byte strobes
  reg_wr(REG_RELOC_PERIOD, 32'h0000_1234);
  reg_wr(REG_RELOC_PERIOD, 32'h0000_FF56, 4'b0001);
  reg_expect(REG_RELOC_PERIOD, 32'h1256, "strobe of byte 0");
  reg_wr(REG_RELOC_PERIOD, 32'h0000_AB00, 4'b0010);
  reg_expect(REG_RELOC_PERIOD, 32'hAB56, "strobe of byte 1");
  reg_wr(REG_RELOC_PERIOD, 32'hFFFF_0000, 4'b1100);
  reg_expect(REG_RELOC_PERIOD, 32'hAB56, "strobes of reserved bytes");
  reg_wr(REG_RELOC_PERIOD, 32'h0, 4'b0000);
  reg_expect(REG_RELOC_PERIOD, 32'hAB56, "write without strobes");
  reg_wr(REG_PART_CAP + 12'd8, 32'h0001_2345, 4'b0100);
  reg_expect(REG_PART_CAP + 12'd8, 32'h0001_0000, "PART_CAP[2] bit 16 by strobe 2");
  reg_wr(REG_PART_CAP + 12'd8, 32'h0000_2345, 4'b0011);
  reg_expect(REG_PART_CAP + 12'd8, 32'h0001_2345, "PART_CAP[2] low bytes by strobes 0 and 1");
  reg_wr(12'h038, 32'h1234_5678, 4'b1000);
  reg_expect(12'h038, 32'h1200_0000, "MNT_LO_L byte 3");
  restore_rw_resets();

  // some counts and an error in the log, so that refused writes have something to change
  fresh_line(1, 1, x, w, 4'd2);
  void'(rd(2, 1, pa_of(x), 1, 5, INCR, CACHE_WBACK, 4'd2));
  wait_idle();
  flip_data(x, w, 0, data_mask(1, 9));
  void'(rd(3, 1, pa_of(x), 1, 5, INCR, CACHE_WBACK, 4'd2));
  wait_idle();
  reg_wr(REG_RELOC_PERIOD, 32'h0000_0777);
  reg_wr(REG_IRQ_ENABLE, 32'h0000_0055);
  reg_wr(REG_PART_WEIGHT + 12'd20, 32'h0000_0009);
  reg_map[reg_find(REG_RELOC_PERIOD)].reset = 32'h777;
  reg_map[reg_find(REG_IRQ_ENABLE)].reset = 32'h55;
  reg_map[reg_find(REG_PART_WEIGHT + 12'd20)].reset = 32'h9;

  // writes to read-only registers are refused and change nothing
  begin
    bit [31:0] earlier [$];
    foreach (reg_map[i]) begin
      reg_rd(reg_map[i].offset, v);
      earlier.push_back(v);
    end
    foreach (reg_map[i]) begin
      if (reg_map[i].access != ACC_RO) continue;
      reg_wr(reg_map[i].offset, 32'hFFFF_FFFF, 4'hF, 1);
      reg_wr(reg_map[i].offset, 32'h0, 4'hF, 1);
      reg_wr(reg_map[i].offset, $urandom, 4'($urandom), 1);
    end
    foreach (reg_map[i]) begin
      reg_rd(reg_map[i].offset, v);
      if (v != earlier[i])
        fail($sformatf("%s changed from %08x to %08x by refused writes", reg_map[i].name,
                       earlier[i], v));
    end

    // unmapped offsets, every word of the port and the unaligned bytes of
    // the mapped ones
    for (int a = 0; a < 4096; a += 4) begin
      if (reg_find(12'(a)) >= 0) begin
        for (int k = 1; k < 4; k++) begin
          reg_rd(12'(a + k), v, 1);
          reg_wr(12'(a + k), 32'hFFFF_FFFF, 4'hF, 1);
        end
        continue;
      end
      reg_rd(12'(a), v, 1);
      reg_wr(12'(a), 32'hFFFF_FFFF, 4'hF, 1);
      reg_wr(12'(a), 32'h0, 4'hF, 1);
    end
    foreach (reg_map[i]) begin
      reg_rd(reg_map[i].offset, v);
      if (v != earlier[i])
        fail($sformatf("%s changed from %08x to %08x by accesses to unmapped offsets",
                       reg_map[i].name, earlier[i], v));
    end
  end

  // W1C: zeros and unstrobed ones leave the bits, ones clear them
  reg_rd(REG_IRQ_STATUS, v);
  if (v != (32'h1 << IRQ_ECC_CORR))
    fail($sformatf("IRQ_STATUS %08x after one corrected error, expected %08x", v,
                   32'h1 << IRQ_ECC_CORR));
  reg_wr(REG_IRQ_STATUS, 32'h0);
  reg_wr(REG_IRQ_STATUS, ~(32'h1 << IRQ_ECC_CORR));
  reg_wr(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ECC_CORR, "W1C with zeros or without strobe 0");
  reg_wr(REG_IRQ_STATUS, 32'h1 << IRQ_ECC_CORR, 4'b0001);
  reg_expect(REG_IRQ_STATUS, 32'h0, "W1C of ECC_CORR");

  // WC: any write clears the capture and both counts
  ecc_read(e);
  ecc_expect_counts("before the clear", e, 1, 0);
  ecc_expect_capture("before the clear", e, 0, 1, 1, data_loc(w, 0), 1, x, 0);
  reg_wr(REG_ECC_INFO, 32'h0000_0000);
  ecc_read(e);
  if (e.corr != 0 || e.uncorr != 0 || e.info != 0 || e.loc != 0 || e.addr_l != 0 || e.addr_h != 0)
    fail($sformatf("ECC log after a write of 0 to ECC_INFO: %s", ecc_str(e)));

  // refused maintenance starts
  reg_wr(REG_MNT_CTRL, 32'h0000_0001);
  reg_expect(REG_MNT_STATUS, 32'h4, "start with OP 0");
  reg_expect(REG_MNT_CTRL, 32'h0, "MNT_CTRL.START reads 0");
  reg_wr(REG_MNT_CTRL, 32'h0000_001B);
  reg_expect(REG_MNT_STATUS, 32'h4, "start with SCOPE 3");
  reg_expect(REG_MNT_CTRL, 32'h0, "MNT_CTRL.START after a refused start", 32'h1);
  reg_wr(REG_MNT_CTRL, 32'h0000_021A);
  reg_wr(REG_MNT_CTRL, 32'h0000_0F19);
  reg_expect(REG_MNT_CTRL, 32'h21A, "MNT_CTRL after a refused start");
  reg_wr(REG_MNT_CTRL, 32'h0);
  reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after refused starts");

  // every register takes its reset value in reset
  check_rw_all(32'h5A5A_A5A5);
  reg_wr(REG_CTRL, 32'h1);
  reg_map_build();
  model_reset();
  reset_block(600);
  check_reset_values("after a second reset", 32'h10);
  wait_init();
  status_idle = 32'h01;
  reg_expect(REG_STATUS, status_idle, "STATUS after initialization");
  apb_strict = 0;
  finish_test("regs_map");
endtask

// EVENTS THAT SET INTERRUPT CAUSES
// The write-out after a failed fill can leave a gap with nothing open, so
// the tests wait for the failing B of the line itself.
int dn_error_b [la_t];
la_t dn_b_line [SLICES][bit [7:0]];

always @(posedge clk)
  for (int m = 0; m < SLICES; m++)
    if (m_axi_bvalid[m] && m_axi_bready[m] && m_axi_bresp[2*m+:2] != OKAY)
      dn_error_b[dn_b_line[m][m_axi_bid[8*m+:8]]]++;

always @(posedge clk)
  for (int m = 0; m < SLICES; m++)
    if (m_axi_awvalid[m] && m_axi_awready[m])
      dn_b_line[m][m_axi_awid[8*m+:8]] = la_t'(m_axi_awaddr[40*m+6+:34]);

task automatic wait_dn_error(la_t la, int limit = 20000);
  int start;
  start = int'(cycle);
  while (!dn_error_b.exists(la)) begin
    @(posedge clk);
    if (int'(cycle) - start > limit) begin
      fail($sformatf("no failing downstream B for line %09x within %0d cycles", la, limit));
      break;
    end
  end
  dn_error_b.delete(la);
  wait_idle();
endtask

task automatic make_ecc_corr(int slice, output la_t x);
  where_t w;
  fresh_line(slice, 1, x, w);
  flip_data(x, w, 1, data_mask(2, 33));
  expect_resp(rd(slice, 8'h21, pa_of(x), 1), OKAY);
  wait_idle();
endtask

task automatic make_ecc_uncorr(int slice, output la_t x);
  where_t w;
  fresh_line(slice, 1, x, w);
  flip_data(x, w, 0, data_mask(3, 5, 40));
  expect_resp(rd(slice, 8'h22, pa_of(x), 1), SLVERR);
  wait_idle();
  // a full-line write takes the poison away again
  expect_resp(wr(slice, 8'h22, pa_of(x), 1), OKAY);
  wait_idle();
endtask

task automatic make_wb_err(int slice, output la_t v);
  v = rand_la(slice);
  void'(wr(slice, 8'h23, pa_of(v), 1));
  wait_idle();
  dn_wr_err[v] = SLVERR;
  dn_wr_err_count[v] = 1;
  evict(v);
  wait_idle();
  lost[v] = 1;
endtask

// partial write miss whose fill and write-out both fail
task automatic make_fill_loss(int slice, output la_t u);
  u = rand_la(slice);
  dn_rd_err[u] = SLVERR;
  dn_rd_err_count[u] = 1;
  dn_wr_err[u] = SLVERR;
  dn_wr_err_count[u] = 1;
  expect_resp(wr(slice, 8'h24, pa_of(u), 0, 5, INCR, CACHE_WBACK, 0, 1), OKAY);
  wait_dn_error(u);
  lost[u] = 1;
endtask

// INTERRUPT CHECKS
// The cause has been raised with IRQ_ENABLE at 0 since the last mon_clear.
// irq must have stayed low, and it must then follow IRQ_STATUS & IRQ_ENABLE
// one cycle behind the registers.
int irq_latency = 2;

task automatic irq_check_edge(string what, longint unsigned a, bit level_before, bit level_after);
  if (irq_at(a + irq_latency - 1) != int'(level_before) || irq_at(a + irq_latency) != int'(level_after) ||
      irq_at(a + irq_latency + 1) != int'(level_after))
    fail($sformatf("%s: irq %0d %0d %0d in the three cycles from %0d after the write in cycle %0d, expected %0d %0d %0d",
                   what, irq_at(a + irq_latency - 1), irq_at(a + irq_latency),
                   irq_at(a + irq_latency + 1), irq_latency - 1, a, level_before, level_after, level_after));
endtask

task automatic irq_check_source(string what, int bit_index, bit [31:0] status);
  bit [31:0] v;
  bit [31:0] own;
  longint unsigned a;
  own = 32'h1 << bit_index;
  if (irq_first(mon_base, 1) != 0)
    fail($sformatf("%s: irq rose in cycle %0d with IRQ_ENABLE 0", what, irq_first(mon_base, 1)));
  reg_rd(REG_IRQ_STATUS, v);
  if (v != status) fail($sformatf("%s: IRQ_STATUS %08x, expected %08x", what, v, status));

  // other enables leave irq low
  mon_clear();
  reg_wr(REG_IRQ_ENABLE, IRQ_ALL & ~status);
  wait_cycles(4);
  if (irq_first(mon_base, 1) != 0) fail($sformatf("%s: irq rose with the cause masked", what));

  // enable, disable, enable again
  mon_clear();
  reg_wr(REG_IRQ_ENABLE, own);
  a = apb_write_cycle(REG_IRQ_ENABLE);
  wait_cycles(4);
  irq_check_edge({what, ", enabled"}, a, 0, 1);
  mon_clear();
  reg_wr(REG_IRQ_ENABLE, 32'h0);
  a = apb_write_cycle(REG_IRQ_ENABLE);
  wait_cycles(4);
  irq_check_edge({what, ", disabled"}, a, 1, 0);
  reg_wr(REG_IRQ_ENABLE, own);
  wait_cycles(4);

  // clearing the other causes keeps irq high, clearing this one drops it
  mon_clear();
  reg_wr(REG_IRQ_STATUS, IRQ_ALL & ~own);
  wait_cycles(4);
  if (irq_first(mon_base, 0) != 0)
    fail($sformatf("%s: irq fell when other causes were cleared", what));
  reg_expect(REG_IRQ_STATUS, own, {what, ", other causes cleared"});
  mon_clear();
  reg_wr(REG_IRQ_STATUS, own);
  a = apb_write_cycle(REG_IRQ_STATUS);
  wait_cycles(4);
  irq_check_edge({what, ", cleared"}, a, 1, 0);
  reg_expect(REG_IRQ_STATUS, 32'h0, {what, ", cleared"});
endtask

// irq of an enabled downstream cause rises after the failing B and not before
task automatic irq_check_after_b(string what, bit [7:0] id);
  longint unsigned b;
  longint unsigned r;
  b = 0;
  foreach (mon_dn_b[i]) if (id == 8'hFF || mon_dn_bid[i] == id) b = mon_dn_b[i];
  r = irq_first(mon_base, 1);
  if (b == 0) fail($sformatf("%s: no failing downstream B seen", what));
  else if (r == 0) fail($sformatf("%s: irq did not rise", what));
  else if (r <= b || r > b + 16)
    fail($sformatf("%s: irq rose in cycle %0d, the failing B came in cycle %0d", what, r, b));
  else $display("%s: B in cycle %0d, irq high from cycle %0d", what, b, r);
endtask

// EVERY INTERRUPT CAUSE THROUGH THE PORTS
task automatic t_regs_irq();
  la_t x;
  la_t lines[$];
  bit [31:0] v;
  apb_strict = 1;
  start_block();
  dn_log_en = 1;

  // the first cycle in which irq follows a register write
  begin
    longint unsigned a;
    make_ecc_corr(0, x);
    mon_clear();
    reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_ECC_CORR);
    a = apb_write_cycle(REG_IRQ_ENABLE);
    wait_cycles(6);
    if (irq_first(a, 1) != a + 2)
      fail($sformatf("irq high from cycle %0d after IRQ_ENABLE was written in cycle %0d, expected %0d",
                     irq_first(a, 1), a, a + 2));
    reg_wr(REG_IRQ_ENABLE, 32'h0);
    reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  end

  // corrected error
  mon_clear();
  make_ecc_corr(0, x);
  irq_check_source("ECC_CORR", IRQ_ECC_CORR, 32'h1 << IRQ_ECC_CORR);
  mon_clear();
  make_ecc_corr(2, x);
  if (irq_first(mon_base, 1) == 0) fail("ECC_CORR enabled: irq did not rise");
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  reg_wr(REG_IRQ_ENABLE, 32'h0);
  ecc_clear_all();

  // uncorrectable error in a dirty line
  mon_clear();
  make_ecc_uncorr(2, x);
  irq_check_source("ECC_UNCORR", IRQ_ECC_UNCORR, 32'h1 << IRQ_ECC_UNCORR);
  mon_clear();
  make_ecc_uncorr(0, x);
  if (irq_first(mon_base, 1) == 0) fail("ECC_UNCORR enabled: irq did not rise");
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  reg_wr(REG_IRQ_ENABLE, 32'h0);
  ecc_clear_all();

  // SLVERR on the B of a dirty victim writeback
  mon_clear();
  make_wb_err(1, x);
  irq_check_source("WB_ERR", IRQ_WB_ERR, 32'h1 << IRQ_WB_ERR);
  mon_clear();
  make_wb_err(1, x);
  irq_check_after_b("WB_ERR enabled", 8'hFF);
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  reg_wr(REG_IRQ_ENABLE, 32'h0);

  // a failed write-out after a failed fill
  mon_clear();
  make_fill_loss(3, x);
  lines.push_back(x);
  irq_check_source("FILL_LOSS", IRQ_FILL_LOSS, 32'h1 << IRQ_FILL_LOSS);
  mon_clear();
  make_fill_loss(3, x);
  lines.push_back(x);
  irq_check_after_b("FILL_LOSS enabled", MID_ERROUT);
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  reg_wr(REG_IRQ_ENABLE, 32'h0);

  // the table of slice 3 fills up with the eighth line and overflows with the
  // ninth, which also raises the slice's lost-data flag
  while (lines.size() < 8) begin
    make_fill_loss(3, x);
    lines.push_back(x);
  end
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_FILL_LOSS, "eight lines in the poisoned-line table");
  reg_expect(REG_LOSS, 32'h0, "eight lines in the poisoned-line table");
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  mon_clear();
  make_fill_loss(3, x);
  irq_check_source("POISON_OVF", IRQ_POISON_OVF,
                   (32'h1 << IRQ_POISON_OVF) | (32'h1 << IRQ_FILL_LOSS) | (32'h1 << IRQ_ECC_UNCORR));
  reg_expect(REG_LOSS, 32'h8, "after the poisoned-line table overflowed");
  reg_wr(REG_LOSS, 32'h8);
  reg_expect(REG_LOSS, 32'h0, "LOSS cleared");
  reg_expect(REG_IRQ_STATUS, 32'h0, "LOSS cleared");
  reg_wr(REG_IRQ_ENABLE, 32'h0);
  foreach (lines[i]) expect_resp(rd(i % PORTS, 8'h25, pa_of(lines[i]), 1), SLVERR);
  expect_resp(rd(0, 8'h26, pa_of(x), 1), OKAY);
  wait_idle();

  // starts without an operation or with scope 3 are refused and MNT_DONE stays
  // clear; the maintenance tests raise it
  mon_clear();
  reg_wr(REG_IRQ_ENABLE, IRQ_ALL);
  for (int op = 0; op < 4; op++)
    for (int scope = 0; scope < 4; scope++) begin
      if (op != 0 && scope != 3) continue;
      reg_wr(REG_MNT_CTRL, 32'h1 | 32'(op << 1) | 32'(scope << 3));
      wait_cycles(20);
      reg_expect(REG_MNT_STATUS, 32'h4, $sformatf("start with OP %0d SCOPE %0d", op, scope));
      reg_expect(REG_STATUS, 32'h0, "no maintenance runs", 32'h8);
    end
  wait_cycles(100);
  reg_expect(REG_IRQ_STATUS, 32'h0, "after refused maintenance starts");
  if (irq_first(mon_base, 1) != 0) fail("irq rose after refused maintenance starts");
  reg_wr(REG_IRQ_ENABLE, 32'h0);
  apb_strict = 0;
  finish_test("regs_irq");
endtask

// HARDWARE SET IN THE CYCLE OF A SOFTWARE CLEAR
// A corrected error on a read hit of an idle slice is detected a fixed number
// of cycles after its AR handshake. The test moves an APB clear across that
// cycle. The detection cycle comes from irq, one irq latency before it rises,
// while the cause was clear, and otherwise from the first R beat at the
// distance measured in the first sweep.
task automatic race_read(la_t x, bit [11:0] addr, bit [31:0] data, int delay);
  mon_clear();
  expect_resp(rd(0, 8'h30, pa_of(x), 1), OKAY);
  while (mon_ar[0].size() == 0) @(posedge clk);
  wait_cycles(delay);
  reg_wr(addr, data);
  wait_idle();
endtask

function automatic int next_delay(int delay, int target, int offset);
  int d;
  d = delay + target - offset;
  return d < 0 ? 0 : d;
endfunction

task automatic t_regs_race();
  la_t x;
  where_t w;
  ecc_log_t e;
  int delay;
  int distance;
  int seen_wc [int];
  int seen_w1c [int];
  int targets [5] = '{-2, -1, 0, 1, 2};
  apb_strict = 1;
  start_block();
  fresh_line(0, 1, x, w);
  distance = 0;

  // ECC_INFO is WC: an error in the cycle of the clear is applied after it
  delay = 0;
  for (int n = 0; n < 15; n++) begin
    longint unsigned a;
    longint unsigned t;
    int offset;
    ecc_clear_all();
    reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_ECC_CORR);
    flip_data(x, w, 0, data_mask(0, 3 * n));
    race_read(x, REG_ECC_INFO, 32'h0, delay);
    a = apb_write_cycle(REG_ECC_INFO);
    t = irq_first(mon_base, 1) - irq_latency;
    if (irq_first(mon_base, 1) == 0 || mon_r[0].size() == 0) begin
      fail("clear race: no irq or no R beat after a corrected error");
      break;
    end
    if (n == 0) distance = int'(t) - int'(mon_r[0][0]);
    else if (int'(t) - int'(mon_r[0][0]) != distance)
      fail($sformatf("clear race: detection %0d cycles from the R beat, %0d before", int'(t) -
                     int'(mon_r[0][0]), distance));
    offset = int'(a) - int'(t);
    seen_wc[offset] = 1;
    ecc_read(e);
    if (offset <= 0) begin
      ecc_expect_counts($sformatf("clear %0d cycles from the error", offset), e, 1, 0);
      ecc_expect_capture($sformatf("clear %0d cycles from the error", offset), e, 0, 1, 0,
                         data_loc(w, 0), 1, x, 0);
    end else if (e.corr != 0 || e.info != 0)
      fail($sformatf("clear %0d cycles after the error: %s, expected a clear log", offset,
                     ecc_str(e)));
    delay = next_delay(delay, targets[n%5], offset);
  end
  if (!seen_wc.exists(0)) fail("clear race: the clear never met the error in one cycle");
  foreach (seen_wc[k]) $display("clear race: clear %0d cycles from the error", k);
  $display("clear race: R beat %0d cycles after detection", -distance);

  // IRQ_STATUS is W1C: a cause set in the cycle of its clear stays set
  delay = 0;
  for (int n = 0; n < 15; n++) begin
    longint unsigned a;
    longint unsigned t;
    int offset;
    bit [31:0] v;
    ecc_clear_all();
    reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_ECC_CORR);
    flip_data(x, w, 0, data_mask(1, 3 * n));
    expect_resp(rd(1, 8'h31, pa_of(x), 1), OKAY);
    wait_idle();
    flip_data(x, w, 0, data_mask(0, 3 * n + 1));
    race_read(x, REG_IRQ_STATUS, 32'h1 << IRQ_ECC_CORR, delay);
    if (mon_r[0].size() == 0) begin
      fail("set race: no R beat");
      break;
    end
    a = apb_write_cycle(REG_IRQ_STATUS);
    t = mon_r[0][0] + longint'(distance);
    offset = int'(a) - int'(t);
    seen_w1c[offset] = 1;
    for (longint unsigned c = a; c < a + 12; c++) begin
      int want;
      if (c < a + irq_latency) want = 1;
      else if (offset < 0) want = c >= t + irq_latency;
      else want = offset == 0;
      if (irq_at(c) != want) begin
        fail($sformatf("set race, clear %0d cycles from the error: irq %0d in cycle %0d (clear %0d, error %0d), expected %0d",
                       offset, irq_at(c), c, a, t, want));
        break;
      end
    end
    reg_rd(REG_IRQ_STATUS, v);
    if (v != (offset <= 0 ? 32'h1 << IRQ_ECC_CORR : 32'h0))
      fail($sformatf("set race, clear %0d cycles from the error: IRQ_STATUS %08x", offset, v));
    delay = next_delay(delay, targets[n%5], offset);
  end
  if (!seen_w1c.exists(0)) fail("set race: the clear never met the error in one cycle");
  foreach (seen_w1c[k]) $display("set race: clear %0d cycles from the error", k);
  reg_wr(REG_IRQ_ENABLE, 32'h0);
  apb_strict = 0;
  finish_test("regs_race");
endtask

// ECC LOG
// A read of a resident line with flipped bits, and the log it leaves
task automatic ecc_probe(la_t la, int port, bit [1:0] resp, output ecc_log_t e);
  expect_resp(rd(port, 8'h40, pa_of(la), 1), resp);
  wait_idle();
  ecc_read(e);
endtask

task automatic t_regs_ecc_log();
  la_t x;
  la_t y;
  la_t z;
  where_t wx;
  where_t wy;
  where_t wz;
  ecc_log_t e;
  ecc_log_t first;
  bit [7:0] syn [int];
  bit [6:0] tsyn [int];
  int data_bits [6] = '{0, 1, 17, 63, 64, 71};
  int tag_bits [7] = '{0, 5, 31, 33, 37, 39, 45};
  apb_strict = 1;
  start_block();

  // counts step once per error, the capture keeps the first
  ecc_clear_all();
  for (int n = 0; n < 3; n++) begin
    fresh_line(n + 1, 1, x, wx);
    flip_data(x, wx, 1, data_mask(n, 10 + n));
    ecc_probe(x, n, OKAY, e);
    ecc_expect_counts($sformatf("corrected error %0d", n + 1), e, n + 1, 0);
    if (n == 0) begin
      ecc_expect_capture("first corrected error", e, 0, 1, 1, data_loc(wx, 1), 1, x, 0);
      first = e;
    end else if (e.info != (first.info | 32'h80) || e.loc != first.loc ||
                 e.addr_l != first.addr_l || e.addr_h != first.addr_h)
      fail($sformatf("corrected error %0d: %s, the capture must stay %s with OVERFLOW", n + 1,
                     ecc_str(e), ecc_str(first)));
  end
  for (int n = 0; n < 2; n++) begin
    fresh_line(0, 1, x, wx);
    flip_data(x, wx, 0, data_mask(1, 2, 3));
    ecc_probe(x, 1, SLVERR, e);
    ecc_expect_counts($sformatf("uncorrectable error %0d", n + 1), e, 3, n + 1);
    if (e.info != (first.info | 32'h80) || e.loc != first.loc)
      fail($sformatf("uncorrectable error %0d: %s, the capture must stay %s with OVERFLOW",
                     n + 1, ecc_str(e), ecc_str(first)));
    expect_resp(wr(2, 8'h41, pa_of(x), 1), OKAY);
    wait_idle();
  end
  reg_wr(REG_ECC_INFO, 32'hFFFF_FFFF);
  ecc_read(e);
  if (e.corr != 0 || e.uncorr != 0 || e.info != 0 || e.loc != 0 || e.addr_l != 0 || e.addr_h != 0)
    fail($sformatf("ECC log after a write of ones to ECC_INFO: %s", ecc_str(e)));
  reg_expect(REG_IRQ_STATUS, (32'h1 << IRQ_ECC_CORR) | (32'h1 << IRQ_ECC_UNCORR),
             "the ECC_INFO write leaves IRQ_STATUS");
  ecc_clear_all();

  // data syndromes: one code for every word, distinct for every single bit
  fresh_line(1, 1, x, wx);
  fresh_line(2, 1, y, wy);
  foreach (data_bits[i]) begin
    int k;
    k = data_bits[i];
    ecc_clear_all();
    flip_data(x, wx, 0, data_mask(0, k));
    ecc_probe(x, 3, OKAY, e);
    ecc_expect_counts($sformatf("data bit %0d", k), e, 1, 0);
    ecc_expect_capture($sformatf("data bit %0d", k), e, 0, 1, 1, data_loc(wx, 0), 1, x, 0);
    syn[k] = e.info[15:8];
    if (syn[k] == 0) fail($sformatf("data bit %0d: syndrome 0", k));
    foreach (syn[j])
      if (j != k && syn[j] == syn[k])
        fail($sformatf("data bits %0d and %0d share syndrome %02x", j, k, syn[k]));
    ecc_clear_all();
    flip_data(y, wy, 1, data_mask(3, k));
    ecc_probe(y, 0, OKAY, e);
    ecc_expect_capture($sformatf("data bit %0d of word 3, beat 1", k), e, 0, 1, 2, data_loc(wy, 1),
                       1, y, 0);
    if (e.info[15:8] != syn[k])
      fail($sformatf("data bit %0d: syndrome %02x in word 3 of beat 1, %02x in word 0 of beat 0", k,
                     e.info[15:8], syn[k]));
  end

  // a double flip is detected with the sum of the two syndromes
  for (int i = 0; i < 6; i += 2) begin
    int k0;
    int k1;
    bit [7:0] sum;
    k0 = data_bits[i];
    k1 = data_bits[i+1];
    sum = syn[k0] ^ syn[k1];
    ecc_clear_all();
    flip_data(x, wx, 0, data_mask(2, k0, k1));
    ecc_probe(x, 1, SLVERR, e);
    ecc_expect_counts($sformatf("data bits %0d and %0d", k0, k1), e, 0, 1);
    ecc_expect_capture($sformatf("data bits %0d and %0d", k0, k1), e, 1, 1, 1, data_loc(wx, 0), 1,
                       x, 0);
    if (e.info[15:8] != sum)
      fail($sformatf("data bits %0d and %0d: syndrome %02x, the singles give %02x", k0, k1,
                     e.info[15:8], sum));
    foreach (syn[j])
      if (syn[j] == sum) fail($sformatf("double flip syndrome %02x equals that of bit %0d", sum, j));
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ECC_UNCORR, "uncorrectable data error, dirty line");
    expect_resp(wr(2, 8'h41, pa_of(x), 1), OKAY);
    wait_idle();
  end

  // several failing words in one line op count once and report the lowest word
  ecc_clear_all();
  flip_data(x, wx, 0, data_mask(2, 17));
  flip_data(x, wx, 1, data_mask(0, 0));
  ecc_probe(x, 2, OKAY, e);
  ecc_expect_counts("words 2 of beat 0 and 0 of beat 1", e, 1, 0);
  ecc_expect_capture("words 2 of beat 0 and 0 of beat 1", e, 0, 1, 1, data_loc(wx, 0), 1, x, 0);
  if (e.info[15:8] != syn[17])
    fail($sformatf("words 2 of beat 0 and 0 of beat 1: syndrome %02x, expected %02x of beat 0",
                   e.info[15:8], syn[17]));
  ecc_clear_all();
  flip_data(x, wx, 1, data_mask(3, 1));
  flip_data(x, wx, 1, data_mask(1, 63));
  ecc_probe(x, 2, OKAY, e);
  ecc_expect_counts("words 1 and 3 of beat 1", e, 1, 0);
  ecc_expect_capture("words 1 and 3 of beat 1", e, 0, 1, 1, data_loc(wx, 1), 1, x, 0);
  if (e.info[15:8] != syn[63])
    fail($sformatf("words 1 and 3 of beat 1: syndrome %02x, expected %02x of word 1", e.info[15:8],
                   syn[63]));

  // an uncorrectable word is reported before a correctable one; a clean
  // line is refetched and counted as uncorrectable
  fresh_line(1, 0, z, wz);
  ecc_clear_all();
  flip_data(z, wz, 0, data_mask(0, 0));
  flip_data(z, wz, 1, data_mask(1, 17, 63));
  ecc_probe(z, 0, OKAY, e);
  ecc_expect_counts("single and double flip in one clean line", e, 0, 1);
  if (!e.info[0] || !e.info[1] || e.info[3:2] != 1 || e.info[5:4] != 1 || !e.info[6] || e.info[7])
    fail($sformatf("single and double flip in one clean line: %s", ecc_str(e)));
  if (!(e.loc == 32'(data_loc(wz, 1)) && e.info[15:8] == (syn[17] ^ syn[63])) &&
      !(e.loc == 32'(data_loc(wz, 0)) && e.info[15:8] == syn[0]))
    fail($sformatf("single and double flip in one clean line: %s names neither word", ecc_str(e)));
  else
    $display("single and double flip in one clean line: the capture names word %0d of beat %0d",
             e.loc[14] ? 1 : 0, e.loc[14]);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ECC_CORR, "refetched clean line");

  // tag syndromes
  fresh_line(3, 1, x, wx);
  foreach (tag_bits[i]) begin
    int k;
    k = tag_bits[i];
    ecc_clear_all();
    flip_tag(x, wx, tag_mask(k));
    ecc_probe(x, 3, OKAY, e);
    ecc_expect_counts($sformatf("tag bit %0d", k), e, 1, 0);
    ecc_expect_capture($sformatf("tag bit %0d", k), e, 0, 0, 3, tag_loc(wx), 1, x, 0);
    tsyn[k] = e.info[14:8];
    if (tsyn[k] == 0) fail($sformatf("tag bit %0d: syndrome 0", k));
    foreach (tsyn[j])
      if (j != k && tsyn[j] == tsyn[k])
        fail($sformatf("tag bits %0d and %0d share syndrome %02x", j, k, tsyn[k]));
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ECC_CORR, $sformatf("tag bit %0d", k));
  end

  // an uncorrectable tag: the line address is not known and the entry is dropped
  fresh_line(3, 0, y, wy);
  ecc_clear_all();
  flip_tag(y, wy, tag_mask(0, 31));
  txn[rd(0, 8'h42, pa_of(y), 1)].exp_mode = EXP_ANY;
  wait_idle();
  ecc_read(e);
  ecc_expect_counts("tag bits 0 and 31", e, 0, 1);
  ecc_expect_capture("tag bits 0 and 31", e, 1, 0, 3, tag_loc(wy), 0, y, 0);
  if (e.info[14:8] != (tsyn[0] ^ tsyn[31]))
    fail($sformatf("tag bits 0 and 31: syndrome %02x, the singles give %02x", e.info[14:8],
                   tsyn[0] ^ tsyn[31]));
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ECC_UNCORR, "uncorrectable tag");
  reg_expect(REG_LOSS, 32'h8, "uncorrectable tag in slice 3");
  reg_wr(REG_LOSS, 32'h8);
  ecc_clear_all();
  expect_resp(rd(1, 8'h42, pa_of(y), 1), OKAY);
  wait_idle();

  // a later error in a lower slice does not take the capture
  ecc_clear_all();
  fresh_line(2, 1, x, wx);
  fresh_line(0, 1, y, wy);
  flip_data(x, wx, 0, data_mask(1, 1));
  flip_data(y, wy, 0, data_mask(1, 1));
  ecc_probe(x, 0, OKAY, e);
  ecc_probe(y, 0, OKAY, e);
  ecc_expect_counts("slice 2, then slice 0", e, 2, 0);
  ecc_expect_capture("slice 2, then slice 0", e, 0, 1, 2, data_loc(wx, 0), 1, x, 1);
  if (e.info[15:8] != syn[1]) fail("slice 2, then slice 0: the syndrome changed");
  apb_strict = 0;
  finish_test("regs_ecc_log");
endtask

// SAME-CYCLE ERRORS
// Reads with AR handshakes in one cycle on four idle ports reach four slices
// together. Their first R beats in one cycle are the closest sign at the
// ports that the errors were found in one cycle.
task automatic same_cycle_reads(la_t lines[4], bit [1:0] resp[4], output int first);
  longint unsigned r_first;
  mon_clear();
  for (int p = 0; p < PORTS; p++) expect_resp(rd(p, 8'h50, pa_of(lines[p]), 1), resp[p]);
  wait_idle();
  for (int p = 1; p < PORTS; p++)
    if (mon_ar[p][0] != mon_ar[0][0])
      fail($sformatf("AR of port %0d in cycle %0d, port 0 in cycle %0d", p, mon_ar[p][0],
                     mon_ar[0][0]));
  first = 0;
  r_first = mon_r[0][0];
  for (int p = 1; p < PORTS; p++)
    if (mon_r[p][0] < r_first) begin
      r_first = mon_r[p][0];
      first = p;
    end
  $display("same-cycle reads: AR in cycle %0d, first R beats in cycles %0d %0d %0d %0d",
           mon_ar[0][0], mon_r[0][0], mon_r[1][0], mon_r[2][0], mon_r[3][0]);
endtask

// cycle of the error that raised irq, from its AR handshake on the port
function automatic int detect_distance(int port);
  if (irq_first(mon_base, 1) == 0 || mon_ar[port].size() == 0) return -1;
  return int'(irq_first(mon_base, 1)) - irq_latency - int'(mon_ar[port][0]);
endfunction

// two lines of one slice whose lookups read no common entry under the current key
function automatic bit rows_apart(la_t x, la_t y);
  for (int b = 0; b < loop_banks; b++)
    if (idf_row(slot_key[0], tag_of(x), b, ROWS) == idf_row(slot_key[0], tag_of(y), b, ROWS))
      return 0;
  return 1;
endfunction

task automatic t_regs_ecc_same();
  la_t lines[4];
  where_t where[4];
  bit [1:0] resp[4];
  ecc_log_t e;
  int first;
  la_t a;
  la_t b;
  where_t wa;
  where_t wb;
  int data_distance;
  int tag_distance;
  int gap;
  int seen [int];
  int targets [5] = '{0, -1, 1, -2, 2};
  apb_strict = 1;
  start_block();

  // four slices, data errors of every kind in one cycle
  for (int s = 0; s < SLICES; s++) fresh_line(s, s != 2, lines[s], where[s]);
  ecc_clear_all();
  flip_data(lines[0], where[0], 0, data_mask(0, 7));
  flip_data(lines[1], where[1], 0, data_mask(0, 7, 8));
  flip_data(lines[2], where[2], 0, data_mask(0, 7, 8));
  flip_data(lines[3], where[3], 0, data_mask(0, 7));
  resp = '{OKAY, SLVERR, OKAY, OKAY};
  same_cycle_reads(lines, resp, first);
  if (mon_r[0][0] != mon_r[1][0] || mon_r[0][0] != mon_r[3][0])
    $display("same-cycle reads: the slices answered in different cycles");
  // the capture takes an uncorrectable error first, then the lower slice
  ecc_read(e);
  ecc_expect_counts("data errors in four slices", e, 2, 2);
  ecc_expect_capture("data errors in four slices", e, 1, 1, 1, data_loc(where[1], 0), 1,
                     lines[1], 1);
  reg_expect(REG_IRQ_STATUS, (32'h1 << IRQ_ECC_CORR) | (32'h1 << IRQ_ECC_UNCORR),
             "data errors in four slices");
  expect_resp(wr(1, 8'h51, pa_of(lines[1]), 1), OKAY);
  wait_idle();

  // four slices, corrected tag errors in one cycle
  for (int s = 0; s < SLICES; s++) fresh_line(s, 1, lines[s], where[s]);
  ecc_clear_all();
  for (int s = 0; s < SLICES; s++) flip_tag(lines[s], where[s], tag_mask(3 + s));
  resp = '{OKAY, OKAY, OKAY, OKAY};
  same_cycle_reads(lines, resp, first);
  ecc_read(e);
  ecc_expect_counts("tag errors in four slices", e, 4, 0);
  ecc_expect_capture("tag errors in four slices", e, 0, 0, first, tag_loc(where[first]), 1,
                     lines[first], 1);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ECC_CORR, "tag errors in four slices");

  // one slice, a tag error and a data error in one cycle: the distance from AR
  // to each detection is measured alone first. The two lines share no row, or
  // the lookup of a reads the flipped entry of b and replays.
  fresh_line(1, 1, a, wa);
  do fresh_line(1, 1, b, wb); while (!rows_apart(a, b));
  ecc_clear_all();
  reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_ECC_UNCORR);
  flip_data(a, wa, 0, data_mask(1, 20, 21));
  mon_clear();
  expect_resp(rd(0, 8'h52, pa_of(a), 1), SLVERR);
  wait_idle();
  data_distance = detect_distance(0);
  expect_resp(wr(0, 8'h52, pa_of(a), 1), OKAY);
  wait_idle();
  ecc_clear_all();
  reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_ECC_CORR);
  flip_tag(b, wb, tag_mask(12));
  mon_clear();
  expect_resp(rd(1, 8'h53, pa_of(b), 1), OKAY);
  wait_idle();
  tag_distance = detect_distance(1);
  $display("detection %0d cycles after AR in the data array, %0d in the tag array", data_distance,
           tag_distance);
  if (data_distance < 0 || tag_distance < 0) fail("no irq after a single data or tag error");
  gap = data_distance - tag_distance;
  for (int n = 0; n < 10 && data_distance >= 0 && tag_distance >= 0; n++) begin
    int data_cycle;
    int tag_cycle;
    int offset;
    string what;
    ecc_clear_all();
    reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_ECC_UNCORR);
    flip_data(a, wa, 0, data_mask(1, 20, 21));
    flip_tag(b, wb, tag_mask(12));
    mon_clear();
    expect_resp(rd(0, 8'h52, pa_of(a), 1), SLVERR);
    while (mon_ar[0].size() == 0) @(posedge clk);
    // the master model presents a queued AR in the cycle after it is queued
    if (gap > 1) wait_cycles(gap - 1);
    expect_resp(rd(1, 8'h53, pa_of(b), 1), OKAY);
    wait_idle();
    data_cycle = int'(mon_ar[0][0]) + data_distance;
    tag_cycle = int'(mon_ar[1][0]) + tag_distance;
    if (detect_distance(0) != data_distance)
      fail($sformatf("data error found %0d cycles after AR, %0d when alone", detect_distance(0),
                     data_distance));
    offset = tag_cycle - data_cycle;
    seen[offset] = 1;
    what = $sformatf("tag error %0d cycles after a data error in one slice", offset);
    ecc_read(e);
    ecc_expect_counts(what, e, 1, 1);
    if (offset < 0) ecc_expect_capture(what, e, 0, 0, 1, tag_loc(wb), 1, b, 1);
    else ecc_expect_capture(what, e, 1, 1, 1, data_loc(wa, 0), 1, a, 1);
    reg_expect(REG_IRQ_STATUS, (32'h1 << IRQ_ECC_CORR) | (32'h1 << IRQ_ECC_UNCORR), what);
    expect_resp(wr(0, 8'h52, pa_of(a), 1), OKAY);
    wait_idle();
    gap = gap + targets[(n+1)%5] - offset;
  end
  if (!seen.exists(0)) fail("the tag and data errors of one slice never met in one cycle");
  foreach (seen[k]) $display("tag and data errors of one slice %0d cycles apart", k);
  reg_wr(REG_IRQ_ENABLE, 32'h0);
  apb_strict = 0;
  finish_test("regs_ecc_same");
endtask

// LOST-DATA FLAGS
task automatic tag_loss(int slice, output la_t y);
  where_t w;
  fresh_line(slice, 0, y, w);
  flip_tag(y, w, tag_mask(1, 2));
  txn[rd(slice, 8'h60, pa_of(y), 1)].exp_mode = EXP_ANY;
  wait_idle();
endtask

task automatic t_regs_loss();
  la_t y;
  la_t hit_line;
  la_t la;
  where_t w;
  bit [31:0] v;
  apb_strict = 1;
  start_block();
  fresh_line(2, 1, hit_line, w);

  // an uncorrectable tag raises the flag of its slice and ECC_UNCORR
  ecc_clear_all();
  tag_loss(2, y);
  reg_expect(REG_LOSS, 32'h4, "uncorrectable tag in slice 2");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ECC_UNCORR, "uncorrectable tag in slice 2");

  // ECC_UNCORR is set when the flag rises, not while it stays high
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  wait_cycles(10);
  reg_expect(REG_IRQ_STATUS, 32'h0, "ECC_UNCORR cleared while LOSS stays set");

  // while the flag is set, read and partial-write misses of the slice fail and
  // install nothing; full-line writes and hits are served
  la = rand_la(2);
  expect_resp(rd(0, 8'h61, pa_of(la), 1), SLVERR);
  wait_idle();
  snapshot();
  if (resident(la)) fail("a read miss was installed while LOSS was set");
  la = rand_la(2);
  expect_resp(wr(1, 8'h61, pa_of(la), 0, 5, INCR, CACHE_WBACK, 0, 1), SLVERR);
  wait_idle();
  snapshot();
  if (resident(la)) fail("a partial write miss was installed while LOSS was set");
  la = rand_la(2);
  expect_resp(wr(2, 8'h61, pa_of(la), 1), OKAY);
  expect_resp(rd(3, 8'h61, pa_of(hit_line), 1), OKAY);
  expect_resp(wr(0, 8'h62, pa_of(hit_line), 0, 5, INCR, CACHE_WBACK, 0, 1), OKAY);
  expect_resp(rd(1, 8'h62, pa_of(rand_la(1)), 1), OKAY);
  wait_idle();
  snapshot();
  if (!resident(la)) fail("a full-line write miss was not installed while LOSS was set");
  expect_resp(rd(2, 8'h63, pa_of(la), 1), OKAY);
  wait_idle();

  // W1C: zeros, other bits and unstrobed ones leave the flag
  reg_wr(REG_LOSS, 32'h0);
  reg_wr(REG_LOSS, 32'hFFFF_FFFB);
  reg_wr(REG_LOSS, 32'hFFFF_FFFF, 4'b1110);
  reg_expect(REG_LOSS, 32'h4, "W1C of LOSS with bit 2 clear or unstrobed");
  reg_wr(REG_LOSS, 32'h4);
  reg_expect(REG_LOSS, 32'h0, "LOSS cleared");
  reg_expect(REG_IRQ_STATUS, 32'h0, "LOSS cleared");
  la = rand_la(2);
  expect_resp(rd(3, 8'h64, pa_of(la), 1), OKAY);
  wait_idle();
  snapshot();
  if (!resident(la)) fail("a read miss was not installed after LOSS was cleared");
  expect_resp(rd(0, 8'h64, pa_of(y), 1), OKAY);
  wait_idle();

  // two slices, cleared one at a time
  tag_loss(0, y);
  tag_loss(3, y);
  reg_expect(REG_LOSS, 32'h9, "uncorrectable tags in slices 0 and 3");
  reg_wr(REG_LOSS, 32'h1);
  reg_expect(REG_LOSS, 32'h8, "LOSS bit 0 cleared");
  expect_resp(rd(1, 8'h65, pa_of(rand_la(0)), 1), OKAY);
  expect_resp(rd(2, 8'h65, pa_of(rand_la(3)), 1), SLVERR);
  wait_idle();
  reg_wr(REG_LOSS, 32'h8);
  reg_expect(REG_LOSS, 32'h0, "LOSS bit 3 cleared");

  // reset clears the flags
  tag_loss(1, y);
  reg_expect(REG_LOSS, 32'h2, "uncorrectable tag in slice 1");
  model_reset();
  reset_block(20);
  wait_init();
  reg_expect(REG_LOSS, 32'h0, "LOSS after reset");
  reg_expect(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
  expect_resp(rd(0, 8'h66, pa_of(rand_la(1)), 1), OKAY);
  wait_idle();
  reg_rd(REG_STATUS, v);
  apb_strict = 0;
  finish_test("regs_loss");
endtask

// HIT AND MISS COUNTERS
// Requests run one group at a time on an almost empty cache, so the test
// knows which lines are resident and no line is evicted.
task automatic t_regs_counters();
  la_t l[$];
  la_t la;
  int s;
  la_t pool[$];
  apb_strict = 1;
  start_block();
  for (int i = 0; i < 8; i++) l.push_back(rand_la());

  // allocating read misses, then hits from another partition
  foreach (l[i]) void'(rd(i % PORTS, 8'h70, pa_of(l[i]), 1, 5, INCR, CACHE_WBACK, 1));
  wait_idle();
  foreach (l[i]) void'(rd(i % PORTS, 8'h71, pa_of(l[i]), 1, 5, INCR, CACHE_WBACK, 2));
  wait_idle();
  expect_counts("allocating read misses", 1, 0, 8);
  expect_counts("read hits", 2, 8, 0);

  // non-allocating read misses count every time and install nothing
  for (int i = 0; i < 4; i++) begin
    la = rand_la();
    no_alloc[la] = 1;
    void'(rd(i, 8'h72, pa_of(la), 1, 5, INCR, CACHE_WALLOC, 3));
    wait_idle();
    void'(rd(i, 8'h72, pa_of(la), 1, 5, INCR, CACHE_WALLOC, 3));
    wait_idle();
  end
  expect_counts("non-allocating read misses", 3, 0, 8);

  // pass-through is not counted
  for (int i = 0; i < 4; i++) begin
    la = pt_la();
    no_alloc[la] = 1;
    void'(rd(i, 8'h80, pa_of(la), 3, 5, INCR, CACHE_DEVICE, 4));
    void'(wr(i, 8'h80, pa_of(la), 1, 5, INCR, CACHE_NOALLOC, 4));
  end
  wait_idle();
  expect_counts("pass-through", 4, 0, 0);

  // an INCR burst counts each line, twice over
  la = rand_la() & ~34'h3;
  void'(rd(0, 8'h73, pa_of(la), 7, 5, INCR, CACHE_WBACK, 5));
  wait_idle();
  void'(rd(1, 8'h73, pa_of(la), 7, 5, INCR, CACHE_WBACK, 5));
  wait_idle();
  expect_counts("INCR bursts of four lines", 5, 4, 4);

  // a WRAP burst from the middle of a line requests its start line again at
  // the end, which waits for the first fill and hits
  la = rand_la() & ~34'h1;
  void'(rd(2, 8'h74, pa_of(la) + 32, 3, 5, WRAP, CACHE_WBACK, 6));
  wait_idle();
  expect_counts("WRAP burst over two lines from mid-line", 6, 1, 2);

  // a FIXED burst is one line request, and so is a narrow INCR burst in one line
  void'(rd(3, 8'h75, pa_of(rand_la()) + 8, 7, 2, FIXED, CACHE_WBACK, 7));
  void'(wr(0, 8'h75, pa_of(rand_la()) + 4, 7, 2, INCR, CACHE_WBACK, 7));
  wait_idle();
  expect_counts("FIXED and narrow INCR bursts", 7, 0, 2);

  // writes without strobes are looked up and counted as partial writes
  begin
    bit [31:0] zero;
    zero = 0;
    s = wr(1, 8'h76, pa_of(l[0]), 1, 5, INCR, CACHE_WBACK, 8, 0);
    wstrb[s] = '{zero, zero};
    la = rand_la();
    s = wr(2, 8'h76, pa_of(la), 1, 5, INCR, CACHE_WBACK, 8, 0);
    wstrb[s] = '{zero, zero};
    wait_idle();
  end
  expect_counts("writes without strobes", 8, 1, 1);

  // two reads of a new line in one cycle: one miss, and a hit after its fill
  la = rand_la();
  void'(rd(0, 8'h77, pa_of(la), 1, 5, INCR, CACHE_WBACK, 9));
  void'(rd(1, 8'h77, pa_of(la), 1, 5, INCR, CACHE_WBACK, 9));
  wait_idle();
  expect_counts("two reads of a new line", 9, 1, 1);

  // full-line write miss, partial write hit, write-around
  la = rand_la();
  void'(wr(2, 8'h78, pa_of(la), 1, 5, INCR, CACHE_WBACK, 10));
  wait_idle();
  void'(wr(3, 8'h78, pa_of(la) + 32, 0, 5, INCR, CACHE_WBACK, 10, 1));
  la = rand_la();
  no_alloc[la] = 1;
  void'(wr(0, 8'h78, pa_of(la), 1, 5, INCR, CACHE_RALLOC, 10));
  wait_idle();
  expect_counts("writes", 10, 1, 2);

  // a read refused by the poisoned-line table is a miss
  la = rand_la(1);
  dn_rd_err[la] = SLVERR;
  dn_rd_err_count[la] = 1;
  dn_wr_err[la] = SLVERR;
  dn_wr_err_count[la] = 1;
  expect_resp(wr(1, 8'h79, pa_of(la), 0, 5, INCR, CACHE_WBACK, 11, 1), OKAY);
  wait_dn_error(la);
  lost[la] = 1;
  expect_resp(rd(1, 8'h79, pa_of(la), 1, 5, INCR, CACHE_WBACK, 11), SLVERR);
  wait_idle();
  expect_counts("fill loss, then a refused read", 11, 0, 2);

  // concurrent random traffic of four partitions against the model's count
  for (int i = 0; i < 256; i++) pool.push_back(rand_la());
  set_backpressure(80);
  for (int n = 0; n < 600; n++) begin
    addr_t addr;
    int len;
    int size;
    bit [1:0] burst;
    rand_burst(pool[$urandom_range(pool.size() - 1)], addr, len, size, burst);
    if ($urandom_range(1))
      void'(rd($urandom_range(3), 8'($urandom_range(7)), addr, len, size, burst, CACHE_WBACK,
               4'($urandom_range(12, 15))));
    else
      void'(wr($urandom_range(3), 8'($urandom_range(7)), addr, len, size, burst, CACHE_WBACK,
               4'($urandom_range(12, 15)), $urandom_range(1)));
  end
  wait_idle();
  set_backpressure(100);
  check_counters();
  for (int p = 1; p < 12; p++) begin
    model_counts();
    if (p != 4 && model_reqs[p] == 0) fail($sformatf("the model counts no request of partition %0d", p));
  end
  apb_strict = 0;
  finish_test("regs_counters");
endtask

// EPOCH DONE
// Demand reads of every pool line until STATUS.TRANSITION falls; the pointer
// never moves back and stays within the rows.
task automatic run_transition(la_t pool[$], string what);
  bit [31:0] status;
  bit [31:0] ptr;
  bit [31:0] last_ptr;
  int rounds;
  last_ptr = 0;
  rounds = 0;
  reg_rd(REG_STATUS, status);
  while (status[2] && rounds < 40) begin
    foreach (pool[i]) void'(rd(i % PORTS, 8'h90, pa_of(pool[i]), 1));
    wait_idle();
    wait_cycles(200);
    // the pointers are sampled in the cycle before the read begins with its
    // setup phase, two cycles before the access phase
    reg_rd(REG_RELOC_PTR, ptr);
    begin
      longint unsigned a;
      a = apb_read_cycle(REG_RELOC_PTR);
      if (a > mon_base + 3 && mon_trans[a-2-mon_base] && int'(ptr) != mon_ptr_min[a-2-mon_base])
        fail($sformatf("%s: RELOC_PTR reads %0d in cycle %0d, the slices' lowest pointer was %0d %0d %0d %0d in cycles %0d to %0d",
                       what, ptr, a, mon_ptr_min[a-3-mon_base], mon_ptr_min[a-2-mon_base],
                       mon_ptr_min[a-1-mon_base], mon_ptr_min[a-mon_base], a - 3, a));
    end
    reg_rd(REG_STATUS, status);
    if (status[2] && (ptr < last_ptr || ptr > ROWS))
      fail($sformatf("%s: RELOC_PTR %0d after %0d", what, ptr, last_ptr));
    if (status[2]) last_ptr = ptr;
    rounds++;
  end
  if (status[2]) fail($sformatf("%s: the transition has not ended after %0d rounds", what, rounds));
  else $display("%s: ended after %0d rounds of %0d reads", what, rounds, pool.size());
endtask

task automatic t_regs_epoch();
  la_t pool[$];
  bit [127:0] second_key;
  bit [127:0] third_key;
  bit [31:0] v;
  longint unsigned a;
  longint unsigned t;
  int start;
  apb_strict = 1;
  start_block();
  reg_wr(REG_RELOC_PERIOD, 32'd1);
  for (int i = 0; i < 512; i++) pool.push_back(rand_la());
  install_dirty(pool);
  wait_idle();

  // key_ready follows CTRL.REKEY_EN one cycle behind the register
  mon_clear();
  reg_wr(REG_CTRL, 32'h1);
  a = apb_write_cycle(REG_CTRL);
  wait_cycles(4);
  if (key_ready_at(a + 1) != 0 || key_ready_at(a + 2) != 1)
    fail($sformatf("key_ready %0d %0d in the two cycles after CTRL was written in cycle %0d, expected 0 1",
                   key_ready_at(a + 1), key_ready_at(a + 2), a));
  reg_expect(REG_STATUS, 32'h11, "REKEY_EN set before the second key");
  reg_wr(REG_IRQ_ENABLE, 32'h1 << IRQ_EPOCH_DONE);

  // the second key starts a transition two cycles after its handshake
  second_key = {$urandom, $urandom, $urandom, $urandom};
  third_key = {$urandom, $urandom, $urandom, $urandom};
  mon_clear();
  u_key.delay_cycles = 3;
  u_key.offer.push_back(second_key);
  start = int'(cycle);
  while (keys_taken.size() < 2 && int'(cycle) - start < 1000) @(posedge clk);
  if (keys_taken.size() < 2) fail("the second key was not taken with REKEY_EN set");
  wait_cycles(4);
  if (mon_key_taken.size() != 0) begin
    t = mon_key_taken[0];
    for (longint unsigned c = t + 1; c <= t + 4; c++)
      if (key_ready_at(c) != 0)
        fail($sformatf("key_ready high in cycle %0d, %0d cycles after the key handshake", c, c - t));
  end
  reg_expect(REG_STATUS, 32'h05, "during the transition");
  if (mon_key_taken.size() != 0 && trans_first(mon_key_taken[0], 1) != mon_key_taken[0] + 2)
    fail($sformatf("the transition runs from cycle %0d, the key was taken in cycle %0d",
                   trans_first(mon_key_taken[0], 1), mon_key_taken[0]));
  u_key.offer.push_back(third_key);

  // clearing REKEY_EN does not stop the transition and refuses the next key
  reg_wr(REG_CTRL, 32'h0);
  run_transition(pool, "first transition");
  wait_cycles(50);
  if (keys_taken.size() > 2)
    fail($sformatf("%0d keys taken, the third during the transition or with REKEY_EN clear",
                   keys_taken.size()));
  reg_expect(REG_STATUS, 32'h03, "after the first transition");
  reg_expect(REG_EPOCH_COUNT, 32'd1, "after the first transition");
  reg_expect(REG_RELOC_PTR, 32'd0, "after the first transition");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_EPOCH_DONE, "after the first transition");
  if (!irq) fail("EPOCH_DONE enabled: irq low after the first transition");
  reg_wr(REG_IRQ_STATUS, 32'h1 << IRQ_EPOCH_DONE);

  // with REKEY_EN set, key_ready rises with irq one cycle after the end
  mon_clear();
  reg_wr(REG_CTRL, 32'h1);
  start = int'(cycle);
  while (keys_taken.size() < 3 && int'(cycle) - start < 1000) @(posedge clk);
  if (keys_taken.size() < 3) fail("the third key was not taken");
  run_transition(pool, "second transition");
  wait_cycles(10);
  if (mon_key_taken.size() != 1) fail("no single handshake of the third key");
  else begin
    longint unsigned rise;
    longint unsigned ended;
    rise = key_ready_first(mon_key_taken[0] + 1, 1);
    ended = trans_first(mon_key_taken[0] + 2, 0);
    if (rise == 0 || irq_first(mon_key_taken[0], 1) != rise || rise != ended + 1)
      fail($sformatf("after the second transition irq rose in cycle %0d and key_ready in cycle %0d, the transition ended in cycle %0d",
                     irq_first(mon_key_taken[0], 1), rise, ended));
  end
  reg_expect(REG_STATUS, 32'h11, "after the second transition");
  reg_expect(REG_EPOCH_COUNT, 32'd2, "after the second transition");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_EPOCH_DONE, "after the second transition");
  reg_wr(REG_CTRL, 32'h0);
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
  reg_wr(REG_IRQ_ENABLE, 32'h0);
  foreach (pool[i]) void'(rd(i % PORTS, 8'h91, pa_of(pool[i]), 1));
  apb_strict = 0;
  finish_test("regs_epoch");
endtask

// DISPATCH
task automatic run_test_regs(string name, output bit found);
  found = 1;
  case (name)
    "regs_map": t_regs_map();
    "regs_irq": t_regs_irq();
    "regs_race": t_regs_race();
    "regs_ecc_log": t_regs_ecc_log();
    "regs_ecc_same": t_regs_ecc_same();
    "regs_loss": t_regs_loss();
    "regs_counters": t_regs_counters();
    "regs_epoch": t_regs_epoch();
    default: found = 0;
  endcase
endtask
