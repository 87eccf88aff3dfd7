-- SIZES
const
  LINES: 3;
  SKEWS: 2;              -- one way per skew, so a skew is a bank
  ROWS: 2;
  DENTS: 2;              -- data entries, fewer than tag locations
  VALUES: 2;
  REQUESTS: 3;           -- line requests in one run
  PENDING: 2;            -- requests in flight or waiting at once
  MSHRS: 2;

  -- Setting one of these to false brings back the counterexample it removes.
  DRAW_REJECT_HELD: true;   -- a drawn entry that a lock holder holds is rejected
  CAPTURE_DROP: true;       -- a capture that would take an entry owed an evict pass is dropped
  HIT_HELD_WAIT: true;      -- a hit whose data entry is held waits in the retry FIFO
  MOTION_DIRTY: true;       -- a write in place on a line in motion sets the tracker's dirty flag
  OWN_TAG_NO_OWNER: true;   -- an owner at the MSHR's own tag location counts as no owner
  VICTIM_NOT_OWED: true;    -- a victim whose entry an evict pass is owed is not used

type
  line_t: 0..LINES-1;
  skew_t: 0..SKEWS-1;
  row_t: 0..ROWS-1;
  pointer_t: 0..ROWS;
  dent_t: 0..DENTS-1;
  value_t: 0..VALUES-1;
  key_t: 0..1;           -- 0 retiring key, 1 next key
  mshr_t: 0..MSHRS-1;
  pending_t: 0..PENDING-1;
  budget_t: 0..REQUESTS;

  tag_t: record
    valid: boolean;
    dirty: boolean;
    epoch: key_t;
    line: line_t;
    dent: dent_t;        -- forward pointer
  end;

  rptr_t: record
    valid: boolean;
    skew: skew_t;
    row: row_t;
  end;

  kind_t: enum { RD, WR };

  request_t: record
    valid: boolean;
    kind: kind_t;        -- a write is a full-line write
    line: line_t;
    value: value_t;
    waiting: boolean;    -- an MSHR or a tracker now carries it
  end;

  -- M_EVICT waits for its evict pass, M_FETCH for its fill.
  mshr_state_t: enum { M_FREE, M_EVICT, M_FETCH };

  mshr_entry_t: record
    state: mshr_state_t;
    request: pending_t;
    line: line_t;
    skew: skew_t;        -- own tag location
    row: row_t;
    dent: dent_t;
  end;

  -- One relocation tracker per bank. It holds its line, its source location
  -- and its data entry from the capture to the commit of its move.
  trk_entry_t: record
    busy: boolean;
    line: line_t;
    dirty: boolean;
    row: row_t;
    dent: dent_t;
  end;

  wbt_entry_t: record
    valid: boolean;
    line: line_t;
    value: value_t;
  end;

var
  tag: array [skew_t] of array [row_t] of tag_t;
  rptr: array [dent_t] of rptr_t;
  data: array [dent_t] of value_t;
  mem: array [line_t] of value_t;
  latest: array [line_t] of value_t;  -- the value of the last committed write
  req: array [pending_t] of request_t;
  mshr: array [mshr_t] of mshr_entry_t;
  trk: array [skew_t] of trk_entry_t;
  wbt: wbt_entry_t;
  pointer: pointer_t;
  stop: boolean;
  issued: budget_t;

  -- events for the cover properties
  seen_owner_evict: boolean;
  seen_owner_writeback: boolean;

-- INDEXING
-- Line 0 and line 1 share row 0 of skew 0 under both keys and row 1 of skew
-- 1 under the retiring key. Under the next key only line 2 indexes row 1.
-- With one way per skew, two lines captured from one row could otherwise
-- each want the other's source as their destination and wait for ever,
-- which twelve ways per skew avoid.
function key_row(l: line_t; k: key_t; s: skew_t): row_t;
begin
  if k = 0 & s = 1 then return (l = 2) ? 0 : 1; endif;
  return (l = 2) ? 1 : 0;
end;

-- A skew looks a line up under the retiring key until its row there has
-- been relocated.
function lookup_key(l: line_t; s: skew_t): key_t;
begin
  return (key_row(l, 0, s) >= pointer) ? 0 : 1;
end;

function lookup_row(l: line_t; s: skew_t): row_t;
begin
  return key_row(l, lookup_key(l, s), s);
end;

-- LOCKS
function line_locked_mshr(l: line_t): boolean;
begin
  return exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].line = l endexists;
end;

function line_locked_wbt(l: line_t): boolean;
begin
  return wbt.valid & wbt.line = l;
end;

function loc_locked(s: skew_t; r: row_t): boolean;
begin
  return (exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].skew = s & mshr[m].row = r
          endexists) |
         (trk[s].busy & trk[s].row = r);
end;

function dent_held(d: dent_t): boolean;
begin
  return (exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].dent = d endexists) |
         (exists t: skew_t do trk[t].busy & trk[t].dent = d endexists);
end;

-- An evict pass is owed for the entry.
function dent_owed(d: dent_t): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_EVICT & mshr[m].dent = d endexists;
end;

function own_tag_pending(s: skew_t; r: row_t): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_EVICT & mshr[m].skew = s & mshr[m].row = r
         endexists;
end;

function mshr_free(): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_FREE endexists;
end;

function hit_dent(l: line_t): dent_t;
var d: dent_t;
begin
  d := 0;
  for s: skew_t do
    if tag[s][lookup_row(l, s)].valid & tag[s][lookup_row(l, s)].line = l &
       tag[s][lookup_row(l, s)].epoch = lookup_key(l, s) then
      d := tag[s][lookup_row(l, s)].dent;
    endif;
  endfor;
  return d;
end;

-- Some entry that a capture of row P would take is owed an evict pass.
function capture_owed(): boolean;
begin
  return exists s: skew_t do
    tag[s][pointer].valid & tag[s][pointer].epoch = 0 & dent_owed(tag[s][pointer].dent)
  endexists;
end;

function capture_ready(): boolean;
begin
  return stop & pointer < ROWS &
         (forall t: skew_t do !trk[t].busy endforall) &
         !(exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].row = pointer endexists);
end;

function line_in_motion(l: line_t): boolean;
begin
  return exists t: skew_t do trk[t].busy & trk[t].line = l endexists;
end;

-- The request is looked up and finds no lock on its line.
function lookup_open(p: pending_t): boolean;
begin
  return req[p].valid & !req[p].waiting & !line_locked_mshr(req[p].line) &
         !line_locked_wbt(req[p].line);
end;

function hit_skew_exists(l: line_t): boolean;
begin
  return exists s: skew_t do
    tag[s][lookup_row(l, s)].valid & tag[s][lookup_row(l, s)].line = l &
    tag[s][lookup_row(l, s)].epoch = lookup_key(l, s)
  endexists;
end;

-- A demand miss keeps out of the stopped row under either key.
function usable(l: line_t; s: skew_t): boolean;
var r: row_t;
begin
  r := lookup_row(l, s);
  return !loc_locked(s, r) & !(stop & r = pointer);
end;

function all_idle(): boolean;
begin
  return (forall p: pending_t do !req[p].valid endforall) &
         (forall m: mshr_t do mshr[m].state = M_FREE endforall) &
         (forall t: skew_t do !trk[t].busy endforall) &
         !wbt.valid & issued = REQUESTS & pointer = ROWS;
end;

procedure complete(p: pending_t);
begin
  undefine req[p];
  req[p].valid := false;
end;

procedure claim_mshr(p: pending_t; l: line_t; s: skew_t; r: row_t; d: dent_t;
                     state: mshr_state_t);
var found: boolean; pick: mshr_t;
begin
  found := false;
  for m: mshr_t do
    if !found & mshr[m].state = M_FREE then pick := m; found := true; endif;
  endfor;
  assert found "MSHR claimed with none free";
  mshr[pick].state := state;
  mshr[pick].request := p;
  mshr[pick].line := l;
  mshr[pick].skew := s;
  mshr[pick].row := r;
  mshr[pick].dent := d;
  req[p].waiting := true;
end;

startstate
begin
  undefine tag;
  for s: skew_t do for r: row_t do tag[s][r].valid := false; endfor; endfor;
  -- After the sequential pointer has wrapped, every entry has been handed
  -- out once. Line 0 and line 1 are resident and clean.
  tag[0][0].valid := true;
  tag[0][0].dirty := false;
  tag[0][0].epoch := 0;
  tag[0][0].line := 0;
  tag[0][0].dent := 0;
  tag[1][1].valid := true;
  tag[1][1].dirty := false;
  tag[1][1].epoch := 0;
  tag[1][1].line := 1;
  tag[1][1].dent := 1;
  rptr[0].valid := true; rptr[0].skew := 0; rptr[0].row := 0;
  rptr[1].valid := true; rptr[1].skew := 1; rptr[1].row := 1;
  for d: dent_t do data[d] := 0; endfor;
  for l: line_t do mem[l] := 0; latest[l] := 0; endfor;
  undefine req;
  for p: pending_t do req[p].valid := false; endfor;
  undefine mshr;
  for m: mshr_t do mshr[m].state := M_FREE; endfor;
  undefine trk;
  for t: skew_t do trk[t].busy := false; endfor;
  undefine wbt;
  wbt.valid := false;
  pointer := 0;
  stop := false;
  issued := 0;
  seen_owner_evict := false;
  seen_owner_writeback := false;
end;

-- REQUESTS
ruleset p: pending_t; k: kind_t; l: line_t; v: value_t do
  rule "request"
    issued < REQUESTS & !req[p].valid & (k = WR | v = 0)
  ==>
  begin
    req[p].valid := true;
    req[p].kind := k;
    req[p].line := l;
    req[p].value := (k = WR) ? v : 0;
    req[p].waiting := false;
    issued := issued + 1;
  end;
endruleset;

-- LOOKUP AND COMMIT
-- One rule firing is one pass of a request through the tag pipeline that
-- commits. A request that would retry leaves its rule disabled, which is
-- the level readiness of its holder.
ruleset p: pending_t do
  rule "write in place on a line in motion"
    lookup_open(p) & req[p].kind = WR & line_in_motion(req[p].line)
  ==>
  var l: line_t;
  begin
    l := req[p].line;
    for t: skew_t do
      if trk[t].busy & trk[t].line = l then
        data[trk[t].dent] := req[p].value;
        if MOTION_DIRTY then trk[t].dirty := true; endif;
      endif;
    endfor;
    latest[l] := req[p].value;
    complete(p);
  end;

  rule "hit"
    lookup_open(p) & !line_in_motion(req[p].line) &
    hit_skew_exists(req[p].line) &
    !(HIT_HELD_WAIT & dent_held(hit_dent(req[p].line)))
  ==>
  var l: line_t; d: dent_t; hs: skew_t; hr: row_t;
  begin
    l := req[p].line;
    for s: skew_t do
      if tag[s][lookup_row(l, s)].valid & tag[s][lookup_row(l, s)].line = l &
         tag[s][lookup_row(l, s)].epoch = lookup_key(l, s) then
        hs := s; hr := lookup_row(l, s);
      endif;
    endfor;
    d := tag[hs][hr].dent;
    if req[p].kind = RD then
      assert data[d] = latest[l] "read hit returns stale data";
    else
      data[d] := req[p].value;
      tag[hs][hr].dirty := true;
      latest[l] := req[p].value;
    endif;
    complete(p);
  end;
endruleset;

-- An invalid candidate takes a random draw. Every draw after the wrap goes
-- through an evict pass, which finds out whether the entry has an owner.
ruleset p: pending_t; s: skew_t; d: dent_t do
  rule "miss into an invalid tag"
    lookup_open(p) & !line_in_motion(req[p].line) &
    !hit_skew_exists(req[p].line) & mshr_free() &
    usable(req[p].line, s) & !tag[s][lookup_row(req[p].line, s)].valid &
    !(DRAW_REJECT_HELD & dent_held(d))
  ==>
  var l: line_t; r: row_t;
  begin
    l := req[p].line;
    r := lookup_row(l, s);
    tag[s][r].valid := true;
    tag[s][r].dirty := req[p].kind = WR;
    tag[s][r].epoch := lookup_key(l, s);
    tag[s][r].line := l;
    tag[s][r].dent := d;
    claim_mshr(p, l, s, r, d, M_EVICT);
  end;
endruleset;

-- With no usable invalid tag, a valid unlocked one is evicted and its data
-- entry reused, with its victim read queued ahead of the fill.
ruleset p: pending_t; s: skew_t do
  rule "miss over a victim"
    lookup_open(p) & !line_in_motion(req[p].line) &
    !hit_skew_exists(req[p].line) & mshr_free() &
    !(exists s2: skew_t do usable(req[p].line, s2) &
                           !tag[s2][lookup_row(req[p].line, s2)].valid endexists) &
    usable(req[p].line, s) & tag[s][lookup_row(req[p].line, s)].valid &
    !(VICTIM_NOT_OWED & dent_owed(tag[s][lookup_row(req[p].line, s)].dent)) &
    !(tag[s][lookup_row(req[p].line, s)].dirty & wbt.valid)
  ==>
  var l: line_t; r: row_t; d: dent_t;
  begin
    l := req[p].line;
    r := lookup_row(l, s);
    d := tag[s][r].dent;
    if tag[s][r].dirty then
      wbt.valid := true;
      wbt.line := tag[s][r].line;
      wbt.value := data[d];
    endif;
    tag[s][r].dirty := req[p].kind = WR;
    tag[s][r].epoch := lookup_key(l, s);
    tag[s][r].line := l;
    rptr[d].valid := true;
    rptr[d].skew := s;
    rptr[d].row := r;
    if req[p].kind = WR then
      data[d] := req[p].value;
      latest[l] := req[p].value;
      complete(p);
    else
      claim_mshr(p, l, s, r, d, M_FETCH);
    endif;
  end;
endruleset;

-- EVICT PASS
-- The pass reads the reverse pointer afresh, invalidates a valid owner that
-- points back at the entry, and hands a dirty owner to the writeback tracker.
ruleset m: mshr_t do
  rule "evict pass"
    mshr[m].state = M_EVICT
  ==>
  var d: dent_t; owner: boolean; os: skew_t; orow: row_t; p: pending_t;
  begin
    d := mshr[m].dent;
    owner := false;
    if rptr[d].valid then
      os := rptr[d].skew;
      orow := rptr[d].row;
      owner := tag[os][orow].valid & tag[os][orow].dent = d &
               !(OWN_TAG_NO_OWNER & os = mshr[m].skew & orow = mshr[m].row);
    endif;
    if owner & tag[os][orow].dirty & wbt.valid then
      -- no tracker, the pass goes again
    else
      if owner then
        assert !(exists t: skew_t do trk[t].busy & trk[t].dent = d endexists)
               "evict pass takes an entry in motion";
        if tag[os][orow].dirty then
          wbt.valid := true;
          wbt.line := tag[os][orow].line;
          wbt.value := data[d];
          seen_owner_writeback := true;
        endif;
        undefine tag[os][orow];
        tag[os][orow].valid := false;
        seen_owner_evict := true;
      endif;
      rptr[d].valid := true;
      rptr[d].skew := mshr[m].skew;
      rptr[d].row := mshr[m].row;
      p := mshr[m].request;
      if req[p].kind = WR then
        -- the full-line write is released and frees its MSHR here
        data[d] := req[p].value;
        latest[mshr[m].line] := req[p].value;
        complete(p);
        undefine mshr[m];
        mshr[m].state := M_FREE;
      else
        mshr[m].state := M_FETCH;
      endif;
    endif;
  end;

  rule "fill"
    mshr[m].state = M_FETCH
  ==>
  var p: pending_t; l: line_t;
  begin
    p := mshr[m].request;
    l := mshr[m].line;
    assert mem[l] = latest[l] "fill reads a stale line from memory";
    data[mshr[m].dent] := mem[l];
    complete(p);
    undefine mshr[m];
    mshr[m].state := M_FREE;
  end;
endruleset;

rule "writeback B"
  wbt.valid
==>
begin
  mem[wbt.line] := wbt.value;
  undefine wbt;
  wbt.valid := false;
end;

-- RELOCATION
rule "stop row"
  pointer < ROWS & !stop
==>
begin
  stop := true;
end;

-- A capture waits for every tracker and for the installing MSHRs in its row,
-- and is dropped while an entry it would take is owed an evict pass.
-- A dropped capture changes nothing and is issued again once the passes it
-- saw owed have committed, so here it simply waits.
rule "capture row"
  capture_ready() & !(CAPTURE_DROP & capture_owed())
==>
begin
  for s: skew_t do
    if tag[s][pointer].valid & tag[s][pointer].epoch = 0 then
      trk[s].busy := true;
      trk[s].line := tag[s][pointer].line;
      trk[s].dirty := tag[s][pointer].dirty;
      trk[s].row := pointer;
      trk[s].dent := tag[s][pointer].dent;
    endif;
  endfor;
  pointer := pointer + 1;
  stop := false;
end;

-- A destination pass is a lookup of its line under the new pointer in the
-- other skew. It takes an invalid unlocked location, or evicts an unlocked
-- line whose entry no evict pass is owed, and only the tag moves.
function dest_row(t: skew_t): row_t;
begin
  return lookup_row(trk[t].line, 1 - t);
end;

ruleset t: skew_t do
  rule "destination pass"
    trk[t].busy &
    !loc_locked(1 - t, dest_row(t)) &
    !(tag[1 - t][dest_row(t)].valid &
      (dent_owed(tag[1 - t][dest_row(t)].dent) |
       (tag[1 - t][dest_row(t)].dirty & wbt.valid)))
  ==>
  var s: skew_t; r: row_t;
  begin
    s := 1 - t;
    r := dest_row(t);
    alias v: tag[s][r] do
      if v.valid & v.dirty then
        wbt.valid := true;
        wbt.line := v.line;
        wbt.value := data[v.dent];
      endif;
      v.valid := true;
      v.dirty := trk[t].dirty;
      v.epoch := lookup_key(trk[t].line, s);
      v.line := trk[t].line;
      v.dent := trk[t].dent;
    endalias;
    assert tag[t][trk[t].row].valid & tag[t][trk[t].row].line = trk[t].line
           "source entry lost before its destination pass";
    undefine tag[t][trk[t].row];
    tag[t][trk[t].row].valid := false;
    rptr[trk[t].dent].valid := true;
    rptr[trk[t].dent].skew := s;
    rptr[trk[t].dent].row := r;
    undefine trk[t];
    trk[t].busy := false;
  end;
endruleset;

-- Every request has completed and the transition has ended.
rule "drained"
  all_idle()
==>
begin
end;

-- PROPERTIES
invariant "line resident at most once"
  forall s1: skew_t do forall r1: row_t do forall s2: skew_t do forall r2: row_t do
    (tag[s1][r1].valid & tag[s2][r2].valid & tag[s1][r1].line = tag[s2][r2].line)
    -> (s1 = s2 & r1 = r2)
  endforall endforall endforall endforall;

invariant "entry sits where its epoch indexes it"
  forall s: skew_t do forall r: row_t do
    tag[s][r].valid ->
    (key_row(tag[s][r].line, tag[s][r].epoch, s) = r &
     (tag[s][r].epoch = 0 ->
        (r >= pointer | (trk[s].busy & trk[s].line = tag[s][r].line & trk[s].row = r))) &
     (tag[s][r].epoch = 1 -> key_row(tag[s][r].line, 0, s) < pointer))
  endforall endforall;

-- The new tag of a random draw shares its entry with the owner until the
-- evict pass commits, so it is left out.
invariant "reverse pointer names every valid tag"
  forall s: skew_t do forall r: row_t do
    (tag[s][r].valid & !own_tag_pending(s, r)) ->
    (rptr[tag[s][r].dent].valid & rptr[tag[s][r].dent].skew = s &
     rptr[tag[s][r].dent].row = r)
  endforall endforall;

invariant "forward pointers distinct"
  forall s1: skew_t do forall r1: row_t do forall s2: skew_t do forall r2: row_t do
    (tag[s1][r1].valid & tag[s2][r2].valid & !(s1 = s2 & r1 = r2) &
     !own_tag_pending(s1, r1) & !own_tag_pending(s2, r2))
    -> tag[s1][r1].dent != tag[s2][r2].dent
  endforall endforall endforall endforall;

invariant "data entry lock exclusive"
  (forall m1: mshr_t do forall m2: mshr_t do
     (m1 != m2 & mshr[m1].state != M_FREE & mshr[m2].state != M_FREE) ->
     mshr[m1].dent != mshr[m2].dent
   endforall endforall) &
  (forall m: mshr_t do forall t: skew_t do
     (mshr[m].state != M_FREE & trk[t].busy) -> mshr[m].dent != trk[t].dent
   endforall endforall) &
  (trk[0].busy & trk[1].busy -> trk[0].dent != trk[1].dent);

invariant "line lock exclusive"
  forall l: line_t do
    (exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].line = l endexists ? 1 : 0) +
    (line_locked_wbt(l) ? 1 : 0) +
    (exists t: skew_t do trk[t].busy & trk[t].line = l endexists ? 1 : 0) <= 1 &
    !(mshr[0].state != M_FREE & mshr[1].state != M_FREE & mshr[0].line = mshr[1].line)
  endforall;

invariant "location lock exclusive"
  forall s: skew_t do forall r: row_t do
    ((mshr[0].state != M_FREE & mshr[0].skew = s & mshr[0].row = r) ? 1 : 0) +
    ((mshr[1].state != M_FREE & mshr[1].skew = s & mshr[1].row = r) ? 1 : 0) +
    ((trk[s].busy & trk[s].row = r) ? 1 : 0) <= 1
  endforall endforall;

-- A resident line that no MSHR is filling holds its latest bytes, in its
-- entry or in the tracker that moves it.
invariant "resident data current"
  forall s: skew_t do forall r: row_t do
    (tag[s][r].valid & !line_locked_mshr(tag[s][r].line)) ->
    data[tag[s][r].dent] = latest[tag[s][r].line]
  endforall endforall;

invariant "no dirty data lost"
  forall l: line_t do
    !((exists s: skew_t do exists r: row_t do
         tag[s][r].valid & tag[s][r].line = l & tag[s][r].dirty endexists endexists) |
      (exists t: skew_t do trk[t].busy & trk[t].line = l & trk[t].dirty endexists) |
      line_locked_wbt(l))
    -> mem[l] = latest[l]
  endforall;

liveness "every request completes and the transition ends"
  all_idle();

cover "evict pass invalidates an owner"
  seen_owner_evict;

cover "evict pass writes back a dirty owner"
  seen_owner_writeback;

cover "draw meets a held entry"
  exists p: pending_t do exists s: skew_t do exists d: dent_t do
    lookup_open(p) & !line_in_motion(req[p].line) & !hit_skew_exists(req[p].line) &
    mshr_free() & usable(req[p].line, s) & !tag[s][lookup_row(req[p].line, s)].valid &
    dent_held(d)
  endexists endexists endexists;

cover "capture dropped for an owed evict pass"
  capture_ready() & capture_owed();

cover "write in place on a line in motion"
  exists t: skew_t do trk[t].busy & trk[t].dirty & !tag[t][trk[t].row].dirty endexists;

cover "hit waits for the holder of its entry"
  exists p: pending_t do
    lookup_open(p) & !line_in_motion(req[p].line) & hit_skew_exists(req[p].line) &
    dent_held(hit_dent(req[p].line))
  endexists;

cover "both trackers busy"
  trk[0].busy & trk[1].busy;

cover "destination pass meets a valid line"
  exists t: skew_t do trk[t].busy & tag[1 - t][dest_row(t)].valid &
    !loc_locked(1 - t, dest_row(t)) endexists;
