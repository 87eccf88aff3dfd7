// STUCK CELLS AT MANY TAG LOCATIONS
// Bits of any number of tag words of one slice are held at a value in the RAM
// model at every falling edge, as in the single-word tests above. The word
// the block last wrote to each location is kept from the write port, and is
// put back when the fault is released.
//
// Every read of a stuck word at the RAM port is taken as one pass of an op
// that reports what it reads. The reads of one clock edge are one pass, and
// the rows read in every bank name its op, so that the repeats of an op for
// tag errors can be counted for the repeat limit. A pass with no reported
// error is taken as the commit of its op, which ends its count. The rules of
// the tag repair table are applied to each pass: one failing entry reported,
// the lowest bank among those that the pass invalidates first, and past the
// limit that entry invalidated and excluded for the rest of the op.
localparam int STK_TABLE = 4;            // entries of the tag repair table
localparam int STK_REPEATS = 4;          // repeat limit R
localparam int STK_MARGIN = 32;          // cycles from a reported error to LOSS, either way
localparam int STK_CLEAR_EVERY = 200;    // cycles between the test's reads of LOSS
localparam int STK_COL_BIT = 4;          // tag bit 4 (line address bit 10) for the column

int stk_slice = -1;
bit stk_exact = 1;                       // the rules give every loss, count and retirement
int stk_rows [TAG_BANKS][$];             // stuck rows of each bank
tag_word_t stk_mask [int];               // by location, bank * ROWS + row
tag_word_t stk_value [int];
tag_word_t stk_intended [int];
bit stk_fresh [int];                     // intended word not yet taken from the array
int stk_reads;
int stk_reads_off;
int stk_writes;
int stk_retired_writes;

typedef struct {
  int loc;
  tag_word_t word;
  int off;
} stk_read_t;
stk_read_t stk_pass [$];
int stk_vec_bank [$];                    // every tag read of the slice at the last edge
int stk_vec_row [$];
int stk_count [string];                  // repeats for tag errors, by op
bit stk_excl [string][int];              // locations excluded for an op
int stk_past_limit;                      // passes past the repeat limit
int stk_first_step;                      // first error reported since a test's mark
bit stk_first_step_uncorr;
int stk_max_repeats;

// repair table and the errors the rules report
int stk_state [STK_TABLE];
int stk_loc [STK_TABLE];
longint unsigned stk_retired [int];   // cycle of the retirement, by location
int stk_corr;
int stk_uncorr;
int stk_unrecorded;                      // errors at a location the table could not record
int stk_unrecorded_loc;
int stk_first_loc;
bit stk_first_uncorr;
tag_word_t stk_first_word;
bit stk_hit_lost [int];                  // locations invalidated in the test's step

// uncorrectable reports, each of which sets the lost-data flag
typedef struct {
  longint unsigned t;
  bit dirty;
  la_t la;
  bit seen;
  bit cleared;                           // between a read of LOSS and its clear
} stk_flag_t;
stk_flag_t stk_flags [$];
longint unsigned stk_clears [$];
la_t stk_probe [$];                      // lost lines not yet read under the flag
int stk_probe_reads;
int stk_open [$];                        // requests of the exact traffic not yet done
longint unsigned stk_last_read;
longint unsigned stk_seen_from [$];      // the flag read set, and read clear before that
longint unsigned stk_seen_at [$];
int stk_loss_fails;

event stk_restore_ev;
int stk_restore_slice = -1;

function automatic int stk_bank(int loc);
  return loc / ROWS;
endfunction

function automatic int stk_row(int loc);
  return loc % ROWS;
endfunction

// LOSS STAND-IN
// A dirty line whose tag entry is invalidated keeps only memory's copy. The
// model adds that copy as a write that starts and completes at the loss, so a
// read accepted after it may return memory's data and never the lost bytes.
//
// Where the losses are not known, the copy is added from a cycle since which
// the line may have been lost, as a write answered with an error, which hides
// no older value. Later writes still hide it.
function automatic void stk_stand_in(la_t la, bit maybe, longint unsigned from = 0);
  txn_t t;
  hent_t h;
  int serial;
  t = '{default: 0};
  t.port = -1;
  t.write = 1;
  t.t_issue = maybe ? from : cycle;
  t.t_first = maybe ? from : cycle;
  t.t_addr = maybe ? from : cycle;
  t.t_done = cycle;
  t.done = 1;
  t.resp = maybe ? SLVERR : OKAY;
  serial = next_serial++;
  txn[serial] = t;
  for (int k = 0; k < loop_line_bytes; k++) begin
    addr_t a;
    a = {la, k[5:0]};
    hist_touch(a);
    h.serial = serial;
    h.val = mem_line(la)[8*k+:8];
    h.t_start = maybe ? from : cycle;
    hist[a].push_back(h);
  end
endfunction

// the entry of location loc is invalidated as uncorrectable
function automatic void stk_invalidate(stk_read_t r);
  stk_flag_t f;
  f = '{default: 0};
  f.t = cycle;
  if (r.word[TE_VALID_BIT] && r.word[TE_DIRTY_BIT]) begin
    f.dirty = 1;
    f.la = la_of(stk_slice, r.word[31:0]);
    if (stk_exact) begin
      stk_stand_in(f.la, 0);
      stk_probe.push_back(f.la);
    end
  end
  stk_flags.push_back(f);
  stk_hit_lost[r.loc] = 1;
endfunction

function automatic int stk_entry_of(int loc);
  for (int e = 0; e < STK_TABLE; e++)
    if (stk_state[e] != ERR_FREE && stk_loc[e] == loc) return e;
  return -1;
endfunction

function automatic bit stk_repaired(int loc);
  int e;
  e = stk_entry_of(loc);
  return e >= 0 && stk_state[e] == ERR_REPAIRED;
endfunction

// REPAIR TABLE RULES
// One reported error of a pass, as the Tag repair table section gives it.
function automatic void stk_report(stk_read_t r);
  int e;
  bit uncorr;
  e = stk_entry_of(r.loc);
  uncorr = (e >= 0 && stk_state[e] == ERR_REPAIRED) || r.off > 1;
  if (stk_first_step < 0) begin
    stk_first_step = r.loc;
    stk_first_step_uncorr = uncorr;
  end
  if (stk_corr + stk_uncorr == 0) begin
    stk_first_loc = r.loc;
    stk_first_uncorr = uncorr;
    stk_first_word = r.word;
  end
  if (uncorr) begin
    stk_uncorr++;
    stk_invalidate(r);
  end else begin
    stk_corr++;
  end

  // a failed repair retires the location
  if (e >= 0 && stk_state[e] == ERR_REPAIRED) begin
    stk_state[e] = ERR_RETIRED;
    stk_retired[r.loc] = cycle;
    return;
  end

  // a free entry, else the lowest-numbered repaired one, else none
  e = -1;
  for (int i = STK_TABLE - 1; i >= 0; i--) if (stk_state[i] == ERR_FREE) e = i;
  if (e < 0)
    for (int i = STK_TABLE - 1; i >= 0; i--) if (stk_state[i] == ERR_REPAIRED) e = i;
  if (e < 0) begin
    stk_unrecorded++;
    stk_unrecorded_loc = r.loc;
    return;
  end
  stk_state[e] = ERR_REPAIRED;
  stk_loc[e] = r.loc;
endfunction

// Past the repeat limit the reported entry is invalidated whatever its
// syndrome. It is reported as uncorrectable, with the lost-data flag, if it
// is uncorrectable, at a repaired location, or a correctable entry whose
// corrected entry is valid and dirty. A correctable clean or invalid entry
// at a location not in the table loses nothing and is reported as
// correctable. A repaired location is retired, and no other is recorded.
function automatic void stk_report_past(stk_read_t r);
  int e;
  bit repaired;
  bit uncorr;
  e = stk_entry_of(r.loc);
  repaired = e >= 0 && stk_state[e] == ERR_REPAIRED;
  uncorr = r.off > 1 || repaired || (r.word[TE_VALID_BIT] && r.word[TE_DIRTY_BIT]);
  if (stk_corr + stk_uncorr == 0) begin
    stk_first_loc = r.loc;
    stk_first_uncorr = uncorr;
    stk_first_word = r.word;
  end
  if (stk_first_step < 0) begin
    stk_first_step = r.loc;
    stk_first_step_uncorr = uncorr;
  end
  stk_past_limit++;
  if (uncorr) begin
    stk_uncorr++;
    stk_invalidate(r);
  end else begin
    stk_corr++;
    stk_hit_lost[r.loc] = 1;
  end
  if (repaired) begin
    stk_state[e] = ERR_RETIRED;
    stk_retired[r.loc] = cycle;
  end else if (!stk_retired.exists(r.loc)) begin
    stk_unrecorded++;
    stk_unrecorded_loc = r.loc;
  end
endfunction

// the op of a pass, named by the rows it read in every bank
function automatic string stk_op_name();
  string name;
  int order [$];
  name = "";
  foreach (stk_vec_bank[i]) order.push_back(stk_vec_bank[i] * ROWS + stk_vec_row[i]);
  order.sort();
  foreach (order[i]) name = {name, $sformatf("%0d ", order[i])};
  return name;
endfunction

bit stk_trace;                           // +STK_TRACE prints every pass that meets a stuck word

function automatic void stk_apply(stk_read_t pass[$], string op);
  stk_read_t failing [$];
  stk_read_t pick [$];
  int repeats;
  if (stk_trace)
    foreach (pass[i])
      $display("[%0d] stuck word bank %0d row %0d read, %0d bits off, valid %0d dirty %0d, op %s(%0d repeats)",
               cycle, stk_bank(pass[i].loc), stk_row(pass[i].loc), pass[i].off,
               pass[i].word[TE_VALID_BIT], pass[i].word[TE_DIRTY_BIT], op,
               stk_count.exists(op) ? stk_count[op] : 0);
  foreach (pass[i]) begin
    int e;
    if (stk_retired.exists(pass[i].loc)) continue;
    if (stk_excl.exists(op) && stk_excl[op].exists(pass[i].loc)) continue;
    if (pass[i].off != 0) begin
      failing.push_back(pass[i]);
      continue;
    end
    e = stk_entry_of(pass[i].loc);
    if (e >= 0 && stk_state[e] == ERR_REPAIRED) stk_state[e] = ERR_FREE;
  end

  // a pass without an error ends the op
  if (failing.size() == 0) begin
    stk_count.delete(op);
    stk_excl.delete(op);
    return;
  end

  // One error is reported a pass: the lowest bank among the entries that the
  // pass invalidates (uncorrectable, at a repaired location, or any past the
  // limit), else the lowest bank among the correctable ones.
  repeats = stk_count.exists(op) ? stk_count[op] : 0;
  foreach (failing[i])
    if (repeats >= STK_REPEATS || failing[i].off > 1 || stk_repaired(failing[i].loc))
      pick.push_back(failing[i]);
  if (pick.size() == 0) pick = failing;
  pick.sort() with (item.loc);
  if (repeats >= STK_REPEATS) begin
    stk_report_past(pick[0]);
    stk_excl[op][pick[0].loc] = 1;
  end else begin
    stk_report(pick[0]);
  end
  if (stk_trace)
    $display("[%0d] stuck word bank %0d row %0d reported%s, ECC_CORR %0d ECC_UNCORR %0d", cycle,
             stk_bank(pick[0].loc), stk_row(pick[0].loc),
             repeats >= STK_REPEATS ? " past the repeat limit" : "", stk_corr, stk_uncorr);
  stk_count[op] = repeats + 1;
  if (repeats + 1 > stk_max_repeats) stk_max_repeats = repeats + 1;
endfunction

// RAM MODEL PORTS
`ifndef BSLC_TB_NETLIST
always @(negedge clk) begin
  if (stk_pass.size() != 0) begin
    stk_apply(stk_pass, stk_op_name());
    stk_pass.delete();
  end
  stk_vec_bank.delete();
  stk_vec_row.delete();
end

for (genvar es = 0; es < SLICES; es++) begin : g_stk
  for (genvar eb = 0; eb < TAG_BANKS; eb++) begin : g_bank
    always @(negedge clk) begin
      if (stk_slice == es)
        for (int i = 0; i < stk_rows[eb].size(); i++) begin
          int loc;
          tag_word_t word;
          loc = eb * ROWS + stk_rows[eb][i];
          word = tag_word_t'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.mem[stk_rows[eb][i]]);
          if (stk_fresh.exists(loc)) begin
            stk_intended[loc] = word;
            stk_fresh.delete(loc);
          end
          word = (word & ~stk_mask[loc]) | (stk_value[loc] & stk_mask[loc]);
          u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.mem[stk_rows[eb][i]] = word;
        end
    end

    always @(posedge clk) begin
      if (stk_slice == es) begin
        int loc;
        if (u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.re) begin
          loc = eb * ROWS + int'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.raddr);
          stk_vec_bank.push_back(eb);
          stk_vec_row.push_back(stk_row(loc));
          if (stk_mask.exists(loc) && !stk_fresh.exists(loc)) begin
            stk_read_t r;
            r.loc = loc;
            r.word = stk_intended[loc];
            r.off = $countones((r.word ^ stk_value[loc]) & stk_mask[loc]);
            stk_reads++;
            if (r.off != 0) stk_reads_off++;
            stk_pass.push_back(r);
          end
        end
        if (u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.we) begin
          loc = eb * ROWS + int'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.waddr);
          if (stk_mask.exists(loc) && !stk_fresh.exists(loc)) begin
            stk_intended[loc] = tag_word_t'(u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.wdata);
            stk_writes++;
            // the invalidation that retires the location may still be written
            if (stk_retired.exists(loc) &&
                (stk_intended[loc][TE_VALID_BIT] || cycle > stk_retired[loc] + STK_MARGIN))
              stk_retired_writes++;
          end
        end
      end
    end

    always @(stk_restore_ev) begin
      if (stk_restore_slice == es)
        for (int i = 0; i < stk_rows[eb].size(); i++)
          u_dut.g_slice[es].u_slice.u_sctl.g_bank[eb].u_tag_ram.mem[stk_rows[eb][i]] =
              stk_intended[eb * ROWS + stk_rows[eb][i]];
    end
  end
end
`endif

// a test that ends early, such as at the progress watchdog, still shows the table
final
  if (stk_reads != 0)
    $display("stuck words: %0d reads, %0d with a bit off, %0d and %0d errors from the rules, %0d locations retired, %0d errors not recorded (last at bank %0d row %0d), %0d passes past the repeat limit, at most %0d repeats of one op, %0d reports set the lost-data flag",
             stk_reads, stk_reads_off, stk_corr, stk_uncorr, stk_retired.size(), stk_unrecorded,
             stk_unrecorded == 0 ? -1 : stk_bank(stk_unrecorded_loc),
             stk_unrecorded == 0 ? -1 : stk_row(stk_unrecorded_loc), stk_past_limit,
             stk_max_repeats, stk_flags.size());

// Retired locations of the tag repair table of the slice, from its
// test-visible state. Where the rules give every retirement, the model must
// agree with it.
function automatic void stk_table_retired(ref int retired [$]);
  bit model [int];
  bit held [int];
  bit same;
  retired.delete();
`ifndef BSLC_TB_NETLIST
  for (int e = 0; e < STK_TABLE; e++)
    if (u_dut.g_slice[ERR_SLICE].u_slice.u_sctl.u_decide.u_repair.rep_state_q[2*e+:2] == 2'd2)
      held[int'(u_dut.g_slice[ERR_SLICE].u_slice.u_sctl.u_decide.u_repair.rep_bank_q[5*e+:5]) * ROWS +
            int'(u_dut.g_slice[ERR_SLICE].u_slice.u_sctl.u_decide.u_repair.rep_row_q[ROW_W*e+:ROW_W])] = 1;
`endif
  foreach (stk_retired[loc]) model[loc] = 1;
  same = model.size() == held.size();
  foreach (model[loc]) if (!held.exists(loc)) same = 0;
  if (stk_exact && !same) begin
    string m;
    string t;
    m = "";
    t = "";
    foreach (model[loc]) m = {m, $sformatf(" %0d/%0d", stk_bank(loc), stk_row(loc))};
    foreach (held[loc]) t = {t, $sformatf(" %0d/%0d", stk_bank(loc), stk_row(loc))};
    fail($sformatf("retired locations (bank/row) of the repair table:%s, the rules give:%s", t, m));
  end
  if (!stk_exact) model = held;
  foreach (held[loc]) model[loc] = 1;
  foreach (model[loc]) retired.push_back(loc);
endfunction

// FAULT CONTROL
task automatic stk_clear();
  stk_trace = $test$plusargs("STK_TRACE");
  for (int b = 0; b < TAG_BANKS; b++) stk_rows[b].delete();
  stk_mask.delete();
  stk_value.delete();
  stk_intended.delete();
  stk_fresh.delete();
  stk_pass.delete();
  stk_vec_bank.delete();
  stk_vec_row.delete();
  stk_count.delete();
  stk_excl.delete();
  stk_past_limit = 0;
  stk_max_repeats = 0;
  stk_retired.delete();
  stk_hit_lost.delete();
  stk_flags.delete();
  stk_clears.delete();
  foreach (stk_state[e]) begin
    stk_state[e] = ERR_FREE;
    stk_loc[e] = -1;
  end
  stk_reads = 0;
  stk_reads_off = 0;
  stk_writes = 0;
  stk_retired_writes = 0;
  stk_corr = 0;
  stk_uncorr = 0;
  stk_unrecorded = 0;
  stk_first_loc = -1;
  stk_loss_fails = 0;
  stk_last_read = cycle;
  stk_seen_from.delete();
  stk_seen_at.delete();
  stk_probe.delete();
  stk_open.delete();
  stk_probe_reads = 0;
endtask

// add one stuck location; the fault takes effect at the next stk_on
function automatic void stk_add(int bank, int row, tag_word_t mask, tag_word_t value);
  int loc;
  loc = bank * ROWS + row;
  if (!stk_mask.exists(loc)) stk_rows[bank].push_back(row);
  stk_mask[loc] = mask;
  stk_value[loc] = value & mask;
  stk_fresh[loc] = 1;
endfunction

task automatic stk_on(int slice);
  @(negedge clk);
`ifdef BSLC_TB_NETLIST
  fail("the array backdoor is left out on the netlist");
`endif
  #1;
  stk_slice = slice;
  @(posedge clk);
endtask

// Release the cells and put back the words the block last wrote. A retired
// location reads as an invalid entry and is never written again, so it is
// given an invalid word that the block wrote elsewhere, for the walk.
task automatic stk_off();
  int s;
  int retired [$];
  s = stk_slice;
  @(negedge clk);
  #1;
  if (stk_pass.size() != 0) begin
    stk_apply(stk_pass, stk_op_name());
    stk_pass.delete();
  end
  stk_restore_slice = stk_slice;
  stk_slice = -1;
  ->stk_restore_ev;
  #1;
  stk_restore_slice = -1;
  stk_table_retired(retired);
  if (retired.size() == 0) return;
  snapshot();
  foreach (retired[i]) write_tag(s, stk_bank(retired[i]), stk_row(retired[i]), rk_invalid_word());
endtask

// LOST-DATA FLAG
// The test reads LOSS now and then and clears what it saw. Every report that
// sets the flag must be seen at the next read, unless it came between a read
// and the clear that followed it, which may hide it.
function automatic void stk_loss_read(bit set);
  bit any;
  if (set) begin
    stk_seen_from.push_back(stk_last_read);
    stk_seen_at.push_back(cycle);
  end
  if (!stk_exact) begin
    // any line of the slice that the traffic reached may have been lost
    if (set) begin
      bit lines [la_t];
      foreach (hist[a]) if (slice_of(a[39:6]) == stk_slice) lines[a[39:6]] = 1;
      foreach (lines[la]) stk_stand_in(la, 1, stk_last_read);
    end
    stk_last_read = cycle;
    return;
  end
  any = 0;
  foreach (stk_flags[i]) begin
    if (stk_flags[i].seen || stk_flags[i].cleared) continue;
    if (stk_flags[i].t + STK_MARGIN < cycle) any = 1;
    if (set && stk_flags[i].t < cycle) stk_flags[i].seen = 1;
    else if (!set && stk_flags[i].t + STK_MARGIN < cycle) begin
      stk_loss_fails++;
      if (stk_loss_fails > 10) errors++;
      else fail($sformatf("LOSS of slice %0d reads 0 at cycle %0d after an uncorrectable tag error at cycle %0d%s",
                     stk_slice, cycle, stk_flags[i].t,
                     stk_flags[i].dirty ? $sformatf(" that lost dirty line %09x", stk_flags[i].la) : ""));
      stk_flags[i].seen = 1;
    end
  end
  if (set && !any) begin
    bit recent;
    recent = 0;
    foreach (stk_flags[i]) if (stk_flags[i].t + STK_MARGIN >= stk_last_read) recent = 1;
    if (!recent) begin
      stk_loss_fails++;
      fail($sformatf("LOSS of slice %0d set at cycle %0d with no uncorrectable tag error since cycle %0d",
                     stk_slice, cycle, stk_last_read));
    end
  end
  stk_last_read = cycle;
endfunction

function automatic void stk_loss_cleared(longint unsigned t_read);
  foreach (stk_flags[i])
    if (!stk_flags[i].seen && stk_flags[i].t + STK_MARGIN >= t_read) stk_flags[i].cleared = 1;
  stk_clears.push_back(cycle);
endfunction

// first clear after cycle t, or the end of time
function automatic longint unsigned stk_clear_after(longint unsigned t);
  foreach (stk_clears[i]) if (stk_clears[i] > t) return stk_clears[i];
  return 64'hFFFF_FFFF_FFFF_FFFF;
endfunction

// the flag may have been set at some cycle from a to d
function automatic bit stk_flag_maybe(longint unsigned a, longint unsigned d);
  foreach (stk_seen_at[i]) begin
    longint unsigned c;
    c = stk_clear_after(stk_seen_at[i]);
    if (stk_seen_from[i] <= d + STK_MARGIN && (c == 64'hFFFF_FFFF_FFFF_FFFF || c + STK_MARGIN >= a))
      return 1;
  end
  if (!stk_exact) return 0;
  foreach (stk_flags[i]) begin
    longint unsigned c;
    if (stk_flags[i].t > d + STK_MARGIN) continue;
    c = stk_clear_after(stk_flags[i].t + STK_MARGIN);
    if (c == 64'hFFFF_FFFF_FFFF_FFFF || c + STK_MARGIN >= a) return 1;
  end
  return 0;
endfunction

// bytes of each line that a write sets
function automatic void stk_write_masks(int s, ref bit [63:0] masks [la_t]);
  masks.delete();
  for (int beat = 0; beat <= int'(txn[s].len); beat++) begin
    bit [31:0] lanes;
    addr_t base;
    lanes = beat_lanes(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, beat);
    if (beat < wstrb[s].size()) lanes &= wstrb[s][beat];
    else lanes = 0;
    base = beat_addr(txn[s].addr, txn[s].size, txn[s].len, txn[s].burst, beat) & ~addr_t'(31);
    if (!masks.exists(base[39:6])) masks[base[39:6]] = 0;
    for (int b = 0; b < loop_beat_bytes; b++)
      if (lanes[b]) masks[base[39:6]][base[5:0] + b] = 1'b1;
  end
endfunction

// a write whose every line request in the slice sets every byte of its line
function automatic bit stk_full_write(int s, int slice);
  bit [63:0] masks [la_t];
  stk_write_masks(s, masks);
  foreach (masks[la]) if (slice_of(la) == slice && masks[la] != '1) return 0;
  return 1;
endfunction

// a full-line OKAY write of la that completed between t0 and t1
function automatic bit stk_rewritten(la_t la, longint unsigned t0, longint unsigned t1);
  foreach (txn[s]) begin
    bit [63:0] masks [la_t];
    if (!txn[s].write || txn[s].port < 0 || !txn[s].done || txn[s].resp != OKAY) continue;
    if (txn[s].t_done <= t0 || txn[s].t_done >= t1) continue;
    stk_write_masks(s, masks);
    if (masks.exists(la) && masks[la] == '1) return 1;
  end
  return 0;
endfunction

// a cacheable read of a lost dirty line that starts after the loss and ends
// before the next clear, with no full-line write putting the line back
function automatic bit stk_lost_read(int s);
  la_t lines [$];
  if (txn[s].write || !cacheable(txn[s].cache) || !stk_exact) return 0;
  line_requests(s, lines);
  foreach (lines[i])
    foreach (stk_flags[f]) begin
      longint unsigned c;
      if (!stk_flags[f].dirty || stk_flags[f].la != lines[i]) continue;
      if (txn[s].t_addr <= stk_flags[f].t + STK_MARGIN) continue;
      c = stk_clear_after(stk_flags[f].t > STK_MARGIN ? stk_flags[f].t - STK_MARGIN : 0);
      if (txn[s].t_done >= c) continue;
      if (stk_rewritten(lines[i], stk_flags[f].t, txn[s].t_addr)) continue;
      return 1;
    end
  return 0;
endfunction

// RESPONSES
// An error response is allowed only to a cacheable request of the slice that
// is not a full-line write, and only while the flag may be set. A read of a
// lost line while the flag is surely set must get SLVERR, because its miss may
// not return memory's old copy with OKAY.
task automatic stk_check_responses(string name, int slice, longint unsigned since);
  int errs;
  int stale;
  int allowed;
  int under;
  errs = 0;
  stale = 0;
  allowed = 0;
  under = 0;
  foreach (txn[s]) begin
    la_t lines [$];
    bit lost_read;
    if (txn[s].port < 0 || !txn[s].accepted || !txn[s].done || txn[s].t_addr < since) continue;
    lost_read = stk_lost_read(s);
    if (lost_read) under++;
    if (txn[s].resp != OKAY) begin
      allowed++;
      if (!cacheable(txn[s].cache) || line_count(s, slice) == 0 ||
          (txn[s].write && stk_full_write(s, slice)) ||
          !stk_flag_maybe(txn[s].t_addr, txn[s].t_done)) begin
        errs++;
        allowed--;
        if (errs <= 10)
          fail($sformatf("%s: serial %0d port %0d %s addr %010x len %0d answered %0d from cycle %0d to %0d, where the lost-data flag cannot have been set or the request may not fail",
                         name, s, txn[s].port, txn[s].write ? "write" : "read", txn[s].addr,
                         txn[s].len, txn[s].resp, txn[s].t_addr, txn[s].t_done));
      end
      continue;
    end
    if (!lost_read) continue;
    stale++;
    if (stale <= 10)
      fail($sformatf("%s: read serial %0d port %0d addr %010x of a lost line answered OKAY at cycle %0d before the flag was cleared",
                     name, s, txn[s].port, txn[s].addr, txn[s].t_done));
  end
  $display("%s: %0d error responses inside the lost-data flag, %0d outside it, %0d reads of lost lines under the flag, %0d of them OKAY",
           name, allowed, errs, under, stale);
endtask

// ECC LOG
// The counters and the capture of the first reported error, from the rules.
task automatic stk_check_log(string name, ecc_log_t e, bit [31:0] loss_seen, bit [31:0] irqs,
                             int slice);
  if (e.corr != 32'(stk_corr) || e.uncorr != 32'(stk_uncorr))
    fail($sformatf("%s: %s, expected ECC_CORR %0d and ECC_UNCORR %0d", name, ecc_str(e), stk_corr,
                   stk_uncorr));
  if (stk_first_loc >= 0) begin
    bit line_known;
    line_known = !stk_first_uncorr;
    if (!e.info[0] || e.info[1] != stk_first_uncorr || e.info[3:2] != 2'd0 ||
        e.info[5:4] != 2'(slice) || e.info[6] != line_known ||
        e.info[7] != (stk_corr + stk_uncorr > 1))
      fail($sformatf("%s: %s, expected VALID, UNCORR %0d, ARRAY 0, SLICE %0d, LINE_VALID %0d, OVERFLOW %0d",
                     name, ecc_str(e), stk_first_uncorr, slice, line_known,
                     stk_corr + stk_uncorr > 1));
    if (e.info[15:8] == 0 || e.info[15] || e.info[31:16] != 0)
      fail($sformatf("%s: tag syndrome field of ECC_INFO %08x", name, e.info));
    if (e.loc != 32'({5'(stk_bank(stk_first_loc)), 10'(stk_row(stk_first_loc))}))
      fail($sformatf("%s: ECC_LOC %08x, expected bank %0d row %0d", name, e.loc,
                     stk_bank(stk_first_loc), stk_row(stk_first_loc)));
    if (line_known && stk_first_word[TE_VALID_BIT] &&
        {e.addr_h, e.addr_l} != {24'h0, pa_of(la_of(slice, stk_first_word[31:0]))})
      fail($sformatf("%s: ECC_ADDR %02x_%08x, expected %010x", name, e.addr_h, e.addr_l,
                     pa_of(la_of(slice, stk_first_word[31:0]))));
    if (!line_known && (e.addr_h != 0 || e.addr_l != 0))
      fail($sformatf("%s: ECC_ADDR %02x_%08x without LINE_VALID", name, e.addr_h, e.addr_l));
  end else if (e.info[0]) begin
    fail($sformatf("%s: %s with no error reported by the rules", name, ecc_str(e)));
  end

  // status bits, LOSS and the interrupt
  if ((stk_corr != 0) != irqs[IRQ_ECC_CORR])
    fail($sformatf("%s: IRQ_STATUS %08x, ECC_CORR expected %0d", name, irqs, stk_corr != 0));
  if ((stk_uncorr != 0) != irqs[IRQ_ECC_UNCORR])
    fail($sformatf("%s: IRQ_STATUS %08x, ECC_UNCORR expected %0d", name, irqs, stk_uncorr != 0));
  if (irqs[IRQ_POISON_OVF] || irqs[IRQ_FILL_LOSS] || irqs[IRQ_WB_ERR])
    fail($sformatf("%s: IRQ_STATUS %08x has a status of a fault the test does not make", name, irqs));
  if (irq != ((irqs & IRQ_ALL) != 0))
    fail($sformatf("%s: irq %0d with IRQ_STATUS %08x all enabled", name, irq, irqs));
  if (loss_seen != (stk_uncorr != 0 ? 32'd1 << slice : 32'd0))
    fail($sformatf("%s: LOSS read %08x over the run, expected %08x", name, loss_seen,
                   stk_uncorr != 0 ? 32'd1 << slice : 32'd0));
  if (stk_retired_writes != 0)
    fail($sformatf("%s: %0d writes to retired locations", name, stk_retired_writes));
endtask

// Under relocation a location that a tracker holds is repaired again
// instead of retired, which the ports do not show, so the log is checked
// only for what holds whatever the trackers held.
task automatic stk_check_loose(string name, ecc_log_t e, bit [31:0] loss_seen, bit [31:0] irqs,
                               int slice);
  if (e.corr + e.uncorr == 0)
    fail($sformatf("%s: %s after %0d reads of a stuck word with the bit off", name, ecc_str(e),
                   stk_reads_off));
  if (e.info[0] && (e.info[3:2] != 2'd0 || e.info[5:4] != 2'(slice)))
    fail($sformatf("%s: capture %s, expected a tag error of slice %0d", name, ecc_str(e), slice));
  if ((e.uncorr != 0) != (loss_seen != 0) || (loss_seen & ~(32'd1 << slice)) != 0)
    fail($sformatf("%s: LOSS read %08x over the run with %0d uncorrectable errors", name, loss_seen,
                   e.uncorr));
  if ((e.corr != 0) != irqs[IRQ_ECC_CORR] || (e.uncorr != 0) != irqs[IRQ_ECC_UNCORR])
    fail($sformatf("%s: IRQ_STATUS %08x with %s", name, irqs, ecc_str(e)));
  if (irqs[IRQ_POISON_OVF] || irqs[IRQ_FILL_LOSS] || irqs[IRQ_WB_ERR])
    fail($sformatf("%s: IRQ_STATUS %08x has a status of a fault the test does not make", name, irqs));
  if (!irq && (irqs & IRQ_ALL) != 0)
    fail($sformatf("%s: irq low with IRQ_STATUS %08x all enabled", name, irqs));
endtask

function automatic int stk_retired_count();
  return stk_retired.size();
endfunction

// TRAFFIC WITH ONE REQUEST A LINE
// The rows that a pass reads name its op only while no two requests of one
// line are open, so the exact tests issue a request only once every line it
// touches is free. The request is drawn as rnd_traffic draws it.
function automatic void stk_busy_lines(ref bit busy [la_t]);
  for (int i = stk_open.size() - 1; i >= 0; i--) if (txn[stk_open[i]].done) stk_open.delete(i);
  busy.delete();
  foreach (stk_open[i]) begin
    la_t lines [$];
    line_requests(stk_open[i], lines);
    foreach (lines[k]) busy[lines[k]] = 1;
  end
endfunction

task automatic stk_traffic(la_t pool[$], int count);
  for (int n = 0; n < count; n++) begin
    int p;
    addr_t addr;
    int len;
    int size;
    bit [1:0] burst;
    bit [7:0] id;
    int s;
    bit busy [la_t];
    bit clash;
    p = $urandom_range(3);
    id = $urandom_range(7);
    do begin
      rand_burst(pool[$urandom_range(pool.size() - 1)], addr, len, size, burst);
      stk_busy_lines(busy);
      clash = 0;
      for (int beat = 0; beat <= len; beat++)
        if (busy.exists(la_t'(beat_addr(addr, size, 8'(len), burst, beat) >> 6))) clash = 1;
      if (clash) @(posedge clk);
    end while (clash && !progress_barked);
    // nothing completes once the watchdog has fired, so the test ends at its next wait
    if (progress_barked) return;
    if ($urandom_range(99) < rnd_write_pct)
      s = wr(p, id, addr, len, size, burst, CACHE_WBACK, $urandom_range(15),
             $urandom_range(99) < rnd_sparse_pct ? 1 : 0);
    else s = rd(p, id, addr, len, size, burst, CACHE_WBACK, $urandom_range(15));
    txn[s].lock = $urandom_range(9) == 0;
    txn[s].prot = 3'($urandom);
    txn[s].qos = 4'($urandom);
    stk_open.push_back(s);
    if ($urandom_range(3) == 0) @(posedge clk);
  end
endtask

// One read of each line lost since the last call that no request holds,
// while the flag is still set, so that every such read must get SLVERR.
task automatic stk_read_lost(int slice);
  bit busy [la_t];
  int reads [$];
  int start;
  stk_busy_lines(busy);
  foreach (stk_probe[i])
    if (!busy.exists(stk_probe[i])) begin
      reads.push_back(rd(i % PORTS, 8'h3C, pa_of(stk_probe[i]), 1));
      stk_open.push_back(reads[$]);
      busy[stk_probe[i]] = 1;
    end
  stk_probe.delete();
  start = int'(cycle);
  foreach (reads[i]) while (!txn[reads[i]].done && int'(cycle) - start < 2 * STK_CLEAR_EVERY) @(posedge clk);
  stk_probe_reads += reads.size();
endtask

// STUCK COLUMN
// One tag bit stuck at 0 in every row of one bank of slice 2, under random
// traffic over lines of which most are in that slice. The bit is a tag
// address bit, so it disagrees with about half of the valid entries.
task automatic err_stuck_col(string name, bit rekey);
  la_t pool [$];
  int s;
  int b;
  int ops;
  int lines;
  int rows;
  tag_word_t mask;
  ecc_log_t e;
  bit [31:0] loss;
  bit [31:0] loss_seen;
  bit [31:0] irqs;
  bit clearing;
  bit clear_done;
  longint unsigned since;
  s = ERR_SLICE;
  b = BUILD == 1 ? 0 : 5;
  mask = tag_word_t'(1) << STK_COL_BIT;
  if (!$value$plusargs("OPS=%d", ops)) ops = 1500;
  if (!$value$plusargs("LINES=%d", lines)) lines = 256;
  // fewer rows make a short column that the table can hold, to check the test itself
  if (!$value$plusargs("COL_ROWS=%d", rows)) rows = ROWS;
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  set_backpressure(80);
  stk_exact = !rekey;
  if (rekey) rk_setup(8, 1);
  while (pool.size() < lines) begin
    la_t la;
    la = rand_la(s);
    if (idf_row(slot_key[cur_slot], tag_of(la), b, ROWS) < rows) pool.push_back(la);
  end
  for (int i = 0; i < 64; i++) pool.push_back(rand_la((s + 1 + i % 3) % SLICES));
  $display("%s: slice %0d bank %0d, tag bit %0d stuck at 0 in %0d of %0d rows, %0d lines of the slice",
           name, s, b, STK_COL_BIT, rows, ROWS, lines);

  // the strict check of the responses runs at the end
  foreach (pool[i])
    for (int k = -8; k <= 8; k++)
      if (slice_of(pool[i] + la_t'(k)) == s) err_ok[pool[i] + la_t'(k)] = 1;
  clear_ecc_log();
  stk_clear();
  for (int r = 0; r < rows; r++) stk_add(b, r, mask, '0);
  since = cycle;
  stk_on(s);

  loss_seen = 0;
  clearing = 1;
  clear_done = 0;
  fork
    begin
      while (clearing) begin
        bit [31:0] v;
        longint unsigned t_read;
        wait_cycles(STK_CLEAR_EVERY);
        if (!clearing) break;
        stk_read_lost(s);
        if (stk_trace) begin
          bit [31:0] c;
          bit [31:0] u;
          apb_rd(REG_ECC_CORR, c);
          apb_rd(REG_ECC_UNCORR, u);
          $display("[%0d] ECC_CORR %0d ECC_UNCORR %0d read, the rules give %0d and %0d", cycle, c, u,
                   stk_corr, stk_uncorr);
        end
        apb_rd(REG_LOSS, v);
        t_read = cycle;
        stk_loss_read(v[s]);
        loss_seen |= v;
        if (v != 0) begin
          apb_wr(REG_LOSS, v);
          stk_loss_cleared(t_read);
        end
      end
      clear_done = 1;
    end
  join_none
  if (rekey) rnd_traffic(pool, ops);
  else stk_traffic(pool, ops);
  wait_idle();
  clearing = 0;
  wait (clear_done);
  wait_cycles(2 * STK_MARGIN);
  set_backpressure(100);
  err_read_log(e, loss, irqs);
  stk_loss_read(loss[s]);
  loss_seen |= loss;
  stk_off();
  err_ok.delete();
  $display("%s: %0d reads of stuck words, %0d with the bit off, %0d writes, %0d locations retired, %0d errors not recorded, %0d and %0d errors expected, %0d reports set the flag, %0d lost dirty lines, %0d read under the flag; %s LOSS %x IRQ_STATUS %x",
           name, stk_reads, stk_reads_off, stk_writes, stk_retired_count(), stk_unrecorded,
           stk_corr, stk_uncorr, stk_flags.size(), stk_lost_count(), stk_probe_reads, ecc_str(e),
           loss, irqs);

  if (stk_reads_off == 0) fail($sformatf("%s: no read of a stuck word met the bit off", name));
  if (rekey) stk_check_loose(name, e, loss_seen, irqs, s);
  else stk_check_log(name, e, loss_seen, irqs, s);
  stk_check_responses(name, s, since);
  apb_wr(REG_LOSS, loss);
  clear_ecc_log();

  // every line reads back once the fault is gone and the flag is clear
  foreach (pool[i]) expect_resp(rd(i % PORTS, 8'(i % 8), pa_of(pool[i]), 1), OKAY);
  wait_idle();
  finish_test(name);
endtask

function automatic int stk_lost_count();
  int n;
  n = 0;
  foreach (stk_flags[i]) if (stk_flags[i].dirty) n++;
  return n;
endfunction

// FIVE FAILING LOCATIONS
// Five lines of slice 2 at five locations, none of whose lookups reads
// another of the five. One bit of each location is stuck at the value its
// entry does not hold, all five at once, and the lines are read one at a
// time. After each read the steps of ECC_CORR and ECC_UNCORR, the capture,
// LOSS and the response must be those the rules give for the reads of the
// stuck words. The first two lines are dirty, so their loss shows as well.
// The fifth, which is clean, finds the table full of retired entries and
// reaches the repeat limit, where its invalidation loses nothing.
localparam int STK_FIVE = 5;
localparam int STK_FIVE_BIT = 3;

// a lookup of la reads another location of the list
function automatic bit stk_meets(la_t la, int own, int locs [$]);
  for (int bk = 0; bk < TAG_BANKS; bk++) begin
    int loc;
    loc = bk * ROWS + idf_row(slot_key[cur_slot], tag_of(la), bk, ROWS);
    foreach (locs[i]) if (i != own && locs[i] == loc) return 1;
  end
  return 0;
endfunction

// One read of a line with the stuck words in place. The response, the steps
// of ECC_CORR and ECC_UNCORR, the capture, LOSS and the status bits must be
// those the rules give for the reads of the stuck words during the read.
task automatic stk_step(string name, string what, int s, la_t la, int own, int port);
  ecc_log_t e;
  bit [31:0] loss;
  bit [31:0] irqs;
  int corr0;
  int uncorr0;
  int flags0;
  int sr;
  bit invalidated;
  bit [1:0] expect_code;
  corr0 = stk_corr;
  uncorr0 = stk_uncorr;
  flags0 = stk_flags.size();
  stk_hit_lost.delete();
  clear_ecc_log();
  stk_first_step = -1;
  sr = rd(port, 8'h3A, pa_of(la), 1);
  txn[sr].exp_mode = EXP_ANY;
  wait_idle();
  wait_cycles(STK_MARGIN);
  ecc_read(e);
  apb_rd(REG_LOSS, loss);
  apb_rd(REG_IRQ_STATUS, irqs);
  invalidated = stk_hit_lost.exists(own);
  $display("[%0d] %s: read of %s: resp %0d, %s LOSS %x, rules give ECC_CORR +%0d ECC_UNCORR +%0d%s, %0d retired, %0d not recorded",
           cycle, name, what, txn[sr].resp, ecc_str(e), loss, stk_corr - corr0, stk_uncorr - uncorr0,
           invalidated ? ", entry invalidated" : "", stk_retired_count(), stk_unrecorded);

  // the step as the rules give it: a line whose entry was invalidated misses,
  // and fails if an error of the step has set the flag
  expect_code = invalidated && stk_flags.size() > flags0 ? SLVERR : OKAY;
  if (txn[sr].resp != expect_code)
    fail($sformatf("%s: read of %s answered %0d, expected %0d", name, what, txn[sr].resp,
                   expect_code));
  if (e.corr != 32'(stk_corr - corr0) || e.uncorr != 32'(stk_uncorr - uncorr0))
    fail($sformatf("%s: %s: %s, expected ECC_CORR %0d and ECC_UNCORR %0d", name, what,
                   ecc_str(e), stk_corr - corr0, stk_uncorr - uncorr0));
  if (stk_corr + stk_uncorr > corr0 + uncorr0) begin
    if (!e.info[0] || e.info[1] != stk_first_step_uncorr || e.info[3:2] != 2'd0 ||
        e.info[5:4] != 2'(s) || e.info[6] != !stk_first_step_uncorr ||
        e.info[7] != (stk_corr + stk_uncorr - corr0 - uncorr0 > 1) ||
        e.loc != 32'({5'(stk_bank(stk_first_step)), 10'(stk_row(stk_first_step))}))
      fail($sformatf("%s: %s: capture %s, expected the %s error at bank %0d row %0d", name,
                     what, ecc_str(e), stk_first_step_uncorr ? "uncorrectable" : "correctable",
                     stk_bank(stk_first_step), stk_row(stk_first_step)));
    if (!stk_first_step_uncorr && stk_first_step == own &&
        {e.addr_h, e.addr_l} != {24'h0, pa_of(la)})
      fail($sformatf("%s: %s: correctable capture %s without its line address %010x",
                     name, what, ecc_str(e), pa_of(la)));
  end
  if ((loss != 0) != (stk_flags.size() > flags0) || (loss & ~(32'd1 << s)) != 0)
    fail($sformatf("%s: %s: LOSS %08x, the rules give %0d reports that set the flag", name,
                   what, loss, stk_flags.size() - flags0));
  if (stk_uncorr > uncorr0 && !irqs[IRQ_ECC_UNCORR])
    fail($sformatf("%s: %s: IRQ_STATUS %08x lacks ECC_UNCORR", name, what, irqs));
  if (stk_corr > corr0 && !irqs[IRQ_ECC_CORR])
    fail($sformatf("%s: %s: IRQ_STATUS %08x lacks ECC_CORR", name, what, irqs));
  if (loss != 0) apb_wr(REG_LOSS, loss);
  reg_wr(REG_IRQ_STATUS, IRQ_ALL);
endtask

task automatic err_stuck_five(string name);
  int s;
  la_t lines [$];
  int locs [$];
  where_t w;
  la_t x;
  ecc_log_t e;
  bit [31:0] loss;
  bit [31:0] irqs;
  s = ERR_SLICE;
  start_block();
  apb_wr(REG_IRQ_ENABLE, IRQ_ALL);
  dn_log_en = 1;

  // five lines at five locations whose lookups do not meet each other's
  while (lines.size() < STK_FIVE) begin
    bit clash;
    fresh_line(s, lines.size() < 2, x, w);
    if (!w.found) continue;
    clash = 0;
    foreach (locs[i]) if (locs[i] == w.bank * ROWS + w.row) clash = 1;
    if (clash) continue;
    lines.push_back(x);
    locs.push_back(w.bank * ROWS + w.row);
    foreach (lines[i]) if (stk_meets(lines[i], i, locs)) clash = 1;
    if (clash) begin
      void'(lines.pop_back());
      void'(locs.pop_back());
    end
  end

  // one bit of each, stuck at the value its entry does not hold
  snapshot();
  clear_ecc_log();
  stk_clear();
  foreach (locs[i]) begin
    tag_word_t mask;
    mask = tag_word_t'(1) << STK_FIVE_BIT;
    stk_add(stk_bank(locs[i]), stk_row(locs[i]), mask,
            ~tag_img[s][stk_bank(locs[i])][stk_row(locs[i])] & mask);
    $display("%s: location %0d bank %0d row %0d, line %09x %s", name, i, stk_bank(locs[i]),
             stk_row(locs[i]), lines[i], i < 2 ? "dirty" : "clean");
  end
  stk_on(s);

  foreach (lines[k]) stk_step(name, $sformatf("line %0d", k), s, lines[k], locs[k], k % PORTS);

  // A sixth line whose lookup reads two stuck words, its own and one in the
  // next bank. Both errors must be counted, one on each pass.
  begin
    la_t y;
    int other;
    int own;
    bit clash;
    do begin
      fresh_line(s, 0, y, w);
      own = w.bank * ROWS + w.row;
      other = ((w.bank + 1) % TAG_BANKS) * ROWS +
              idf_row(slot_key[cur_slot], tag_of(y), (w.bank + 1) % TAG_BANKS, ROWS);
      clash = !w.found || stk_meets(y, -1, locs);
    end while (clash);
    snapshot();
    stk_add(w.bank, w.row, tag_word_t'(1) << STK_FIVE_BIT,
            ~tag_img[s][w.bank][w.row] & (tag_word_t'(1) << STK_FIVE_BIT));
    stk_add(stk_bank(other), stk_row(other), tag_word_t'(1) << STK_FIVE_BIT,
            ~tag_img[s][stk_bank(other)][stk_row(other)] & (tag_word_t'(1) << STK_FIVE_BIT));
    $display("%s: two stuck words in one lookup, bank %0d row %0d (line %09x) and bank %0d row %0d",
             name, w.bank, w.row, y, stk_bank(other), stk_row(other));
    wait_cycles(2);
    lines.push_back(y);
    locs.push_back(own);
    stk_step(name, "line 5, two words", s, y, own, 1);
  end

  // Each line again with the flag clear. A lost line must read memory's copy,
  // and the code of a read that meets a stuck word again is left to the rules.
  foreach (lines[k]) err_ok[lines[k]] = 1;
  foreach (lines[k]) void'(rd(k % PORTS, 8'h3B, pa_of(lines[k]), 1));
  wait_idle();
  wait_cycles(STK_MARGIN);
  apb_rd(REG_LOSS, loss);
  if (loss != 0) apb_wr(REG_LOSS, loss);
  $display("%s: %0d reads of stuck words, %0d with the bit off, %0d locations retired, %0d errors not recorded, %0d and %0d errors in all",
           name, stk_reads, stk_reads_off, stk_retired_count(), stk_unrecorded, stk_corr, stk_uncorr);
  stk_off();
  clear_ecc_log();
  finish_test(name);
endtask
