-- SIZES
const
  PORTS: 1;
  SLOTS: 2;              -- outstanding line requests of the port
  LINES: 2;
  BANKS: 2;
  ROWS: 2;
  LOCS: 4;               -- BANKS * ROWS
  HALVES: 2;
  VALUES: 2;
  REQUESTS: 3;           -- line requests in one run
  INQ_DEPTH: 1;
  RETRY_DEPTH: 2;
  DOP_DEPTH: 3;
  DOP_RESERVE: 2;
  MSHRS: 1;
  WBTS: 2;               -- the last tracker is kept for the failed-fill write-out
  NET_DEPTH: 3;

  -- Setting one of these to false brings back the counterexample it removes.
  DEST_ORDERING: true;   -- the data side orders ops at a pending destination
  SOURCE_UNWRITTEN: true; -- the source read fills only bytes no write has merged

type
  port_t: 0..PORTS-1;
  slot_t: 0..SLOTS-1;
  slot_count_t: 0..SLOTS;
  line_t: 0..LINES-1;
  bank_t: 0..BANKS-1;
  row_t: 0..ROWS-1;
  loc_t: 0..LOCS-1;
  pointer_t: 0..ROWS;
  half_t: 0..HALVES-1;
  value_t: 0..VALUES-1;
  key_t: 0..1;
  mshr_t: 0..MSHRS-1;
  wbt_t: 0..WBTS-1;
  trk_t: 0..BANKS-1;     -- relocation tracker, indexed by its source bank
  inq_count_t: 0..INQ_DEPTH;
  retry_index_t: 0..RETRY_DEPTH-1;
  retry_count_t: 0..RETRY_DEPTH;
  dop_index_t: 0..DOP_DEPTH-1;
  dop_count_t: 0..DOP_DEPTH;
  net_index_t: 0..NET_DEPTH-1;
  net_count_t: 0..NET_DEPTH;
  budget_t: 0..REQUESTS;

  line_data_t: array [half_t] of value_t;
  mask_t: array [half_t] of boolean;

  kind_t: enum { RD, WP, WF };

  request_t: record
    port: port_t;
    slot: slot_t;
    kind: kind_t;
    line: line_t;
    half: half_t;        -- WP only
  end;

  -- PORT
  port_slot_t: record
    busy: boolean;
    kind: kind_t;
    line: line_t;
    committed: boolean;
    done: boolean;
    expect: line_data_t;  -- reads, the line at commit
  end;

  port_state_t: record
    slot: array [slot_t] of port_slot_t;
    head: slot_t;
    count: slot_count_t;
  end;

  -- TAGS
  tag_t: record
    valid: boolean;
    dirty: boolean;
    epoch: key_t;
    line: line_t;
  end;

  -- RETRY
  holder_kind_t: enum { H_MSHR, H_WBT, H_RTRK, H_OLDER, H_ROW };

  holder_t: record
    kind: holder_kind_t;
    mshr: mshr_t;
    wbt: wbt_t;
    trk: trk_t;
    on_line: boolean;    -- line lock, otherwise location lock
    loc: loc_t;
    row: row_t;          -- stopped row
  end;

  retry_entry_t: record
    request: request_t;
    holder: holder_t;
  end;

  -- MSHR
  mshr_state_t: enum { M_FREE, M_FETCH, M_FILL, M_FAIL, M_INVAL, M_FULL };

  mshr_entry_t: record
    state: mshr_state_t;
    line: line_t;
    loc: loc_t;
    line_lock: boolean;
    forward: boolean;
    port: port_t;
    slot: slot_t;
    mask: mask_t;
    merge: line_data_t;
    fill: line_data_t;
    ahead: dop_count_t;  -- data ops enqueued before the fetch, not yet issued
  end;

  -- WRITEBACK TRACKERS
  wbt_state_t: enum { W_FREE, W_STAGE, W_WAIT_B };

  wbt_entry_t: record
    state: wbt_state_t;
    line: line_t;
  end;

  -- RELOCATION
  reloc_state_t: enum { R_RUN, R_DONE };
  rtrk_state_t: enum { T_FREE, T_CAPTURED, T_MOVED };

  rtrk_entry_t: record
    state: rtrk_state_t;
    line: line_t;
    source: loc_t;
    dest: loc_t;
    dirty: boolean;
    merged: boolean;
  end;

  -- Swap entry of the data side. The source read fills the bytes that no
  -- write has merged, after which the entry waits for its destination write.
  swap_t: record
    data: line_data_t;
    mask: mask_t;
    read: boolean;
    dest: loc_t;
  end;

  -- DATA OPS
  dop_kind_t: enum { D_RD_HIT, D_WR_FULL, D_WR_MERGE, D_VICTIM_RD, D_MSHR_LOAD,
                     D_SWAP_WR, D_SWAP_RD };

  dop_t: record
    kind: dop_kind_t;
    loc: loc_t;
    dest: loc_t;         -- swap read only
    port: port_t;
    slot: slot_t;
    mask: mask_t;
    data: line_data_t;
    mshr: mshr_t;
    wbt: wbt_t;
    trk: trk_t;
    release: boolean;    -- full-line write miss frees its MSHR when it lands
  end;

  -- DOWNSTREAM
  down_kind_t: enum { N_AR, N_W };
  up_kind_t: enum { N_R, N_B };

  down_msg_t: record
    kind: down_kind_t;
    line: line_t;
    mshr: mshr_t;
    wbt: wbt_t;
    mask: mask_t;
    data: line_data_t;
  end;

  up_msg_t: record
    kind: up_kind_t;
    mshr: mshr_t;
    wbt: wbt_t;
    failed: boolean;
    data: line_data_t;
  end;

  outcome_t: enum { O_HIT, O_MISS, O_SWAP, O_RETRY, O_NONE };

  verdict_t: record
    outcome: outcome_t;
    loc: loc_t;          -- hit location or chosen victim
    trk: trk_t;          -- swap merge
    holder: holder_t;
  end;

var
  port: array [port_t] of port_state_t;
  inq: array [0..INQ_DEPTH-1] of request_t;
  inq_count: inq_count_t;
  tag: array [loc_t] of tag_t;
  data: array [loc_t] of line_data_t;
  memory: array [line_t] of line_data_t;
  reference: array [line_t] of line_data_t;   -- the line as of the last committed write
  retry: array [retry_index_t] of retry_entry_t;
  retry_count: retry_count_t;
  mshr: array [mshr_t] of mshr_entry_t;
  wbt: array [wbt_t] of wbt_entry_t;
  rtrk: array [trk_t] of rtrk_entry_t;
  swap: array [trk_t] of swap_t;
  reloc: reloc_state_t;
  transition: boolean;
  stop: boolean;                              -- row P is stopped for demand fills
  current: key_t;
  pointer: pointer_t;
  dopq: array [dop_index_t] of dop_t;
  dop_count: dop_count_t;
  down: array [net_index_t] of down_msg_t;
  down_count: net_count_t;
  up: array [net_index_t] of up_msg_t;
  up_count: net_count_t;
  issued: budget_t;

-- INDEXING
-- Slot 0 puts line 0 at (bank 0, row 0) or (bank 1, row 1) and line 1 in row 1
-- of both banks. Slot 1 puts line 0 at (0, 1) or (1, 0) and line 1 in row 0.
-- The lines share a location under either key, a stopped row leaves line 0
-- one candidate, and a line moved out of row 0 can land in the old-key row 1.
function key_row(l: line_t; k: key_t; b: bank_t): row_t;
begin
  if k = 0 then
    return (l = 0 & b = 0) ? 0 : 1;
  else
    return (l = 0 & b = 0) ? 1 : 0;
  endif;
end;

function loc_of(b: bank_t; r: row_t): loc_t;
begin
  return b * ROWS + r;
end;

function bank_of(c: loc_t): bank_t;
begin
  return c / ROWS;
end;

function row_of(c: loc_t): row_t;
begin
  return c % ROWS;
end;

-- Row select of one bank against the P in force
function select_key(l: line_t; b: bank_t): key_t;
begin
  if transition & key_row(l, current, b) < pointer then
    return 1 - current;
  endif;
  return current;
end;

function select_loc(l: line_t; b: bank_t): loc_t;
begin
  return loc_of(b, key_row(l, select_key(l, b), b));
end;

-- LOCKS
function mshr_holds_line(m: mshr_t; l: line_t): boolean;
begin
  return mshr[m].state != M_FREE & mshr[m].line_lock & mshr[m].line = l;
end;

function mshr_holds_loc(m: mshr_t; c: loc_t): boolean;
begin
  return mshr[m].state != M_FREE & mshr[m].loc = c;
end;

function wbt_holds_line(w: wbt_t; l: line_t): boolean;
begin
  return wbt[w].state != W_FREE & wbt[w].line = l;
end;

-- A tracker holds the line lock from capture to its destination pass.
function rtrk_holds_line(t: trk_t; l: line_t): boolean;
begin
  return rtrk[t].state = T_CAPTURED & rtrk[t].line = l;
end;

function rtrk_holds_loc(t: trk_t; c: loc_t): boolean;
begin
  return (rtrk[t].state = T_CAPTURED & rtrk[t].source = c) |
         (rtrk[t].state = T_MOVED & rtrk[t].dest = c);
end;

function rtrk_busy_line(l: line_t): boolean;
begin
  return exists t: trk_t do rtrk[t].state != T_FREE & rtrk[t].line = l endexists;
end;

function loc_locked(c: loc_t): boolean;
begin
  return (exists m: mshr_t do mshr_holds_loc(m, c) endexists) |
         (exists t: trk_t do rtrk_holds_loc(t, c) endexists);
end;

function row_stopped(r: row_t): boolean;
begin
  return transition & stop & pointer = r;
end;

function all_trackers_free(): boolean;
begin
  return forall t: trk_t do rtrk[t].state = T_FREE endforall;
end;

function older_same_line(i: retry_count_t; l: line_t): boolean;
begin
  return exists j: retry_index_t do j < i & j < retry_count & retry[j].request.line = l endexists;
end;

function entry_ready(i: retry_index_t): boolean;
var e: retry_entry_t;
begin
  e := retry[i];
  switch e.holder.kind
  case H_MSHR:
    if e.holder.on_line then
      return !mshr_holds_line(e.holder.mshr, e.request.line);
    else
      return !mshr_holds_loc(e.holder.mshr, e.holder.loc);
    endif;
  case H_WBT:
    return !wbt_holds_line(e.holder.wbt, e.request.line);
  case H_RTRK:
    if e.holder.on_line then
      return !rtrk_holds_line(e.holder.trk, e.request.line);
    else
      return !rtrk_holds_loc(e.holder.trk, e.holder.loc);
    endif;
  case H_OLDER:
    return !older_same_line(i, e.request.line);
  case H_ROW:
    return !transition | pointer > e.holder.row;
  endswitch;
end;

function free_mshr_exists(): boolean;
begin
  return exists m: mshr_t do mshr[m].state = M_FREE endexists;
end;

-- Tracker 0 serves victims, tracker WBTS-1 only the failed-fill write-out.
function free_victim_wbt_exists(): boolean;
begin
  return exists w: wbt_t do w < WBTS-1 & wbt[w].state = W_FREE endexists;
end;

-- Holder of a location lock, for a request whose candidates are all excluded
function loc_holder(c: loc_t): holder_t;
var h: holder_t;
begin
  undefine h;
  h.loc := c;
  h.on_line := false;
  for m: mshr_t do
    if mshr_holds_loc(m, c) then h.kind := H_MSHR; h.mshr := m; return h; endif;
  endfor;
  for t: trk_t do
    if rtrk_holds_loc(t, c) then h.kind := H_RTRK; h.trk := t; return h; endif;
  endfor;
  error "location holder not found";
  return h;
end;

-- LOOKUP
-- The tag pipeline is one atomic step here. Its checks run in the order
-- same-line retry entry, line locks, hit, then victim candidates. The pick is
-- the random victim draw among the candidates that the rules allow.
function classify(r: request_t; position: retry_count_t; pick: bank_t): verdict_t;
var v: verdict_t; c: loc_t; ok: array [bank_t] of boolean; any_ok: boolean;
    any_free: boolean; locked: boolean; lc: loc_t;
begin
  undefine v;
  v.outcome := O_RETRY;

  if older_same_line(position, r.line) then
    v.holder.kind := H_OLDER;
    return v;
  endif;

  for m: mshr_t do
    if mshr_holds_line(m, r.line) then
      v.holder.kind := H_MSHR; v.holder.mshr := m; v.holder.on_line := true;
      return v;
    endif;
  endfor;
  for b: wbt_t do
    if wbt_holds_line(b, r.line) then
      v.holder.kind := H_WBT; v.holder.wbt := b; v.holder.on_line := true;
      return v;
    endif;
  endfor;
  for t: trk_t do
    if rtrk_holds_line(t, r.line) then
      if r.kind != RD then
        v.outcome := O_SWAP;
        v.trk := t;
      else
        v.holder.kind := H_RTRK; v.holder.trk := t; v.holder.on_line := true;
      endif;
      return v;
    endif;
  endfor;

  -- hit, in the bank whose selected row holds the line under that row's key
  for b: bank_t do
    c := select_loc(r.line, b);
    if tag[c].valid & tag[c].line = r.line & tag[c].epoch = select_key(r.line, b) then
      for m: mshr_t do
        if mshr_holds_loc(m, c) then
          v.holder := loc_holder(c);
          return v;
        endif;
      endfor;
      v.outcome := O_HIT;
      v.loc := c;
      return v;
    endif;
  endfor;

  -- miss: locked and stopped candidates are excluded, invalid ones preferred
  any_ok := false;
  any_free := false;
  locked := false;
  for b: bank_t do
    c := select_loc(r.line, b);
    ok[b] := !loc_locked(c) & !row_stopped(row_of(c));
    if loc_locked(c) then locked := true; lc := c; endif;
    if ok[b] then
      any_ok := true;
      if !tag[c].valid then any_free := true; endif;
    endif;
  endfor;
  if !any_ok then
    if locked then
      v.holder := loc_holder(lc);
    else
      v.holder.kind := H_ROW;
      v.holder.row := pointer;
    endif;
    return v;
  endif;
  c := select_loc(r.line, pick);
  if ok[pick] & (!any_free | !tag[c].valid) then
    v.outcome := O_MISS;
    v.loc := c;
  else
    v.outcome := O_NONE;
  endif;
  return v;
end;

-- One rule firing per distinct outcome: the pick matters only for a miss.
function allowed(v: verdict_t; pick: bank_t): boolean;
begin
  switch v.outcome
  case O_NONE:
    return false;
  case O_MISS:
    return true;
  else
    return pick = 0;
  endswitch;
end;

function can_commit(v: verdict_t): boolean;
begin
  switch v.outcome
  case O_NONE:
    return false;
  case O_RETRY:
    return true;
  case O_HIT, O_SWAP:
    return dop_count + DOP_RESERVE <= DOP_DEPTH;
  case O_MISS:
    return dop_count + DOP_RESERVE <= DOP_DEPTH & free_mshr_exists() &
           (!(tag[v.loc].valid & tag[v.loc].dirty) | free_victim_wbt_exists());
  endswitch;
end;

procedure push_dop(d: dop_t);
begin
  assert dop_count < DOP_DEPTH "data-op queue overflow";
  dopq[dop_count] := d;
  dop_count := dop_count + 1;
end;

procedure push_down(n: down_msg_t);
begin
  assert down_count < NET_DEPTH "downstream queue overflow";
  down[down_count] := n;
  down_count := down_count + 1;
end;

procedure push_up(n: up_msg_t);
begin
  assert up_count < NET_DEPTH "upstream queue overflow";
  up[up_count] := n;
  up_count := up_count + 1;
end;

procedure remove_retry(i: retry_index_t);
begin
  for j: retry_index_t do
    if j >= i & j + 1 < retry_count then
      retry[j] := retry[j + 1];
    endif;
  endfor;
  retry_count := retry_count - 1;
  undefine retry[retry_count];
end;

function new_value(v: value_t): value_t;
begin
  return (v + 1) % VALUES;
end;

-- Same-ID order: a port's requests to one line commit in issue order.
procedure mark_committed(r: request_t);
var older: slot_t;
begin
  alias ps: port[r.port] do
    assert ps.slot[r.slot].busy & !ps.slot[r.slot].committed "commit of an idle port slot";
    if r.slot != ps.head then
      older := ps.head;
      assert !(ps.slot[older].busy & ps.slot[older].line = r.line & !ps.slot[older].committed)
             "same-ID requests to one line committed out of order";
    endif;
    ps.slot[r.slot].committed := true;
    if r.kind = RD then
      ps.slot[r.slot].expect := reference[r.line];
    endif;
  endalias;
end;

-- The written value is chosen at commit. Every write changes the bytes it
-- covers, so a lost write shows up as a stale read.
procedure write_reference(r: request_t; var d: dop_t);
begin
  for h: half_t do
    if r.kind = WF then
      reference[r.line][h] := new_value(reference[r.line][h]);
      d.mask[h] := true;
    elsif r.kind = WP & r.half = h then
      reference[r.line][h] := new_value(reference[r.line][h]);
      d.mask[h] := true;
    else
      d.mask[h] := false;
    endif;
    d.data[h] := reference[r.line][h];
  endfor;
end;

-- A dirty victim goes to the victim tracker with a victim read, on a demand
-- miss and on a destination pass alike.
procedure evict(c: loc_t);
var v: dop_t;
begin
  if tag[c].valid & tag[c].dirty then
    assert wbt[0].state = W_FREE "victim tracker busy";
    wbt[0].state := W_STAGE;
    wbt[0].line := tag[c].line;
    undefine v;
    v.kind := D_VICTIM_RD;
    v.loc := c;
    v.wbt := 0;
    push_dop(v);
  endif;
end;

procedure commit(r: request_t; x: verdict_t);
var c: loc_t; d: dop_t; n: down_msg_t; m: mshr_t;
begin
  undefine d;
  d.port := r.port;
  d.slot := r.slot;
  d.release := false;
  mark_committed(r);
  if r.kind != RD then
    write_reference(r, d);
  endif;

  -- write to a captured line, acknowledged by the swap entry
  if x.outcome = O_SWAP then
    rtrk[x.trk].merged := true;
    d.kind := D_SWAP_WR;
    d.trk := x.trk;
    push_dop(d);
    return;
  endif;

  c := x.loc;
  d.loc := c;
  if x.outcome = O_HIT then
    switch r.kind
    case RD: d.kind := D_RD_HIT;
    case WP: d.kind := D_WR_MERGE; tag[c].dirty := true;
    case WF: d.kind := D_WR_FULL; tag[c].dirty := true;
    endswitch;
    push_dop(d);
    return;
  endif;

  -- miss with eager tag write and MSHR
  evict(c);
  tag[c].valid := true;
  tag[c].dirty := r.kind != RD;
  tag[c].epoch := select_key(r.line, bank_of(c));
  tag[c].line := r.line;

  m := 0;
  assert mshr[m].state = M_FREE "no free MSHR";
  mshr[m].line := r.line;
  mshr[m].loc := c;
  mshr[m].line_lock := true;
  mshr[m].forward := r.kind = RD;
  mshr[m].port := r.port;
  mshr[m].slot := r.slot;
  for h: half_t do mshr[m].mask[h] := false; endfor;

  if r.kind = WF then
    mshr[m].state := M_FULL;
    d.kind := D_WR_FULL;
    d.release := true;
    d.mshr := m;
    push_dop(d);
    mshr[m].ahead := dop_count;
  else
    if r.kind = WP then
      d.kind := D_MSHR_LOAD;
      d.mshr := m;
      push_dop(d);
    endif;
    mshr[m].state := M_FETCH;
    mshr[m].ahead := dop_count;
    undefine n;
    n.kind := N_AR;
    n.line := r.line;
    n.mshr := m;
    push_down(n);
  endif;
end;

procedure respond(p: port_t; s: slot_t; read: boolean; failed: boolean; d: line_data_t);
begin
  alias ps: port[p].slot[s] do
    if !(ps.busy & ps.committed & !ps.done) then
      error "response to a port slot that does not expect one";
    endif;
    if read != (ps.kind = RD) then
      error "response of the wrong kind";
    endif;
    if read & !failed then
      assert d = ps.expect "read does not return the latest acknowledged write";
    endif;
    ps.done := true;
  endalias;
end;

procedure free_mshr(m: mshr_t);
begin
  undefine mshr[m];
  mshr[m].state := M_FREE;
end;

procedure free_wbt(b: wbt_t);
begin
  undefine wbt[b];
  wbt[b].state := W_FREE;
end;

procedure free_rtrk(t: trk_t);
begin
  undefine rtrk[t];
  rtrk[t].state := T_FREE;
  undefine swap[t];
end;

procedure pop_dop();
begin
  for i: dop_index_t do
    if i + 1 < dop_count then
      dopq[i] := dopq[i + 1];
    endif;
  endfor;
  dop_count := dop_count - 1;
  undefine dopq[dop_count];
  for m: mshr_t do
    if mshr[m].state != M_FREE & mshr[m].ahead > 0 then
      mshr[m].ahead := mshr[m].ahead - 1;
    endif;
  endfor;
end;

function all_mask(): mask_t;
var x: mask_t;
begin
  for h: half_t do x[h] := true; endfor;
  return x;
end;

function any_mask(x: mask_t): boolean;
begin
  return exists h: half_t do x[h] endexists;
end;

-- Swap entry whose destination write is pending at a location
function pending_dest(c: loc_t): boolean;
begin
  return exists t: trk_t do
    rtrk[t].state = T_MOVED & swap[t].read & swap[t].dest = c
  endexists;
end;

-- START
startstate
begin
  for p: port_t do
    undefine port[p];
    for s: slot_t do port[p].slot[s].busy := false; endfor;
    port[p].head := 0;
    port[p].count := 0;
  endfor;
  undefine inq;
  inq_count := 0;
  for c: loc_t do
    undefine tag[c];
    tag[c].valid := false;
  endfor;
  undefine data;
  for l: line_t do
    for h: half_t do memory[l][h] := 0; reference[l][h] := 0; endfor;
  endfor;
  undefine retry;
  retry_count := 0;
  for m: mshr_t do free_mshr(m); endfor;
  for b: wbt_t do free_wbt(b); endfor;
  for t: trk_t do free_rtrk(t); endfor;
  reloc := R_RUN;
  transition := true;
  stop := false;
  current := 0;
  pointer := 0;
  undefine dopq;
  dop_count := 0;
  undefine down;
  down_count := 0;
  undefine up;
  up_count := 0;
  issued := 0;
end;

-- PORTS
ruleset p: port_t; k: kind_t; l: line_t; h: half_t do
  rule "port issue"
    issued < REQUESTS & port[p].count < SLOTS & inq_count < INQ_DEPTH & h = 0
  ==>
  var s: slot_t; r: request_t;
  begin
    s := (port[p].head + port[p].count) % SLOTS;
    alias ps: port[p].slot[s] do
      undefine ps;
      ps.busy := true;
      ps.kind := k;
      ps.line := l;
      ps.committed := false;
      ps.done := false;
    endalias;
    port[p].count := port[p].count + 1;
    issued := issued + 1;
    undefine r;
    r.port := p;
    r.slot := s;
    r.kind := k;
    r.line := l;
    if k = WP then r.half := h; endif;
    inq[inq_count] := r;
    inq_count := inq_count + 1;
  end;
endruleset;

ruleset p: port_t do
  rule "port retire"
    port[p].count > 0 & port[p].slot[port[p].head].done
  ==>
  begin
    undefine port[p].slot[port[p].head];
    port[p].slot[port[p].head].busy := false;
    port[p].head := (port[p].head + 1) % SLOTS;
    port[p].count := port[p].count - 1;
  end;
endruleset;

-- TAG PIPELINE
-- Admission reserves a retry slot for every new request, as S0 does.
ruleset pick: bank_t do
  rule "lookup new request"
    inq_count > 0 & retry_count < RETRY_DEPTH &
    allowed(classify(inq[0], RETRY_DEPTH, pick), pick) &
    can_commit(classify(inq[0], RETRY_DEPTH, pick))
  ==>
  var r: request_t; v: verdict_t;
  begin
    r := inq[0];
    v := classify(r, RETRY_DEPTH, pick);
    for i: 0..INQ_DEPTH-1 do
      if i + 1 < inq_count then inq[i] := inq[i + 1]; endif;
    endfor;
    inq_count := inq_count - 1;
    undefine inq[inq_count];
    if v.outcome = O_RETRY then
      retry[retry_count].request := r;
      retry[retry_count].holder := v.holder;
      retry_count := retry_count + 1;
    else
      commit(r, v);
    endif;
  end;
endruleset;

ruleset i: retry_index_t; pick: bank_t do
  rule "replay"
    i < retry_count & entry_ready(i) &
    !(exists j: retry_index_t do j < i & entry_ready(j) endexists) &
    allowed(classify(retry[i].request, i, pick), pick) &
    can_commit(classify(retry[i].request, i, pick))
  ==>
  var r: request_t; v: verdict_t;
  begin
    r := retry[i].request;
    v := classify(r, i, pick);
    if v.outcome = O_RETRY then
      retry[i].holder := v.holder;
    else
      remove_retry(i);
      commit(r, v);
    endif;
  end;
endruleset;

-- MSHR-issued invalidate pass after a failed fill
ruleset m: mshr_t do
  rule "invalidate pass"
    mshr[m].state = M_INVAL
  ==>
  begin
    alias t: tag[mshr[m].loc] do
      assert t.valid & t.line = mshr[m].line "failed fill finds another line at its location";
      undefine t;
      t.valid := false;
    endalias;
    free_mshr(m);
  end;
endruleset;

-- DATA PIPELINE
-- A read at the head waits while its location is the destination of a swap
-- entry, and a write there merges into that entry.
rule "data op"
  dop_count > 0 & !(DEST_ORDERING & dopq[0].kind = D_RD_HIT & pending_dest(dopq[0].loc))
==>
var d: dop_t; n: down_msg_t; moving: boolean; t: trk_t;
begin
  d := dopq[0];
  pop_dop();
  switch d.kind
  case D_RD_HIT:
    respond(d.port, d.slot, true, false, data[d.loc]);

  case D_WR_FULL, D_WR_MERGE:
    moving := false;
    for u: trk_t do
      if DEST_ORDERING & rtrk[u].state = T_MOVED & swap[u].read & swap[u].dest = d.loc then
        moving := true; t := u;
      endif;
    endfor;
    for h: half_t do
      if d.mask[h] then
        if moving then
          swap[t].data[h] := d.data[h];
          swap[t].mask[h] := true;
        else
          data[d.loc][h] := d.data[h];
        endif;
      endif;
    endfor;
    respond(d.port, d.slot, false, false, d.data);
    if d.release then
      if mshr[d.mshr].state != M_FULL then
        error "full-line write lands without its MSHR";
      endif;
      free_mshr(d.mshr);
    endif;

  case D_VICTIM_RD:
    if wbt[d.wbt].state != W_STAGE then
      error "victim read for a tracker that is not staging";
    endif;
    undefine n;
    n.kind := N_W;
    n.line := wbt[d.wbt].line;
    n.wbt := d.wbt;
    n.mask := all_mask();
    n.data := data[d.loc];
    push_down(n);
    wbt[d.wbt].state := W_WAIT_B;
    undefine data[d.loc];

  case D_MSHR_LOAD:
    alias mm: mshr[d.mshr] do
      if !(mm.state = M_FETCH | mm.state = M_FILL | mm.state = M_FAIL) then
        error "merge-buffer load for an MSHR that is not fetching";
      endif;
      for h: half_t do
        if d.mask[h] then mm.mask[h] := true; mm.merge[h] := d.data[h]; endif;
      endfor;
    endalias;
    respond(d.port, d.slot, false, false, d.data);

  case D_SWAP_WR:
    if rtrk[d.trk].state = T_FREE | swap[d.trk].read then
      error "swap-entry write without a captured line";
    endif;
    for h: half_t do
      if d.mask[h] then swap[d.trk].mask[h] := true; swap[d.trk].data[h] := d.data[h]; endif;
    endfor;
    respond(d.port, d.slot, false, false, d.data);

  case D_SWAP_RD:
    if rtrk[d.trk].state != T_MOVED | swap[d.trk].read then
      error "source read without a destination pass";
    endif;
    for h: half_t do
      if !SOURCE_UNWRITTEN | !swap[d.trk].mask[h] then
        swap[d.trk].data[h] := data[d.loc][h];
      endif;
    endfor;
    swap[d.trk].read := true;
    swap[d.trk].dest := d.dest;
    undefine data[d.loc];
  endswitch;
end;

-- The data side writes a complete swap entry to its destination on its own,
-- and the tracker frees when that write has landed.
ruleset t: trk_t do
  rule "destination write"
    rtrk[t].state = T_MOVED & swap[t].read
  ==>
  begin
    assert swap[t].dest = rtrk[t].dest "swap entry and tracker disagree on the destination";
    data[swap[t].dest] := swap[t].data;
    free_rtrk(t);
  end;
endruleset;

-- FILLS
ruleset m: mshr_t do
  rule "fill write"
    mshr[m].state = M_FILL & mshr[m].ahead = 0
  ==>
  var f: line_data_t;
  begin
    alias mm: mshr[m] do
      for h: half_t do
        if mm.mask[h] then f[h] := mm.merge[h]; else f[h] := mm.fill[h]; endif;
      endfor;
      data[mm.loc] := f;
      if mm.forward then
        respond(mm.port, mm.slot, true, false, f);
      endif;
    endalias;
    free_mshr(m);
  end;

  -- Acknowledged merge bytes leave before the line is invalidated. The line
  -- lock passes to the write-out tracker and the MSHR keeps only the location.
  -- While an earlier write-out still holds the kept-back tracker, the MSHR
  -- waits with both its locks.
  rule "fill error"
    mshr[m].state = M_FAIL & mshr[m].ahead = 0 &
    (!any_mask(mshr[m].mask) | wbt[WBTS-1].state = W_FREE)
  ==>
  var n: down_msg_t;
  begin
    alias mm: mshr[m] do
      if mm.forward then
        respond(mm.port, mm.slot, true, true, mm.fill);
      endif;
      if any_mask(mm.mask) then
        if wbt[WBTS-1].state != W_FREE then
          error "write-out tracker busy";
        endif;
        wbt[WBTS-1].state := W_WAIT_B;
        wbt[WBTS-1].line := mm.line;
        undefine n;
        n.kind := N_W;
        n.line := mm.line;
        n.wbt := WBTS-1;
        n.mask := mm.mask;
        n.data := mm.merge;
        push_down(n);
      endif;
      mm.line_lock := false;
      mm.state := M_INVAL;
    endalias;
  end;
endruleset;

-- RELOCATION
-- Row debt raises the stop of the next row at any time.
rule "stop row"
  transition & !stop & pointer < ROWS
==>
begin
  stop := true;
end;

rule "capture row"
  transition & stop & all_trackers_free() &
  !(exists m: mshr_t do mshr[m].state != M_FREE & row_of(mshr[m].loc) = pointer endexists)
==>
var c: loc_t;
begin
  for b: bank_t do
    c := loc_of(b, pointer);
    if tag[c].valid & tag[c].epoch = current then
      rtrk[b].state := T_CAPTURED;
      rtrk[b].line := tag[c].line;
      rtrk[b].source := c;
      rtrk[b].dirty := tag[c].dirty;
      rtrk[b].merged := false;
      for h: half_t do swap[b].mask[h] := false; endfor;
      swap[b].read := false;
    endif;
  endfor;
  pointer := pointer + 1;
  stop := false;
end;

-- The transition ends once the last line in motion has landed, so the next
-- key never indexes an entry that still carries the retiring epoch.
rule "end transition"
  transition & pointer = ROWS & all_trackers_free()
==>
begin
  current := 1 - current;
  transition := false;
  pointer := 0;
  reloc := R_DONE;
end;

-- Destination pass of tracker t. The source bank is excluded, so with two
-- banks the line has one candidate, which a lock makes the pass fail and
-- come back later. The stopped row is allowed.
ruleset t: trk_t do
  rule "destination pass"
    rtrk[t].state = T_CAPTURED &
    dop_count + DOP_RESERVE <= DOP_DEPTH &
    !loc_locked(select_loc(rtrk[t].line, 1 - t)) &
    !(tag[select_loc(rtrk[t].line, 1 - t)].valid &
      tag[select_loc(rtrk[t].line, 1 - t)].dirty & !free_victim_wbt_exists())
  ==>
  var c: loc_t; s: dop_t;
  begin
    alias tr: rtrk[t] do
      c := select_loc(tr.line, 1 - t);
      assert tag[tr.source].valid & tag[tr.source].line = tr.line &
             tag[tr.source].epoch = current "source entry lost";
      assert !(tag[c].valid & tag[c].line = tr.line) "line in motion found at its destination";
      assert !(tag[c].valid & (rtrk_busy_line(tag[c].line) |
               exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].line = tag[c].line endexists))
             "destination pass evicts a line that an operation holds";

      evict(c);
      tag[c].valid := true;
      tag[c].dirty := tr.dirty | tr.merged;
      tag[c].epoch := select_key(tr.line, 1 - t);
      tag[c].line := tr.line;
      undefine tag[tr.source];
      tag[tr.source].valid := false;

      undefine s;
      s.kind := D_SWAP_RD;
      s.loc := tr.source;
      s.dest := c;
      s.trk := t;
      push_dop(s);
      tr.dest := c;
      tr.state := T_MOVED;
    endalias;
  end;
endruleset;

-- MEMORY
-- The memory takes downstream requests in any order, so a write's B and a
-- read of the same line may pass each other.
ruleset i: net_index_t; failed: boolean do
  rule "memory"
    i < down_count & (down[i].kind = N_AR | !failed)
  ==>
  var n: down_msg_t; u: up_msg_t;
  begin
    n := down[i];
    for j: net_index_t do
      if j >= i & j + 1 < down_count then down[j] := down[j + 1]; endif;
    endfor;
    down_count := down_count - 1;
    undefine down[down_count];
    undefine u;
    if n.kind = N_AR then
      u.kind := N_R;
      u.mshr := n.mshr;
      u.failed := failed;
      u.data := memory[n.line];
    else
      for h: half_t do
        if n.mask[h] then
          assert n.data[h] = reference[n.line][h] "writeback carries stale data";
          memory[n.line][h] := n.data[h];
        endif;
      endfor;
      u.kind := N_B;
      u.wbt := n.wbt;
      u.failed := false;
    endif;
    push_up(u);
  end;
endruleset;

ruleset i: net_index_t do
  rule "downstream response"
    i < up_count
  ==>
  var u: up_msg_t;
  begin
    u := up[i];
    for j: net_index_t do
      if j >= i & j + 1 < up_count then up[j] := up[j + 1]; endif;
    endfor;
    up_count := up_count - 1;
    undefine up[up_count];
    if u.kind = N_R then
      if mshr[u.mshr].state != M_FETCH then
        error "R for an MSHR that is not fetching";
      endif;
      mshr[u.mshr].fill := u.data;
      if u.failed then
        mshr[u.mshr].state := M_FAIL;
      else
        mshr[u.mshr].state := M_FILL;
      endif;
    else
      if wbt[u.wbt].state != W_WAIT_B then
        error "B for a tracker that is not waiting";
      endif;
      free_wbt(u.wbt);
    endif;
  end;
endruleset;

-- PROPERTIES
invariant "line resident at most once"
  forall l: line_t do
    !exists c1: loc_t do exists c2: loc_t do
      c1 < c2 & tag[c1].valid & tag[c2].valid & tag[c1].line = l & tag[c2].line = l
    endexists endexists
  endforall;

-- The residency check of the specification, with the exception of a captured
-- source entry that still waits for its destination pass
invariant "entry sits where its epoch indexes it"
  forall c: loc_t do
    tag[c].valid ->
    (key_row(tag[c].line, tag[c].epoch, bank_of(c)) = row_of(c) &
     (!transition -> tag[c].epoch = current) &
     (transition & tag[c].epoch = current ->
        (row_of(c) >= pointer | rtrk_holds_loc(bank_of(c), c))) &
     (transition & tag[c].epoch != current ->
        key_row(tag[c].line, current, bank_of(c)) < pointer))
  endforall;

invariant "line lock exclusive"
  forall l: line_t do
    (exists m: mshr_t do mshr_holds_line(m, l) endexists ? 1 : 0) +
    (exists b: wbt_t do wbt_holds_line(b, l) endexists ? 1 : 0) +
    (exists t: trk_t do rtrk_holds_line(t, l) endexists ? 1 : 0) <= 1 &
    !exists b1: wbt_t do exists b2: wbt_t do
      b1 < b2 & wbt_holds_line(b1, l) & wbt_holds_line(b2, l)
    endexists endexists &
    !(rtrk_busy_line(l) & exists b: wbt_t do wbt_holds_line(b, l) endexists)
  endforall;

invariant "location lock exclusive"
  forall c: loc_t do
    (exists m: mshr_t do mshr_holds_loc(m, c) endexists ? 1 : 0) +
    (rtrk_holds_loc(0, c) ? 1 : 0) + (rtrk_holds_loc(1, c) ? 1 : 0) <= 1
  endforall;

invariant "no dirty copy beside a writeback"
  forall b: wbt_t do
    wbt[b].state != W_FREE ->
    forall c: loc_t do
      !(tag[c].valid & tag[c].dirty & tag[c].line = wbt[b].line) |
      exists m: mshr_t do mshr[m].state = M_INVAL & mshr[m].loc = c endexists
    endforall
  endforall;

-- Once nothing is in flight for a line, a resident line holds its latest data,
-- and a clean or absent line has it in memory.
invariant "no dirty data lost"
  (dop_count = 0 & down_count = 0 & up_count = 0) ->
  forall l: line_t do
    (exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].line = l endexists) |
    (exists b: wbt_t do wbt_holds_line(b, l) endexists) |
    rtrk_busy_line(l) |
    ((forall c: loc_t do !(tag[c].valid & tag[c].line = l) endforall) -> memory[l] = reference[l]) &
    (forall c: loc_t do
       (tag[c].valid & tag[c].line = l) ->
       (data[c] = reference[l] & (tag[c].dirty | memory[l] = reference[l]))
     endforall)
  endforall;

-- Every request has completed and the transition has ended.
rule "drained"
  (forall p: port_t do port[p].count = 0 endforall) & retry_count = 0 & inq_count = 0 &
  reloc = R_DONE
==>
begin
end;

-- From every state, a state is reachable in which every request has
-- completed and the transition has ended.
liveness "every request completes and the transition ends"
  (forall p: port_t do port[p].count = 0 endforall) & retry_count = 0 & inq_count = 0 &
  reloc = R_DONE;

-- Reachability of the cases that the relocation rules are about
cover "write to a captured line acknowledged by its swap entry"
  exists i: dop_index_t do i < dop_count & dopq[i].kind = D_SWAP_WR endexists;

cover "source read fills around a merged write"
  dop_count > 0 & dopq[0].kind = D_SWAP_RD &
  (exists h: half_t do swap[dopq[0].trk].mask[h] endexists) &
  (exists h: half_t do !swap[dopq[0].trk].mask[h] endexists);

cover "write at a pending destination merges into the swap entry"
  dop_count > 0 & (dopq[0].kind = D_WR_MERGE | dopq[0].kind = D_WR_FULL) &
  pending_dest(dopq[0].loc);

cover "read at a pending destination waits for the destination write"
  dop_count > 0 & dopq[0].kind = D_RD_HIT & pending_dest(dopq[0].loc);

cover "read waits for the line lock of a tracker"
  exists i: retry_index_t do
    i < retry_count & retry[i].holder.kind = H_RTRK & retry[i].holder.on_line
  endexists;

cover "demand miss waits for the stopped row"
  exists i: retry_index_t do i < retry_count & retry[i].holder.kind = H_ROW endexists;

cover "destination pass evicts a dirty line"
  exists i: dop_index_t do
    i + 1 < dop_count & dopq[i].kind = D_VICTIM_RD & dopq[i + 1].kind = D_SWAP_RD
  endexists;

cover "line moved into a retiring-key row"
  exists t: trk_t do
    rtrk[t].state = T_MOVED & tag[rtrk[t].dest].valid & tag[rtrk[t].dest].epoch = current
  endexists;

cover "both trackers busy"
  rtrk[0].state != T_FREE & rtrk[1].state != T_FREE;

cover "dirty line resident after the epoch flip"
  reloc = R_DONE & exists c: loc_t do tag[c].valid & tag[c].dirty endexists;
