-- SIZES
const
  BANKS: 2;
  ROWS: 2;
  LINES: 2;
  MSHRS: 2;
  WBTS: 1;
  RTRKS: 2;              -- one per bank
  RETRY_DEPTH: 3;        -- one per demand op, so admission never waits for a slot
  DEMAND_OPS: 3;         -- new requests in one run

  -- Flipping one of these brings back the counterexample it removes.
  LEVEL_READY: true;     -- retry readiness is a level test, else a wake-up edge
  DEST_OTHER_BANK: true; -- a destination never sits in the bank of its source
  DEST_STOPPED_ROW: true; -- a destination pass may use the stopped row
  CAPTURE_RAW: true;     -- the row-read pass is a RAW writer of its row in every bank
  S4_NEW_POINTER: true;  -- the S4 row select sees the P that this cycle's S8 writes
  S8_BYPASS: false;      -- S6 and S7 also compare against the S8 allocation of the cycle
  REGISTERED_HEAD: true; -- S0 replays a head picked a cycle ahead from registered ready bits

type
  bank_t: 0..BANKS-1;
  row_t: 0..ROWS-1;
  pointer_t: 0..ROWS;
  line_t: 0..LINES-1;
  key_t: 0..1;           -- 0 retiring key, 1 next key
  mshr_t: 0..MSHRS-1;
  wbt_t: 0..WBTS-1;
  rtrk_t: 0..RTRKS-1;
  retry_index_t: 0..RETRY_DEPTH-1;
  retry_count_t: 0..RETRY_DEPTH;
  holder_index_t: 0..1;
  budget_t: 0..DEMAND_OPS;
  behind_t: 0..2;

  tag_t: record
    valid: boolean;
    dirty: boolean;
    epoch: key_t;
    line: line_t;
  end;

  holder_kind_t: enum { H_NONE, H_MSHR, H_WBT, H_RTRK, H_OLDER, H_ROW };

  holder_t: record
    kind: holder_kind_t;
    index: holder_index_t;
    on_line: boolean;    -- line lock, otherwise the location (bank, row)
    bank: bank_t;
    row: row_t;
  end;

  op_kind_t: enum { OP_RD, OP_WR, OP_CAPTURE, OP_DEST };

  op_t: record
    valid: boolean;
    kind: op_kind_t;
    line: line_t;
    replay: boolean;
    entry: retry_index_t;
    tracker: rtrk_t;
    behind: behind_t;                 -- cycles behind a row-read pass at S0, 0 if none
    row: array [bank_t] of row_t;     -- S4
    key: array [bank_t] of key_t;     -- S4
    snap: array [bank_t] of tag_t;    -- S5 read, S6 register
    line_lock: holder_t;              -- S6 compare
    row_lock: array [bank_t] of holder_t;
  end;

  mshr_entry_t: record
    valid: boolean;
    line: line_t;
    bank: bank_t;
    row: row_t;
  end;

  wbt_entry_t: record
    valid: boolean;
    line: line_t;
  end;

  -- A tracker holds the line lock and its source location while captured
  -- and while its destination pass is in flight, then its destination.
  rtrk_state_t: enum { T_FREE, T_CAPTURED, T_MOVING, T_MOVED };

  rtrk_entry_t: record
    state: rtrk_state_t;
    line: line_t;
    dirty: boolean;
    bank: bank_t;        -- source, then destination
    row: row_t;
  end;

  retry_entry_t: record
    line: line_t;
    kind: op_kind_t;
    holder: holder_t;
    in_flight: boolean;
    awake: boolean;      -- edge readiness only
    ready: boolean;      -- registered ready bit, with REGISTERED_HEAD
  end;

  reloc_state_t: enum { R_RUN, R_DONE };

  inject_t: enum { I_NONE, I_READ_0, I_READ_1, I_WRITE_0, I_WRITE_1, I_REPLAY,
                   I_CAPTURE, I_DEST_0, I_DEST_1 };

var
  tag: array [bank_t] of array [row_t] of tag_t;
  mshr: array [mshr_t] of mshr_entry_t;
  wbt: array [wbt_t] of wbt_entry_t;
  rtrk: array [rtrk_t] of rtrk_entry_t;
  retry: array [retry_index_t] of retry_entry_t;
  retry_count: retry_count_t;
  head_valid: boolean;                     -- registered replay head
  head: retry_index_t;
  s4: op_t;
  s5: op_t;
  s6: op_t;
  s7: op_t;
  s8: op_t;
  reloc: reloc_state_t;
  pointer: pointer_t;
  stop: boolean;                           -- flop, row P is stopped for demand fills
  capture_busy: boolean;
  dirty_line: array [line_t] of boolean;  -- the newest data of the line is on chip and dirty
  issued: budget_t;
  overbooked: boolean;                     -- S8 found no resource that S0 would have reserved

-- INDEXING
-- Line 0 and line 1 share row 0 of bank 0 under the retiring key, and row 1 of
-- bank 0 under the next key.
function key_row(l: line_t; k: key_t; b: bank_t): row_t;
begin
  if k = 0 then
    return (b = 1 & l = 1) ? 1 : 0;
  else
    return (b = 1 & l = 1) ? 0 : 1;
  endif;
end;

function select_key(l: line_t; b: bank_t; p: pointer_t): key_t;
begin
  if reloc = R_DONE then return 1; endif;
  if key_row(l, 0, b) < p then return 1; endif;
  return 0;
end;

-- LOCK TABLES
function no_holder(): holder_t;
var h: holder_t;
begin
  undefine h;
  h.kind := H_NONE;
  return h;
end;

function mshr_holds_line(m: mshr_t; l: line_t): boolean;
begin
  return mshr[m].valid & mshr[m].line = l;
end;

function mshr_holds_row(m: mshr_t; b: bank_t; r: row_t): boolean;
begin
  return mshr[m].valid & mshr[m].bank = b & mshr[m].row = r;
end;

function wbt_holds_line(w: wbt_t; l: line_t): boolean;
begin
  return wbt[w].valid & wbt[w].line = l;
end;

function rtrk_holds_line(t: rtrk_t; l: line_t): boolean;
begin
  return (rtrk[t].state = T_CAPTURED | rtrk[t].state = T_MOVING) & rtrk[t].line = l;
end;

function rtrk_holds_row(t: rtrk_t; b: bank_t; r: row_t): boolean;
begin
  return rtrk[t].state != T_FREE & rtrk[t].bank = b & rtrk[t].row = r;
end;

function older_same_line(i: retry_count_t; l: line_t): boolean;
begin
  return exists j: retry_index_t do j < i & j < retry_count & retry[j].line = l endexists;
end;

-- An older entry of the line that waits and is not in flight. A younger
-- entry behind one in flight may replay, and S8 squashes it while the older
-- one is still there.
function older_waiting(i: retry_count_t; l: line_t): boolean;
begin
  return exists j: retry_index_t do
    j < i & j < retry_count & retry[j].line = l & !retry[j].in_flight
  endexists;
end;

function holds(h: holder_t; l: line_t; position: retry_count_t): boolean;
begin
  switch h.kind
  case H_NONE: return false;
  case H_MSHR:
    if h.on_line then return mshr_holds_line(h.index, l); endif;
    return mshr_holds_row(h.index, h.bank, h.row);
  case H_WBT: return wbt_holds_line(0, l);
  case H_RTRK:
    if h.on_line then return rtrk_holds_line(h.index, l); endif;
    return rtrk_holds_row(h.index, h.bank, h.row);
  case H_OLDER:
    if REGISTERED_HEAD then return older_waiting(position, l); endif;
    return older_same_line(position, l);
  case H_ROW: return reloc = R_RUN & pointer <= h.row;
  endswitch;
end;

-- The holder test that the ready bit registers, on the current state.
function holder_free(i: retry_index_t): boolean;
begin
  if retry[i].in_flight then return false; endif;
  if LEVEL_READY | retry[i].holder.kind = H_OLDER | retry[i].holder.kind = H_ROW then
    return !holds(retry[i].holder, retry[i].line, i);
  endif;
  return retry[i].ready | retry[i].awake;
end;

function entry_ready(i: retry_index_t): boolean;
begin
  if retry[i].in_flight then return false; endif;
  if REGISTERED_HEAD then return retry[i].ready; endif;
  if LEVEL_READY | retry[i].holder.kind = H_OLDER | retry[i].holder.kind = H_ROW then
    return !holds(retry[i].holder, retry[i].line, i);
  endif;
  return retry[i].awake;
end;

-- Line lock of an op against the tables. With only_fresh set, the compare is
-- limited to what S8 allocated in this cycle.
function line_compare(o: op_t; fresh_mshr: boolean; fresh_wbt: boolean;
                      fresh_rtrk: boolean; fresh_retry: boolean; only_fresh: boolean;
                      fm: mshr_t; ft0: boolean; ft1: boolean): holder_t;
var h: holder_t; position: retry_count_t;
begin
  h := no_holder();
  if o.kind = OP_CAPTURE then return h; endif;
  position := o.replay ? o.entry : RETRY_DEPTH;
  if o.kind != OP_DEST & (!only_fresh | fresh_retry) & older_same_line(position, o.line) then
    h.kind := H_OLDER;
    return h;
  endif;
  for m: mshr_t do
    if (!only_fresh | (fresh_mshr & m = fm)) & mshr_holds_line(m, o.line) then
      h.kind := H_MSHR; h.index := m; h.on_line := true;
      return h;
    endif;
  endfor;
  if (!only_fresh | fresh_wbt) & wbt_holds_line(0, o.line) then
    h.kind := H_WBT; h.index := 0; h.on_line := true;
    return h;
  endif;
  for t: rtrk_t do
    if (!only_fresh | (fresh_rtrk & ((t = 0 & ft0) | (t = 1 & ft1)))) &
       rtrk_holds_line(t, o.line) & !(o.kind = OP_DEST & o.tracker = t) then
      h.kind := H_RTRK; h.index := t; h.on_line := true;
      return h;
    endif;
  endfor;
  return h;
end;

function row_compare(o: op_t; b: bank_t; only_fresh: boolean; fresh_mshr: boolean;
                     fm: mshr_t; ft0: boolean; ft1: boolean): holder_t;
var h: holder_t;
begin
  h := no_holder();
  h.bank := b;
  h.row := o.row[b];
  h.on_line := false;
  for m: mshr_t do
    if (!only_fresh | (fresh_mshr & m = fm)) & mshr_holds_row(m, b, o.row[b]) then
      h.kind := H_MSHR; h.index := m;
      return h;
    endif;
  endfor;
  for t: rtrk_t do
    if (!only_fresh | (t = 0 & ft0) | (t = 1 & ft1)) & rtrk_holds_row(t, b, o.row[b]) &
       !(o.kind = OP_DEST & o.tracker = t) then
      h.kind := H_RTRK; h.index := t;
      return h;
    endif;
  endfor;
  return h;
end;

procedure merge_compare(var o: op_t; only_fresh: boolean; fresh_mshr: boolean;
                        fresh_wbt: boolean; fresh_rtrk: boolean; fresh_retry: boolean;
                        fm: mshr_t; ft0: boolean; ft1: boolean);
var h: holder_t;
begin
  if !o.valid | o.kind = OP_CAPTURE then return; endif;
  if o.line_lock.kind = H_NONE then
    o.line_lock := line_compare(o, fresh_mshr, fresh_wbt, fresh_rtrk, fresh_retry,
                                only_fresh, fm, ft0, ft1);
  endif;
  for b: bank_t do
    if o.row_lock[b].kind = H_NONE then
      h := row_compare(o, b, only_fresh, fresh_mshr, fm, ft0, ft1);
      if h.kind != H_NONE then o.row_lock[b] := h; endif;
    endif;
  endfor;
end;

-- RAW wait at S4 against older ops at S5 to S7 that may write one of its rows.
-- The row-read pass writes no tag, but it counts as a writer of row P in
-- every bank.
function may_write(o: op_t): boolean;
begin
  return o.valid & (CAPTURE_RAW | o.kind != OP_CAPTURE);
end;

function shares_row(a: op_t; o: op_t): boolean;
begin
  return exists b: bank_t do a.row[b] = o.row[b] endexists;
end;

procedure select_rows(var o: op_t; p: pointer_t);
begin
  for b: bank_t do
    if o.kind = OP_CAPTURE then
      o.key[b] := 0;
      o.row[b] := p;
    else
      o.key[b] := select_key(o.line, b, p);
      o.row[b] := key_row(o.line, o.key[b], b);
    endif;
  endfor;
end;

function bubble(): op_t;
var o: op_t;
begin
  undefine o;
  o.valid := false;
  return o;
end;

function trackers_free(): boolean;
begin
  return forall t: rtrk_t do rtrk[t].state = T_FREE endforall;
end;

procedure remove_retry(i: retry_index_t);
begin
  for j: retry_index_t do
    if j >= i & j + 1 < retry_count then retry[j] := retry[j + 1]; endif;
  endfor;
  retry_count := retry_count - 1;
  undefine retry[retry_count];
  -- the head and the replays in flight keep pointing at their own entry
  assert !(head_valid & head = i) "the replay head leaves the retry structure";
  if head_valid & head > i then head := head - 1; endif;
  if s4.valid & s4.replay & s4.entry > i then s4.entry := s4.entry - 1; endif;
  if s5.valid & s5.replay & s5.entry > i then s5.entry := s5.entry - 1; endif;
  if s6.valid & s6.replay & s6.entry > i then s6.entry := s6.entry - 1; endif;
  if s7.valid & s7.replay & s7.entry > i then s7.entry := s7.entry - 1; endif;
end;

-- START
-- The transition runs from the start. With P at 0 and no row stopped, every
-- lookup uses the retiring key, as before a transition.
startstate
begin
  for b: bank_t do
    for r: row_t do
      undefine tag[b][r];
      tag[b][r].valid := false;
    endfor;
  endfor;
  for m: mshr_t do undefine mshr[m]; mshr[m].valid := false; endfor;
  for w: wbt_t do undefine wbt[w]; wbt[w].valid := false; endfor;
  for t: rtrk_t do undefine rtrk[t]; rtrk[t].state := T_FREE; endfor;
  undefine retry;
  retry_count := 0;
  head_valid := false;
  undefine head;
  s4 := bubble();
  s5 := bubble();
  s6 := bubble();
  s7 := bubble();
  s8 := bubble();
  reloc := R_RUN;
  pointer := 0;
  stop := false;
  capture_busy := false;
  for l: line_t do dirty_line[l] := false; endfor;
  issued := 0;
  overbooked := false;
end;

-- CLOCK
-- One firing is one clock cycle. The parameters are this cycle's choice of
-- the arbiter at S0 and the random victim bank.
ruleset inject: inject_t; victim: bank_t do
rule "cycle"
  (victim = 0 | (s8.valid & s8.kind != OP_CAPTURE)) &
  !(issued = DEMAND_OPS & (inject = I_READ_0 | inject = I_READ_1 |
                           inject = I_WRITE_0 | inject = I_WRITE_1)) &
  !(inject = I_CAPTURE & !(reloc = R_RUN & stop & !capture_busy & trackers_free() &
     !(exists m: mshr_t do mshr[m].valid & mshr[m].row = pointer endexists))) &
  !(inject = I_DEST_0 & rtrk[0].state != T_CAPTURED) &
  !(inject = I_DEST_1 & rtrk[1].state != T_CAPTURED) &
  !(inject = I_REPLAY & !REGISTERED_HEAD &
    !(exists i: retry_index_t do i < retry_count & entry_ready(i) endexists)) &
  !(inject = I_REPLAY & REGISTERED_HEAD &
    !(head_valid & !retry[head].in_flight &
      !(retry[head].holder.kind = H_OLDER & holds(retry[head].holder, retry[head].line, head))))
==>
var
  n6: op_t; n7: op_t; n8: op_t; o: op_t; incoming: op_t;
  hit: boolean; hb: bank_t; found: boolean; vb: bank_t;
  fresh_mshr: boolean; fresh_wbt: boolean; fresh_rtrk: boolean; fresh_retry: boolean;
  fm: mshr_t; ft0: boolean; ft1: boolean; stall: boolean;
  position: retry_count_t; written: array [bank_t] of boolean; victim_ok: array [bank_t] of boolean;
  pick: retry_index_t; mover: rtrk_t; fail: holder_t; commit_ok: boolean;
  cycle_pointer: pointer_t; pushed: array [retry_index_t] of boolean;
  next_valid: boolean; next_head: retry_index_t; removed: boolean; removed_entry: retry_index_t;
  ready_next: array [retry_index_t] of boolean;
begin
  for i: retry_index_t do pushed[i] := false; endfor;
  removed := false;

  -- REPLAY HEAD AND READY BITS FOR THE NEXT CYCLE
  -- Both come from this cycle's state. The head is the oldest entry whose
  -- ready bit is set and that is not in flight, leaving out the head that S0
  -- takes now, and each ready bit takes the holder test of this cycle. A
  -- replay that fails at S8 in this cycle is not seen, so its line's younger
  -- entry can become the head and is then held back at S0.
  next_valid := false;
  for i: retry_index_t do ready_next[i] := false; endfor;
  if REGISTERED_HEAD then
    for i: retry_index_t do
      if !next_valid & i < retry_count & !retry[i].in_flight & entry_ready(i) &
         !(inject = I_REPLAY & head_valid & head = i) then
        next_head := i; next_valid := true;
      endif;
      if i < retry_count then ready_next[i] := holder_free(i); endif;
    endfor;
  endif;
  fresh_mshr := false; fresh_wbt := false; fresh_rtrk := false; fresh_retry := false;
  fm := 0; ft0 := false; ft1 := false;
  for b: bank_t do written[b] := false; endfor;
  cycle_pointer := pointer;

  -- S5 READ AND S6 COMPARE, before this cycle's commit
  n6 := s5;
  if n6.valid then
    for b: bank_t do n6.snap[b] := tag[b][n6.row[b]]; endfor;
    n6.line_lock := no_holder();
    for b: bank_t do n6.row_lock[b] := no_holder(); endfor;
  endif;
  n7 := s6;
  merge_compare(n7, false, false, false, false, false, 0, false, false);
  n8 := s7;

  -- S8 DECIDE AND COMMIT
  o := s8;
  if o.valid then
    fail := no_holder();
    commit_ok := false;
    if o.kind = OP_CAPTURE then
      -- capture every valid retiring-key entry of the row, then P moves on
      for b: bank_t do
        assert o.snap[b] = tag[b][o.row[b]] "capture commits a row that changed after its read";
        if o.snap[b].valid & o.snap[b].epoch = 0 then
          if rtrk[b].state != T_FREE then overbooked := true; endif;
          rtrk[b].state := T_CAPTURED;
          rtrk[b].line := o.snap[b].line;
          rtrk[b].dirty := o.snap[b].dirty;
          rtrk[b].bank := b;
          rtrk[b].row := o.row[b];
          fresh_rtrk := true;
          if b = 0 then ft0 := true; else ft1 := true; endif;
        endif;
      endfor;
      assert pointer = o.row[0] "row-read pass of a row other than P";
      pointer := pointer + 1;
      stop := false;
      capture_busy := false;
    else
      -- squash behind an older entry of the same line
      position := o.replay ? o.entry : RETRY_DEPTH;
      if o.kind != OP_DEST & older_same_line(position, o.line) then
        fail.kind := H_OLDER;
      elsif o.line_lock.kind != H_NONE then
        if o.kind = OP_WR & o.line_lock.kind = H_RTRK then
          -- write merged into the swap entry of a captured line
          assert rtrk_holds_line(o.line_lock.index, o.line)
                 "write merges into a line that has left its tracker";
          rtrk[o.line_lock.index].dirty := true;
          dirty_line[o.line] := true;
          commit_ok := true;
        else
          fail := o.line_lock;
        endif;
      else
        hit := false;
        for b: bank_t do
          if o.snap[b].valid & o.snap[b].line = o.line & o.snap[b].epoch = o.key[b] then
            hit := true; hb := b;
          endif;
        endfor;
        if hit then
          assert o.kind != OP_DEST "destination pass hits its own line";
          -- a tracker location lock only excludes victims
          if o.row_lock[hb].kind = H_MSHR then
            fail := o.row_lock[hb];
          else
            assert !(o.row_lock[hb].kind = H_RTRK & rtrk_holds_line(o.row_lock[hb].index, o.line))
                   "hit on the source of a captured line";
            assert tag[hb][o.row[hb]] = o.snap[hb] "hit commits an entry that changed after its read";
            if o.kind = OP_WR then
              tag[hb][o.row[hb]].dirty := true;
              written[hb] := true;
              dirty_line[o.line] := true;
            endif;
            commit_ok := true;
          endif;
        else
          -- Candidates are unlocked. Demand misses keep out of the stopped
          -- row and prefer invalid entries. A destination pass keeps out of
          -- its source bank and prefers an invalid entry in a next-key row.
          for b: bank_t do
            victim_ok[b] := o.row_lock[b].kind = H_NONE &
                            !((o.kind != OP_DEST | !DEST_STOPPED_ROW) & stop & o.row[b] = pointer) &
                            !(DEST_OTHER_BANK & o.kind = OP_DEST & b = rtrk[o.tracker].bank);
          endfor;
          found := false;
          for level: 0..2 do
            if !found then
              for b: bank_t do
                if victim_ok[b] &
                   (level = 2 | (!o.snap[b].valid & (level = 1 | (o.kind = OP_DEST & o.key[b] = 1)))) then
                  if !found then vb := b; found := true; elsif b = victim then vb := b; endif;
                endif;
              endfor;
            endif;
          endfor;
          if !found then
            for b: bank_t do
              if o.row_lock[b].kind != H_NONE then fail := o.row_lock[b]; endif;
            endfor;
            if fail.kind = H_NONE & o.kind != OP_DEST then
              assert stop & pointer < ROWS "candidates excluded with nothing to wait for";
              fail.kind := H_ROW; fail.row := pointer;
            endif;
          else
            alias t: tag[vb][o.row[vb]] do
              assert t = o.snap[vb] "miss replaces an entry that changed after its read";
              if t.valid then
                if t.dirty then
                  assert dirty_line[t.line] "dirty line written back twice";
                  if wbt[0].valid then overbooked := true; endif;
                  wbt[0].valid := true;
                  wbt[0].line := t.line;
                  fresh_wbt := true;
                  dirty_line[t.line] := false;
                else
                  assert !dirty_line[t.line] "dirty line dropped as a clean victim";
                endif;
              endif;
              t.valid := true;
              t.epoch := o.key[vb];
              t.line := o.line;
              t.dirty := o.kind = OP_WR | (o.kind = OP_DEST & rtrk[o.tracker].dirty);
              written[vb] := true;
            endalias;
            if o.kind = OP_DEST then
              alias tr: rtrk[o.tracker] do
                if written[tr.bank] then
                  error "two tag writes to one bank in one cycle";
                endif;
                assert tag[tr.bank][tr.row].valid & tag[tr.bank][tr.row].line = o.line
                       "source entry lost before its destination pass";
                undefine tag[tr.bank][tr.row];
                tag[tr.bank][tr.row].valid := false;
                written[tr.bank] := true;
                assert !tr.dirty | dirty_line[o.line] "dirty line in motion not tracked";
                tr.state := T_MOVED;
                tr.bank := vb;
                tr.row := o.row[vb];
                if o.tracker = 0 then ft0 := true; else ft1 := true; endif;
                fresh_rtrk := true;
              endalias;
            else
              if o.kind = OP_WR then dirty_line[o.line] := true; endif;
              if !exists m: mshr_t do !mshr[m].valid endexists then
                overbooked := true;
              else
                found := false;
                for m: mshr_t do
                  if !found & !mshr[m].valid then fm := m; found := true; endif;
                endfor;
                mshr[fm].valid := true;
                mshr[fm].line := o.line;
                mshr[fm].bank := vb;
                mshr[fm].row := o.row[vb];
                fresh_mshr := true;
              endif;
            endif;
            commit_ok := true;
          endif;
        endif;
      endif;

      -- commit order and the retry structure
      if commit_ok then
        if o.kind != OP_DEST then
          assert !older_same_line(position, o.line) "two ops on one line commit out of arrival order";
        endif;
        if o.replay then
          remove_retry(o.entry);
          removed := true;
          removed_entry := o.entry;
        endif;
      elsif o.kind = OP_DEST then
        rtrk[o.tracker].state := T_CAPTURED;
      elsif o.replay then
        retry[o.entry].holder := fail;
        retry[o.entry].in_flight := false;
        retry[o.entry].awake := false;
        pushed[o.entry] := true;
      else
        if retry_count = RETRY_DEPTH then
          overbooked := true;
        else
          retry[retry_count].line := o.line;
          retry[retry_count].kind := o.kind;
          retry[retry_count].holder := fail;
          retry[retry_count].in_flight := false;
          retry[retry_count].awake := false;
          retry[retry_count].ready := false;
          pushed[retry_count] := true;
          retry_count := retry_count + 1;
          fresh_retry := true;
        endif;
      endif;
    endif;
  endif;

  -- S7 AND S6 BYPASS OF THE NEW ALLOCATION
  if S8_BYPASS then
    merge_compare(n8, true, fresh_mshr, fresh_wbt, fresh_rtrk, fresh_retry, fm, ft0, ft1);
    merge_compare(n7, true, fresh_mshr, fresh_wbt, fresh_rtrk, fresh_retry, fm, ft0, ft1);
  endif;

  if reloc = R_RUN & pointer = ROWS & trackers_free() then
    reloc := R_DONE;
  endif;

  -- S4 ROW SELECT AND RAW
  stall := false;
  if s4.valid then
    select_rows(s4, S4_NEW_POINTER ? pointer : cycle_pointer);
    if (may_write(s5) & shares_row(s4, s5)) | (may_write(s6) & shares_row(s4, s6)) |
       (may_write(s7) & shares_row(s4, s7)) then
      stall := true;
    endif;
  endif;

  s8 := n8;
  s7 := n7;
  s6 := n6;
  if stall then
    s5 := bubble();
  else
    s5 := s4;

    -- S0 ARBITRATION
    incoming := bubble();
    switch inject
    case I_NONE:
    case I_READ_0, I_READ_1, I_WRITE_0, I_WRITE_1:
      incoming.valid := true;
      incoming.kind := (inject = I_READ_0 | inject = I_READ_1) ? OP_RD : OP_WR;
      incoming.line := (inject = I_READ_1 | inject = I_WRITE_1) ? 1 : 0;
      issued := issued + 1;
      incoming.replay := false;
    case I_REPLAY:
      found := false;
      if REGISTERED_HEAD then
        pick := head;
        found := true;
      endif;
      for i: retry_index_t do
        if !found & i < retry_count & entry_ready(i) then pick := i; found := true; endif;
      endfor;
      incoming.valid := true;
      incoming.kind := retry[pick].kind;
      incoming.line := retry[pick].line;
      incoming.replay := true;
      incoming.entry := pick;
      retry[pick].in_flight := true;
    case I_CAPTURE:
      incoming.valid := true;
      incoming.kind := OP_CAPTURE;
      incoming.replay := false;
      capture_busy := true;
    case I_DEST_0, I_DEST_1:
      mover := (inject = I_DEST_1) ? 1 : 0;
      incoming.valid := true;
      incoming.kind := OP_DEST;
      incoming.line := rtrk[mover].line;
      incoming.tracker := mover;
      incoming.replay := false;
      rtrk[mover].state := T_MOVING;
    endswitch;
    if incoming.valid & (incoming.kind = OP_RD | incoming.kind = OP_WR) then
      if s5.valid & s5.kind = OP_CAPTURE then
        incoming.behind := 1;
      elsif !s5.valid & s6.valid & s6.kind = OP_CAPTURE then
        incoming.behind := 2;
      else
        incoming.behind := 0;
      endif;
    endif;
    s4 := incoming;
  endif;

  -- The registered head and ready bits follow the entries that S8 removed.
  -- An entry pushed in this cycle was not valid or was in flight at the test.
  if REGISTERED_HEAD then
    if removed then
      if next_valid then
        assert next_head != removed_entry "the replay head leaves the retry structure";
        if next_head > removed_entry then next_head := next_head - 1; endif;
      endif;
      for i: retry_index_t do
        if i >= removed_entry & i + 1 < RETRY_DEPTH then ready_next[i] := ready_next[i + 1]; endif;
      endfor;
    endif;
    head_valid := next_valid;
    if next_valid then head := next_head; else undefine head; endif;
    for i: retry_index_t do
      if i < retry_count then
        retry[i].ready := ready_next[i] & !pushed[i];
        retry[i].awake := false;
      endif;
    endfor;
  endif;
end;
endruleset;

-- RELEASES
-- A fill, a B or a landed destination write frees its lock between two cycles.
ruleset m: mshr_t do
  rule "MSHR release"
    mshr[m].valid
  ==>
  begin
    undefine mshr[m];
    mshr[m].valid := false;
    for i: retry_index_t do
      if i < retry_count & retry[i].holder.kind = H_MSHR & retry[i].holder.index = m then
        retry[i].awake := true;
      endif;
    endfor;
  end;
endruleset;

rule "tracker release"
  wbt[0].valid
==>
begin
  undefine wbt[0];
  wbt[0].valid := false;
  for i: retry_index_t do
    if i < retry_count & retry[i].holder.kind = H_WBT then retry[i].awake := true; endif;
  endfor;
end;

ruleset t: rtrk_t do
  rule "relocation release"
    rtrk[t].state = T_MOVED
  ==>
  begin
    undefine rtrk[t];
    rtrk[t].state := T_FREE;
    for i: retry_index_t do
      if i < retry_count & retry[i].holder.kind = H_RTRK & retry[i].holder.index = t then
        retry[i].awake := true;
      endif;
    endfor;
    if reloc = R_RUN & pointer = ROWS & trackers_free() then
      reloc := R_DONE;
    endif;
  end;
endruleset;

-- The stop flop of the next row rises between cycles once a row is owed.
rule "stop row"
  reloc = R_RUN & !stop & !capture_busy & pointer < ROWS
==>
begin
  stop := true;
end;

-- PROPERTIES
assume "S0 reserved every resource that S8 takes" !overbooked;

invariant "line resident at most once"
  forall l: line_t do
    forall b1: bank_t do forall r1: row_t do forall b2: bank_t do forall r2: row_t do
      (tag[b1][r1].valid & tag[b2][r2].valid & tag[b1][r1].line = l & tag[b2][r2].line = l)
      -> (b1 = b2 & r1 = r2)
    endforall endforall endforall endforall
  endforall;

-- The residency check of the specification, with the exception of a captured
-- source entry that still waits for its destination pass
invariant "entry sits where its epoch indexes it"
  forall b: bank_t do forall r: row_t do
    tag[b][r].valid ->
    (key_row(tag[b][r].line, tag[b][r].epoch, b) = r &
     (reloc = R_DONE -> tag[b][r].epoch = 1) &
     (reloc = R_RUN & tag[b][r].epoch = 0 ->
        (r >= pointer | exists t: rtrk_t do rtrk_holds_line(t, tag[b][r].line) &
                                            rtrk[t].bank = b & rtrk[t].row = r endexists)) &
     (reloc = R_RUN & tag[b][r].epoch = 1 -> key_row(tag[b][r].line, 0, b) < pointer))
  endforall endforall;

invariant "line lock exclusive"
  forall l: line_t do
    (exists m: mshr_t do mshr_holds_line(m, l) endexists ? 1 : 0) +
    (wbt_holds_line(0, l) ? 1 : 0) +
    (exists t: rtrk_t do rtrk_holds_line(t, l) endexists ? 1 : 0) <= 1 &
    !(mshr_holds_line(0, l) & mshr_holds_line(1, l)) &
    !(rtrk_holds_line(0, l) & rtrk_holds_line(1, l))
  endforall;

invariant "location lock exclusive"
  forall b: bank_t do forall r: row_t do
    (mshr_holds_row(0, b, r) ? 1 : 0) + (mshr_holds_row(1, b, r) ? 1 : 0) +
    (rtrk_holds_row(0, b, r) ? 1 : 0) + (rtrk_holds_row(1, b, r) ? 1 : 0) <= 1
  endforall endforall;

invariant "dirty data kept exactly once"
  forall l: line_t do
    dirty_line[l] =
      ((exists b: bank_t do exists r: row_t do
          tag[b][r].valid & tag[b][r].line = l & tag[b][r].dirty endexists endexists) |
       (exists t: rtrk_t do rtrk_holds_line(t, l) & rtrk[t].dirty endexists))
  endforall;

liveness "every op completes and the transition ends"
  retry_count = 0 & !s4.valid & !s5.valid & !s6.valid & !s7.valid & !s8.valid &
  reloc = R_DONE;

-- Reachability of the cases that the relocation rules are about
cover "read one cycle behind a row-read pass meets the line lock"
  s8.valid & s8.kind = OP_RD & s8.behind = 1 & s8.line_lock.kind = H_RTRK;

cover "read two cycles behind a row-read pass meets the line lock"
  s8.valid & s8.kind = OP_RD & s8.behind = 2 & s8.line_lock.kind = H_RTRK;

cover "write one cycle behind a row-read pass merges into the swap entry"
  s8.valid & s8.kind = OP_WR & s8.behind = 1 & s8.line_lock.kind = H_RTRK;

cover "op on a line in the captured row leaves S4 as the pass commits"
  s8.valid & s8.kind = OP_CAPTURE & s4.valid & s4.kind != OP_CAPTURE &
  exists b: bank_t do key_row(s4.line, 0, b) = s8.row[b] endexists;

cover "destination pass evicts a dirty line"
  s8.valid & s8.kind = OP_DEST & s8.line_lock.kind = H_NONE &
  exists b: bank_t do b != rtrk[s8.tracker].bank & s8.snap[b].valid & s8.snap[b].dirty &
                      s8.row_lock[b].kind = H_NONE endexists;

cover "destination pass places its line in the stopped row"
  exists t: rtrk_t do rtrk[t].state = T_MOVED & stop & rtrk[t].row = pointer endexists;

cover "hit at a destination before its release"
  s8.valid & (s8.kind = OP_RD | s8.kind = OP_WR) & s8.line_lock.kind = H_NONE &
  exists b: bank_t do s8.row_lock[b].kind = H_RTRK & s8.snap[b].valid &
                      s8.snap[b].line = s8.line endexists;

cover "demand miss waits for the stopped row"
  exists i: retry_index_t do i < retry_count & retry[i].holder.kind = H_ROW endexists;

cover "replay head held back behind a failed older replay of its line"
  REGISTERED_HEAD & head_valid & retry[head].holder.kind = H_OLDER &
  holds(retry[head].holder, retry[head].line, head);

cover "both trackers captured"
  rtrk[0].state != T_FREE & rtrk[1].state != T_FREE;
