-- SIZES
const
  PORTS: 2;
  SLOTS: 2;              -- outstanding line requests of port 0, port 1 has one
  LINES: 2;
  ROWS: 2;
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

type
  port_t: 0..PORTS-1;
  slot_t: 0..SLOTS-1;
  slot_count_t: 0..SLOTS;
  line_t: scalarset(LINES);
  row_t: 0..ROWS-1;
  pointer_t: 0..ROWS;
  half_t: 0..HALVES-1;
  value_t: 0..VALUES-1;
  key_t: 0..1;
  mshr_t: 0..MSHRS-1;
  wbt_t: 0..WBTS-1;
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
    on_line: boolean;    -- line lock, otherwise location lock
    row: row_t;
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
    row: row_t;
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
  reloc_state_t: enum { R_IDLE, R_DRAIN, R_END, R_DONE };
  rtrk_state_t: enum { T_FREE, T_CAPTURED, T_MOVED };

  rtrk_t: record
    state: rtrk_state_t;
    line: line_t;
    source: row_t;
    dest: row_t;
    dirty: boolean;
    merged: boolean;
  end;

  swap_t: record
    data: line_data_t;
    mask: mask_t;
  end;

  -- DATA OPS
  dop_kind_t: enum { D_RD_HIT, D_WR_FULL, D_WR_MERGE, D_VICTIM_RD, D_MSHR_LOAD,
                     D_SWAP_MERGE, D_SOURCE_RD, D_DEST_WR };

  dop_t: record
    kind: dop_kind_t;
    row: row_t;
    port: port_t;
    slot: slot_t;
    mask: mask_t;
    data: line_data_t;
    mshr: mshr_t;
    wbt: wbt_t;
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

  outcome_t: enum { O_HIT, O_MISS, O_SWAP, O_RETRY };

  verdict_t: record
    outcome: outcome_t;
    holder: holder_t;
  end;

var
  port: array [port_t] of port_state_t;
  inq: array [0..INQ_DEPTH-1] of request_t;
  inq_count: inq_count_t;
  tag: array [row_t] of tag_t;
  data: array [row_t] of line_data_t;
  memory: array [line_t] of line_data_t;
  reference: array [line_t] of line_data_t;   -- the line as of the last committed write
  retry: array [retry_index_t] of retry_entry_t;
  retry_count: retry_count_t;
  mshr: array [mshr_t] of mshr_entry_t;
  wbt: array [wbt_t] of wbt_entry_t;
  rtrk: rtrk_t;
  swap: swap_t;
  reloc: reloc_state_t;
  transition: boolean;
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
-- Key slot A puts both lines in row 0 and slot B in row 1, so the lines collide
-- under either key and every relocation moves a line between rows.
function row_of(l: line_t; k: key_t): row_t;
begin
  return k;
end;

function select_key(l: line_t): key_t;
begin
  if transition & row_of(l, current) < pointer then
    return 1 - current;
  endif;
  return current;
end;

-- LOCKS
function mshr_holds_line(m: mshr_t; l: line_t): boolean;
begin
  return mshr[m].state != M_FREE & mshr[m].line_lock & mshr[m].line = l;
end;

function mshr_holds_row(m: mshr_t; r: row_t): boolean;
begin
  return mshr[m].state != M_FREE & mshr[m].row = r;
end;

function wbt_holds_line(w: wbt_t; l: line_t): boolean;
begin
  return wbt[w].state != W_FREE & wbt[w].line = l;
end;

function rtrk_holds_line(l: line_t): boolean;
begin
  return rtrk.state != T_FREE & rtrk.line = l;
end;

function rtrk_holds_row(r: row_t): boolean;
begin
  return (rtrk.state = T_CAPTURED & rtrk.source = r) |
         (rtrk.state = T_MOVED & rtrk.dest = r);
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
      return !mshr_holds_row(e.holder.mshr, e.holder.row);
    endif;
  case H_WBT:
    return !wbt_holds_line(e.holder.wbt, e.request.line);
  case H_RTRK:
    if e.holder.on_line then
      return !rtrk_holds_line(e.request.line);
    else
      return !rtrk_holds_row(e.holder.row);
    endif;
  case H_OLDER:
    return !older_same_line(i, e.request.line);
  case H_ROW:
    return !(reloc = R_DRAIN & pointer = e.holder.row);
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

-- LOOKUP
-- The tag pipeline is one atomic step here. Its lock checks run in the order
-- same-line retry entry, line locks, then location locks of the hit or victim.
function classify(r: request_t; position: retry_count_t): verdict_t;
var k: key_t; w: row_t; v: verdict_t;
begin
  undefine v;
  k := select_key(r.line);
  w := row_of(r.line, k);
  v.holder.row := w;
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
  if rtrk_holds_line(r.line) then
    if r.kind != RD & rtrk.state = T_CAPTURED then
      v.outcome := O_SWAP;
    else
      v.holder.kind := H_RTRK; v.holder.on_line := true;
    endif;
    return v;
  endif;

  for m: mshr_t do
    if mshr_holds_row(m, w) then
      v.holder.kind := H_MSHR; v.holder.mshr := m; v.holder.on_line := false;
      return v;
    endif;
  endfor;
  if rtrk_holds_row(w) then
    v.holder.kind := H_RTRK; v.holder.on_line := false;
    return v;
  endif;

  if tag[w].valid & tag[w].line = r.line & tag[w].epoch = k then
    v.outcome := O_HIT;
    return v;
  endif;

  if reloc = R_DRAIN & pointer = w & k = current then
    v.holder.kind := H_ROW;
    return v;
  endif;
  v.outcome := O_MISS;
  return v;
end;

function can_commit(v: verdict_t): boolean;
var w: row_t;
begin
  w := v.holder.row;
  switch v.outcome
  case O_RETRY:
    return true;
  case O_HIT, O_SWAP:
    return dop_count + DOP_RESERVE <= DOP_DEPTH;
  case O_MISS:
    return dop_count + DOP_RESERVE <= DOP_DEPTH & free_mshr_exists() &
           (!(tag[w].valid & tag[w].dirty) | free_victim_wbt_exists());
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

procedure commit(r: request_t);
var k: key_t; w: row_t; d: dop_t; v: dop_t; n: down_msg_t; m: mshr_t; b: wbt_t;
begin
  k := select_key(r.line);
  w := row_of(r.line, k);
  undefine d;
  d.port := r.port;
  d.slot := r.slot;
  d.row := w;
  d.release := false;
  mark_committed(r);
  if r.kind != RD then
    write_reference(r, d);
  endif;

  if rtrk_holds_line(r.line) then
    -- write to a line in motion before its destination pass
    rtrk.merged := true;
    d.kind := D_SWAP_MERGE;
    push_dop(d);
    return;
  endif;

  if tag[w].valid & tag[w].line = r.line & tag[w].epoch = k then
    switch r.kind
    case RD: d.kind := D_RD_HIT;
    case WP: d.kind := D_WR_MERGE; tag[w].dirty := true;
    case WF: d.kind := D_WR_FULL; tag[w].dirty := true;
    endswitch;
    push_dop(d);
    return;
  endif;

  -- miss with dirty victim, eager tag write and MSHR
  if tag[w].valid & tag[w].dirty then
    b := 0;
    assert wbt[b].state = W_FREE "victim tracker busy";
    wbt[b].state := W_STAGE;
    wbt[b].line := tag[w].line;
    undefine v;
    v.kind := D_VICTIM_RD;
    v.row := w;
    v.wbt := b;
    push_dop(v);
  endif;

  tag[w].valid := true;
  tag[w].dirty := r.kind != RD;
  tag[w].epoch := k;
  tag[w].line := r.line;

  m := 0;
  assert mshr[m].state = M_FREE "no free MSHR";
  mshr[m].line := r.line;
  mshr[m].row := w;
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

procedure free_rtrk();
begin
  undefine rtrk;
  rtrk.state := T_FREE;
  undefine swap;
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

function slots_of(p: port_t): slot_count_t;
begin
  return (p = 0) ? SLOTS : 1;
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
  for r: row_t do
    undefine tag[r];
    tag[r].valid := false;
    for h: half_t do data[r][h] := 0; endfor;
  endfor;
  for l: line_t do
    for h: half_t do memory[l][h] := 0; reference[l][h] := 0; endfor;
  endfor;
  undefine retry;
  retry_count := 0;
  for m: mshr_t do free_mshr(m); endfor;
  for b: wbt_t do free_wbt(b); endfor;
  free_rtrk();
  reloc := R_IDLE;
  transition := false;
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
    issued < REQUESTS & port[p].count < slots_of(p) & inq_count < INQ_DEPTH & h = 0
  ==>
  var s: slot_t; r: request_t;
  begin
    s := (port[p].head + port[p].count) % slots_of(p);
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
    port[p].head := (port[p].head + 1) % slots_of(p);
    port[p].count := port[p].count - 1;
  end;
endruleset;

-- TAG PIPELINE
-- Admission reserves a retry slot for every new request, as S0 does.
rule "lookup new request"
  inq_count > 0 & retry_count < RETRY_DEPTH & can_commit(classify(inq[0], RETRY_DEPTH))
==>
var r: request_t; v: verdict_t;
begin
  r := inq[0];
  v := classify(r, RETRY_DEPTH);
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
    commit(r);
  endif;
end;

ruleset i: retry_index_t do
  rule "replay"
    i < retry_count & entry_ready(i) &
    !(exists j: retry_index_t do j < i & entry_ready(j) endexists) &
    can_commit(classify(retry[i].request, i))
  ==>
  var r: request_t; v: verdict_t;
  begin
    r := retry[i].request;
    v := classify(r, i);
    if v.outcome = O_RETRY then
      retry[i].holder := v.holder;
    else
      remove_retry(i);
      commit(r);
    endif;
  end;
endruleset;

-- MSHR-issued invalidate pass after a failed fill
ruleset m: mshr_t do
  rule "invalidate pass"
    mshr[m].state = M_INVAL
  ==>
  begin
    alias t: tag[mshr[m].row] do
      assert t.valid & t.line = mshr[m].line "failed fill finds another line at its location";
      undefine t;
      t.valid := false;
    endalias;
    free_mshr(m);
  end;
endruleset;

-- DATA PIPELINE
rule "data op"
  dop_count > 0
==>
var d: dop_t; n: down_msg_t; e: dop_t;
begin
  d := dopq[0];
  pop_dop();
  switch d.kind
  case D_RD_HIT:
    respond(d.port, d.slot, true, false, data[d.row]);

  case D_WR_FULL, D_WR_MERGE:
    for h: half_t do
      if d.mask[h] then data[d.row][h] := d.data[h]; endif;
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
    n.data := data[d.row];
    push_down(n);
    wbt[d.wbt].state := W_WAIT_B;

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

  case D_SWAP_MERGE:
    if rtrk.state = T_FREE then
      error "swap-buffer merge without a line in motion";
    endif;
    for h: half_t do
      if d.mask[h] then swap.mask[h] := true; swap.data[h] := d.data[h]; endif;
    endfor;
    respond(d.port, d.slot, false, false, d.data);

  case D_SOURCE_RD:
    if rtrk.state != T_MOVED then
      error "source read before the destination pass";
    endif;
    for h: half_t do
      if !swap.mask[h] then swap.data[h] := data[d.row][h]; endif;
    endfor;
    -- the destination write reuses the entry the source read frees
    undefine e;
    e.kind := D_DEST_WR;
    e.row := rtrk.dest;
    push_dop(e);

  case D_DEST_WR:
    if rtrk.state != T_MOVED then
      error "destination write without a line in motion";
    endif;
    data[d.row] := swap.data;
    free_rtrk();
  endswitch;
end;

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
      data[mm.row] := f;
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
rule "start transition"
  reloc = R_IDLE
==>
begin
  transition := true;
  pointer := 0;
  reloc := R_DRAIN;
end;

rule "capture row"
  reloc = R_DRAIN & rtrk.state = T_FREE &
  !exists m: mshr_t do mshr_holds_row(m, pointer) endexists
==>
begin
  alias t: tag[pointer] do
    if t.valid & t.epoch = current then
      rtrk.state := T_CAPTURED;
      rtrk.line := t.line;
      rtrk.source := pointer;
      rtrk.dirty := t.dirty;
      rtrk.merged := false;
      for h: half_t do swap.mask[h] := false; endfor;
    endif;
  endalias;
  pointer := pointer + 1;
  if pointer = ROWS then
    reloc := R_END;
  endif;
end;

-- The transition ends once the last line in motion has landed, so the next
-- key never indexes an entry that still carries the retiring epoch.
rule "end transition"
  reloc = R_END & rtrk.state = T_FREE
==>
begin
  current := 1 - current;
  transition := false;
  pointer := 0;
  reloc := R_DONE;
end;

rule "destination pass"
  rtrk.state = T_CAPTURED &
  dop_count + DOP_RESERVE <= DOP_DEPTH &
  !exists m: mshr_t do mshr_holds_row(m, row_of(rtrk.line, select_key(rtrk.line))) endexists &
  !(tag[row_of(rtrk.line, select_key(rtrk.line))].valid &
    tag[row_of(rtrk.line, select_key(rtrk.line))].dirty &
    !free_victim_wbt_exists())
==>
var k: key_t; w: row_t; v: dop_t; s: dop_t;
begin
  k := select_key(rtrk.line);
  w := row_of(rtrk.line, k);
  assert k != current & w != rtrk.source "destination pass under the old key";
  assert tag[rtrk.source].valid & tag[rtrk.source].line = rtrk.line "source entry lost";

  if tag[w].valid & tag[w].dirty then
    assert wbt[0].state = W_FREE "victim tracker busy";
    wbt[0].state := W_STAGE;
    wbt[0].line := tag[w].line;
    undefine v;
    v.kind := D_VICTIM_RD;
    v.row := w;
    v.wbt := 0;
    push_dop(v);
  endif;

  tag[w].valid := true;
  tag[w].dirty := rtrk.dirty | rtrk.merged;
  tag[w].epoch := k;
  tag[w].line := rtrk.line;
  undefine tag[rtrk.source];
  tag[rtrk.source].valid := false;

  undefine s;
  s.kind := D_SOURCE_RD;
  s.row := rtrk.source;
  push_dop(s);
  rtrk.dest := w;
  rtrk.state := T_MOVED;
end;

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
    !exists r1: row_t do exists r2: row_t do
      r1 < r2 & tag[r1].valid & tag[r2].valid & tag[r1].line = l & tag[r2].line = l
    endexists endexists
  endforall;

invariant "entry sits where its epoch indexes it"
  forall r: row_t do
    tag[r].valid -> (row_of(tag[r].line, tag[r].epoch) = r &
                     (transition | tag[r].epoch = current))
  endforall;

invariant "line lock exclusive"
  forall l: line_t do
    (exists m: mshr_t do mshr_holds_line(m, l) endexists ? 1 : 0) +
    (exists b: wbt_t do wbt_holds_line(b, l) endexists ? 1 : 0) +
    (rtrk_holds_line(l) ? 1 : 0) <= 1 &
    !exists b1: wbt_t do exists b2: wbt_t do
      b1 < b2 & wbt_holds_line(b1, l) & wbt_holds_line(b2, l)
    endexists endexists
  endforall;

invariant "location lock exclusive"
  forall r: row_t do
    !(rtrk_holds_row(r) & exists m: mshr_t do mshr_holds_row(m, r) endexists)
  endforall;

invariant "no dirty copy beside a writeback"
  forall b: wbt_t do
    wbt[b].state != W_FREE ->
    forall r: row_t do
      !(tag[r].valid & tag[r].dirty & tag[r].line = wbt[b].line) |
      exists m: mshr_t do mshr[m].state = M_INVAL & mshr[m].row = r endexists
    endforall
  endforall;

-- Once nothing is in flight for a line, a resident line holds its latest data,
-- and a clean or absent line has it in memory.
invariant "no dirty data lost"
  (dop_count = 0 & down_count = 0 & up_count = 0) ->
  forall l: line_t do
    (exists m: mshr_t do mshr[m].state != M_FREE & mshr[m].line = l endexists) |
    (exists b: wbt_t do wbt_holds_line(b, l) endexists) |
    rtrk_holds_line(l) |
    ((forall r: row_t do !(tag[r].valid & tag[r].line = l) endforall) -> memory[l] = reference[l]) &
    (forall r: row_t do
       (tag[r].valid & tag[r].line = l) ->
       (data[r] = reference[l] & (tag[r].dirty | memory[l] = reference[l]))
     endforall)
  endforall;

liveness "every request completes"
  (forall p: port_t do port[p].count = 0 endforall) & retry_count = 0 & inq_count = 0;
