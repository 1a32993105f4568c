-- Pass pipeline of two tenants, cycle by cycle, with the update stream and
-- the software that drives it.

-- The switches after CHECK_DRAIN each replace one rule of the engine or of
-- software with the obvious shortcut. Every one of them but
-- PASS_AFTER_FENCE must make the model fail.
const
  TENANTS: 2;
  KEYS: 2;
  ROWS: 3;
  STAMPS: 3;
  QUEUE: 4;
  WEIGHT_MAX: 2;
  CHECK_DRAIN: true;        -- the three-key run checks safety only

  FENCE_EARLY: false;       -- fence taken while the slot ahead of it waits
  COUNT_LAG: false;         -- counts a cycle late, without the same-cycle terms
  INPLACE_CHAINED: false;   -- in-place rewrite of a row of a two-row chain
  POLL_PENDING: false;      -- software polls the pending bit
  PASS_AFTER_FENCE: false;  -- first pass of the fence cycle joins the new generation

type
  tenant_t: 0..TENANTS - 1;       -- weights differ, so tenants are not symmetric
  key_id_t: scalarset(KEYS);
  row_t: scalarset(ROWS);
  stamp_t: scalarset(STAMPS);
  epoch_t: 0..1;
  len_t: 0..2;
  count_t: 0..KEYS;
  weight_t: 1..WEIGHT_MAX;
  credit_t: 0..WEIGHT_MAX;
  done_t: 0..3;
  waited_t: 0..WEIGHT_MAX * (TENANTS - 1) + TENANTS;
  queue_index_t: 0..QUEUE - 1;
  queue_count_t: 0..QUEUE;
  list_index_t: 0..KEYS - 1;
  op_t: enum { RowWrite, IndexWrite, Fence, Flip };

  chain_t: record
    len: len_t;           -- 0 for an entry that is not valid
    row: row_t;
    second: row_t;
    stamp: stamp_t;
  end;

  command_t: record
    op: op_t;
    tenant: tenant_t;
    row: row_t;           -- ROW_WRITE
    stamp: stamp_t;       -- ROW_WRITE
    chain: chain_t;       -- INDEX_WRITE
    epoch: epoch_t;       -- INDEX_WRITE
  end;

  list_t: record
    count: count_t;
    keys: array[list_index_t] of key_id_t;
  end;

  tenant_state_t: record
    weight: weight_t;
    credit: credit_t;
    waited: waited_t;
    active: epoch_t;
    gen: epoch_t;
    inflight: array[epoch_t] of count_t;
    fence_pending: boolean;
    flip_pending: boolean;
    fence_done: done_t;
    flip_done: done_t;
    index: array[epoch_t] of chain_t;
    wait_list: list_t;
    ready_list: list_t;
  end;

  key_state_t: enum { Idle, Waiting, Recirculating, InFlight };

  key_t: record
    state: key_state_t;
    tenant: tenant_t;
    gen: epoch_t;
    fenced: boolean;      -- first pass came before the pending fence
    epoch: epoch_t;       -- from KS to IX only
    left: len_t;          -- rows still to read, from IX on
    row: row_t;
    second: row_t;
    stamp: stamp_t;
  end;

  slot_kind_t: enum { Empty, First, Next, Update };

  slot_t: record
    kind: slot_kind_t;
    key: key_id_t;
    last: boolean;        -- set at BK
    command: command_t;
  end;

  row_state_t: record
    used: boolean;        -- allocated by software
    tenant: tenant_t;
    stamp: stamp_t;       -- contents, as written at BK
  end;

  software_state_t: enum { Quiet, FenceWait, FlipWait };

  software_t: record
    state: software_state_t;
    epoch: epoch_t;
    current: chain_t;
    release: chain_t;
    sent: done_t;
    target: done_t;
  end;

-- SC1, KS0 and KS1 are one stage (ks) here, and BK1, CM0 to CM2, RS0 and RB0
-- are one (rb), because they only delay a pass. IX to BK stays two stages.
var
  tenants: array[tenant_t] of tenant_state_t;
  keys: array[key_id_t] of key_t;
  rows: array[row_t] of row_state_t;
  ks: slot_t;
  ix: slot_t;
  ix1: slot_t;
  bk: slot_t;
  rb: slot_t;
  queue: array[queue_index_t] of command_t;
  queued: queue_count_t;
  gap_wait: boolean;
  last: tenant_t;
  software: array[tenant_t] of software_t;

-- HELPERS
function is_control(op: op_t): boolean;
begin
  return op = Fence | op = Flip;
end;

function chain_has(c: chain_t; s: stamp_t): boolean;
begin
  return c.len > 0 & c.stamp = s;
end;

function command_has(c: command_t; s: stamp_t): boolean;
begin
  if c.op = RowWrite then
    return c.stamp = s;
  endif;
  if c.op = IndexWrite then
    return chain_has(c.chain, s);
  endif;
  return false;
end;

function slot_has(l: slot_t; s: stamp_t): boolean;
begin
  return l.kind = Update & command_has(l.command, s);
end;

function stamp_in_use(s: stamp_t): boolean;
begin
  for r: row_t do
    if !isundefined(rows[r].stamp) & rows[r].stamp = s then return true; endif;
  endfor;
  for t: tenant_t do
    for e: epoch_t do
      if chain_has(tenants[t].index[e], s) then return true; endif;
    endfor;
    if chain_has(software[t].current, s) | chain_has(software[t].release, s) then
      return true;
    endif;
  endfor;
  for k: key_id_t do
    if !isundefined(keys[k].stamp) & keys[k].stamp = s then return true; endif;
  endfor;
  for i: queue_index_t do
    if i < queued & command_has(queue[i], s) then return true; endif;
  endfor;
  return slot_has(ks, s) | slot_has(ix, s) | slot_has(ix1, s) | slot_has(bk, s) | slot_has(rb, s);
end;

-- Unused stamps are interchangeable, so the first one found is taken
function stamp_free(): boolean;
begin
  for s: stamp_t do
    if !stamp_in_use(s) then return true; endif;
  endfor;
  return false;
end;

function fresh_stamp(): stamp_t;
begin
  for s: stamp_t do
    if !stamp_in_use(s) then return s; endif;
  endfor;
  error "no free stamp";
end;

function empty_slot(): slot_t;
var
  l: slot_t;
begin
  undefine l;
  l.kind := Empty;
  return l;
end;

function no_chain(): chain_t;
var
  c: chain_t;
begin
  undefine c;
  c.len := 0;
  return c;
end;

procedure list_push(var l: list_t; k: key_id_t);
begin
  assert l.count < KEYS "list overflow";
  l.keys[l.count] := k;
  l.count := l.count + 1;
end;

function list_head(l: list_t): key_id_t;
begin
  return l.keys[0];
end;

procedure list_pop(var l: list_t);
begin
  for i: list_index_t do
    if i + 1 < l.count then
      l.keys[i] := l.keys[i + 1];
    else
      undefine l.keys[i];
    endif;
  endfor;
  l.count := l.count - 1;
end;

-- First pass still between SC and BK, so behind whatever is at BK now
function behind_bank(k: key_id_t): boolean;
begin
  return (ks.kind = First & ks.key = k)
       | (ix.kind = First & ix.key = k)
       | (ix1.kind = First & ix1.key = k);
end;

function holds(l: slot_t; k: key_id_t): 0..1;
begin
  if (l.kind = First | l.kind = Next) & l.key = k then
    return 1;
  endif;
  return 0;
end;

function in_pipeline(k: key_id_t): boolean;
begin
  return keys[k].state = InFlight | keys[k].state = Recirculating;
end;

function keys_of(t: tenant_t; g: epoch_t): count_t;
var
  n: count_t;
begin
  n := 0;
  for k: key_id_t do
    if in_pipeline(k) & keys[k].tenant = t & keys[k].gen = g then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function eligible(t: tenant_t): boolean;
begin
  return tenants[t].ready_list.count > 0
       | (tenants[t].wait_list.count > 0 & !tenants[t].flip_pending);
end;

-- UPDATE STREAM
procedure push_command(c: command_t);
begin
  assert queued < QUEUE "update stream overflow";
  queue[queued] := c;
  queued := queued + 1;
end;

procedure push_row(t: tenant_t; r: row_t; s: stamp_t);
var
  c: command_t;
begin
  undefine c;
  c.op := RowWrite;
  c.tenant := t;
  c.row := r;
  c.stamp := s;
  push_command(c);
end;

procedure push_index(t: tenant_t; e: epoch_t; n: chain_t);
var
  c: command_t;
begin
  undefine c;
  c.op := IndexWrite;
  c.tenant := t;
  c.chain := n;
  c.epoch := e;
  push_command(c);
end;

procedure push_plain(op: op_t; t: tenant_t);
var
  c: command_t;
begin
  undefine c;
  c.op := op;
  c.tenant := t;
  push_command(c);
end;

procedure remove_command(at: queue_index_t);
begin
  for i: queue_index_t do
    if i >= at & i + 1 < queued then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  undefine queue[queued - 1];
  queued := queued - 1;
end;

-- ROW OWNERSHIP
procedure allocate(t: tenant_t; r: row_t);
begin
  rows[r].used := true;
  rows[r].tenant := t;
end;

procedure release_row(r: row_t);
begin
  rows[r].used := false;
  undefine rows[r].tenant;
  undefine rows[r].stamp;
end;

procedure release_chain(c: chain_t);
begin
  if c.len > 0 then
    release_row(c.row);
  endif;
  if c.len = 2 then
    release_row(c.second);
  endif;
end;

-- Software only compares counts with its own, so both move back to zero
-- whenever nothing is outstanding. This keeps the counters from multiplying
-- the state space.
procedure settle_fence_count(t: tenant_t);
begin
  if software[t].state = Quiet & tenants[t].fence_done = software[t].sent then
    tenants[t].fence_done := 0;
    software[t].sent := 0;
  endif;
end;

-- BK: BUCKET ROWS
procedure bank_stage(hit: boolean);
var
  k: key_id_t;
  r: row_t;
begin
  switch bk.kind
  case First, Next:
    k := bk.key;
    if keys[k].left = 0 then
      bk.last := true;
    else
      r := keys[k].row;
      assert rows[r].used "key reads a released row";
      assert rows[r].tenant = keys[k].tenant "key reads a row of another tenant";
      assert !isundefined(rows[r].stamp) & rows[r].stamp = keys[k].stamp
        "key reads a row of another rule-set version";
      if hit | keys[k].left = 1 then
        bk.last := true;
        keys[k].left := 0;
        undefine keys[k].row;
        undefine keys[k].second;
        undefine keys[k].stamp;
      else
        bk.last := false;
        keys[k].left := 1;
        keys[k].row := keys[k].second;
        undefine keys[k].second;
      endif;
    endif;

  case Update:
    if bk.command.op = RowWrite then
      r := bk.command.row;
      for k: key_id_t do
        if in_pipeline(k) & !behind_bank(k) then
          if keys[k].left > 0 then
            assert keys[k].row != r "row rewritten while a chained key still has to read it";
          endif;
        endif;
      endfor;
      rows[r].stamp := bk.command.stamp;
    endif;
    bk := empty_slot();

  else
  endswitch;
end;

-- IX: INDEX
procedure index_stage();
var
  k: key_id_t;
  t: tenant_t;
  e: chain_t;
begin
  switch ix.kind
  case First:
    k := ix.key;
    t := keys[k].tenant;
    assert keys[k].epoch = tenants[t].active "first pass reads the index of an inactive epoch";
    e := tenants[t].index[keys[k].epoch];
    undefine keys[k].epoch;
    keys[k].left := e.len;
    if e.len > 0 then
      keys[k].row := e.row;
      keys[k].stamp := e.stamp;
    endif;
    if e.len = 2 then
      keys[k].second := e.second;
    endif;

  case Update:
    switch ix.command.op
    case IndexWrite:
      tenants[ix.command.tenant].index[ix.command.epoch] := ix.command.chain;
      ix := empty_slot();
    else
    endswitch;

  else
  endswitch;
end;

-- KS: TENANT CONFIGURATION
procedure select_stage();
var
  k: key_id_t;
  t: tenant_t;
begin
  if ks.kind = First then
    k := ks.key;
    t := keys[k].tenant;
    keys[k].epoch := tenants[t].active;
    if COUNT_LAG then
      tenants[t].inflight[keys[k].gen] := tenants[t].inflight[keys[k].gen] + 1;
    endif;
  endif;
end;

-- SC: GRANT
procedure schedule(var grant: slot_t; var first_now: array[tenant_t] of boolean);
var
  update: boolean;
  any_candidate: boolean;
  any_eligible: boolean;
  picked: boolean;
  pick: tenant_t;
  k: key_id_t;
  bound: 0..WEIGHT_MAX * TENANTS + TENANTS;
  ready: array[tenant_t] of boolean;
begin
  for t: tenant_t do
    ready[t] := eligible(t);
  endfor;

  grant := empty_slot();
  update := queued > 0 & !is_control(queue[0].op) & !gap_wait;
  gap_wait := update;
  picked := false;

  if update then
    grant.kind := Update;
    grant.command := queue[0];
    remove_command(0);
  else
    any_candidate := false;
    any_eligible := false;
    for t: tenant_t do
      if eligible(t) then
        any_eligible := true;
        if tenants[t].credit > 0 then any_candidate := true; endif;
      endif;
    endfor;

    if any_eligible then
      if !any_candidate then
        for t: tenant_t do
          tenants[t].credit := tenants[t].weight;
        endfor;
      endif;

      -- Round robin: the first eligible tenant with credit after the last grant
      for t: tenant_t do
        if !picked & eligible(t) & tenants[t].credit > 0
           & (isundefined(last) | t != last) then
          pick := t;
          picked := true;
        endif;
      endfor;
      if !picked then
        pick := last;
        picked := true;
      endif;
      assert eligible(pick) & tenants[pick].credit > 0 "scheduler picks a tenant that cannot go";

      tenants[pick].credit := tenants[pick].credit - 1;
      last := pick;

      if tenants[pick].ready_list.count > 0 then
        k := list_head(tenants[pick].ready_list);
        list_pop(tenants[pick].ready_list);
        assert keys[k].state = Recirculating "ready list holds a key that is not between passes";
        keys[k].state := InFlight;
        grant.kind := Next;
        grant.key := k;
      else
        k := list_head(tenants[pick].wait_list);
        list_pop(tenants[pick].wait_list);
        assert keys[k].state = Waiting "wait list holds a key that is not waiting";
        keys[k].state := InFlight;
        keys[k].gen := tenants[pick].gen;
        keys[k].fenced := false;
        if !COUNT_LAG then
          tenants[pick].inflight[keys[k].gen] := tenants[pick].inflight[keys[k].gen] + 1;
        endif;
        first_now[pick] := true;
        grant.kind := First;
        grant.key := k;
      endif;
    endif;
  endif;

  -- Service bound, update slots excluded
  for t: tenant_t do
    if !ready[t] | (picked & pick = t) then
      tenants[t].waited := 0;
    elsif !update then
      bound := TENANTS - 2;
      for u: tenant_t do
        if u != t then bound := bound + tenants[u].weight; endif;
      endfor;
      assert tenants[t].waited < bound "backlogged tenant waits past the service bound";
      tenants[t].waited := tenants[t].waited + 1;
    endif;
  endfor;
end;

-- FENCE AND FLIP
procedure take_control(grant: slot_t;
                       var fence_now: array[tenant_t] of boolean;
                       var flip_now: array[tenant_t] of boolean);
var
  at: queue_index_t;
  found: boolean;
  t: tenant_t;
begin
  found := false;
  if queued > 0 & is_control(queue[0].op) then
    at := 0;
    found := true;
  elsif FENCE_EARLY & queued > 1 & queue[1].op = Fence then
    at := 1;
    found := true;
  endif;

  if found then
    t := queue[at].tenant;
    if queue[at].op = Fence & !tenants[t].fence_pending then
      for k: key_id_t do
        if in_pipeline(k) & keys[k].tenant = t then
          if !(PASS_AFTER_FENCE & grant.kind = First & grant.key = k) then
            keys[k].fenced := true;
          endif;
        endif;
      endfor;
      tenants[t].gen := 1 - tenants[t].gen;
      tenants[t].fence_pending := true;
      fence_now[t] := true;
      remove_command(at);
    elsif queue[at].op = Flip & !tenants[t].flip_pending then
      tenants[t].flip_pending := true;
      flip_now[t] := true;
      remove_command(at);
    endif;
  endif;
end;

-- RB: DONE OR NEXT PASS
procedure result_stage();
var
  k: key_id_t;
  t: tenant_t;
begin
  if rb.kind = First | rb.kind = Next then
    k := rb.key;
    t := keys[k].tenant;
    if rb.last then
      assert tenants[t].inflight[keys[k].gen] > 0 "in-flight count underflow";
      tenants[t].inflight[keys[k].gen] := tenants[t].inflight[keys[k].gen] - 1;
      undefine keys[k];
      keys[k].state := Idle;
    else
      keys[k].state := Recirculating;
      list_push(tenants[t].ready_list, k);
    endif;
  endif;
end;

procedure complete_commands(counts: array[tenant_t] of array[epoch_t] of count_t;
                            first_now: array[tenant_t] of boolean;
                            fence_now: array[tenant_t] of boolean;
                            flip_now: array[tenant_t] of boolean);
var
  same_cycle: boolean;
begin
  for t: tenant_t do
    same_cycle := COUNT_LAG & first_now[t];

    if tenants[t].fence_pending & counts[t][1 - tenants[t].gen] = 0
       & !(same_cycle & fence_now[t]) then
      for k: key_id_t do
        assert !(in_pipeline(k) & keys[k].tenant = t & keys[k].fenced)
          "fence completes before an earlier first pass of its tenant finished";
      endfor;
      tenants[t].fence_pending := false;
      tenants[t].fence_done := (tenants[t].fence_done + 1) % 4;
      settle_fence_count(t);
    endif;

    if tenants[t].flip_pending & counts[t][0] = 0 & counts[t][1] = 0
       & !(same_cycle & flip_now[t]) then
      for k: key_id_t do
        assert !(in_pipeline(k) & keys[k].tenant = t)
          "flip completes with a key of its tenant in the pipeline";
      endfor;
      tenants[t].active := 1 - tenants[t].active;
      tenants[t].flip_pending := false;
      tenants[t].flip_done := (tenants[t].flip_done + 1) % 4;
    endif;
  endfor;
end;

-- ONE CLOCK CYCLE
-- Stages act on the state at the start of the cycle where it matters: the
-- ROW_WRITE check runs before the grant, and the ready list append at RB and
-- the key admission come after it, so both are seen one cycle later.
procedure cycle(hit: boolean);
var
  counts: array[tenant_t] of array[epoch_t] of count_t;
  first_now: array[tenant_t] of boolean;
  fence_now: array[tenant_t] of boolean;
  flip_now: array[tenant_t] of boolean;
  grant: slot_t;
  k: key_id_t;
  t: tenant_t;
begin
  for u: tenant_t do
    counts[u] := tenants[u].inflight;
    first_now[u] := false;
    fence_now[u] := false;
    flip_now[u] := false;
  endfor;

  bank_stage(hit);
  index_stage();
  select_stage();
  schedule(grant, first_now);
  take_control(grant, fence_now, flip_now);

  if PASS_AFTER_FENCE & grant.kind = First then
    k := grant.key;
    t := keys[k].tenant;
    if fence_now[t] then
      tenants[t].inflight[keys[k].gen] := tenants[t].inflight[keys[k].gen] - 1;
      keys[k].gen := tenants[t].gen;
      tenants[t].inflight[keys[k].gen] := tenants[t].inflight[keys[k].gen] + 1;
    endif;
  endif;

  result_stage();

  rb := bk;
  bk := ix1;
  ix1 := ix;
  ix := ks;
  ks := grant;

  if !COUNT_LAG then
    for u: tenant_t do
      counts[u] := tenants[u].inflight;
    endfor;
  endif;
  complete_commands(counts, first_now, fence_now, flip_now);
end;

-- CLOCK
-- Idle keys are interchangeable, so the first one found is admitted. A hit
-- only makes a difference to a key at BK with two rows to go.
function hit_matters(): boolean;
begin
  return (bk.kind = First | bk.kind = Next) & keys[bk.key].left = 2;
end;

function idle_key(): boolean;
begin
  for k: key_id_t do
    if keys[k].state = Idle then return true; endif;
  endfor;
  return false;
end;

procedure admit(t: tenant_t);
var
  done: boolean;
begin
  done := false;
  for k: key_id_t do
    if !done & keys[k].state = Idle then
      keys[k].state := Waiting;
      keys[k].tenant := t;
      list_push(tenants[t].wait_list, k);
      done := true;
    endif;
  endfor;
end;

ruleset hit: boolean do

  rule "cycle"
    !hit | hit_matters()
  ==>
  begin
    cycle(hit);
  end;

  ruleset t: tenant_t do
    rule "cycle with a key admitted"
      (!hit | hit_matters()) & idle_key()
    ==>
    begin
      cycle(hit);
      admit(t);
    end;
  endruleset;

endruleset;

-- SOFTWARE
-- Tenant 0 swaps, flips, rewrites in place and sends fences of its own.
-- Tenant 1 only swaps. In-place rewrites and lone fences start from an empty
-- stream to keep their timing from multiplying the state space.
ruleset t: tenant_t do

  ruleset a: row_t; b: row_t do

    rule "software swaps in a two-row chain and fences"
      software[t].state = Quiet & a != b & !rows[a].used & !rows[b].used
      & queued + 4 <= QUEUE & stamp_free()
    ==>
    var
      c: chain_t;
      s: stamp_t;
    begin
      s := fresh_stamp();
      c.len := 2;
      c.row := a;
      c.second := b;
      c.stamp := s;
      allocate(t, a);
      allocate(t, b);
      push_row(t, a, s);
      push_row(t, b, s);
      push_index(t, software[t].epoch, c);
      push_plain(Fence, t);
      software[t].sent := software[t].sent + 1;
      software[t].target := software[t].sent;
      software[t].release := software[t].current;
      software[t].current := c;
      software[t].state := FenceWait;
    end;

    rule "software fills the inactive epoch with a two-row chain and flips"
      t = 0 & software[t].state = Quiet & a != b & !rows[a].used & !rows[b].used
      & queued + 4 <= QUEUE & stamp_free()
    ==>
    var
      c: chain_t;
      s: stamp_t;
    begin
      s := fresh_stamp();
      c.len := 2;
      c.row := a;
      c.second := b;
      c.stamp := s;
      allocate(t, a);
      allocate(t, b);
      push_row(t, a, s);
      push_row(t, b, s);
      push_index(t, 1 - software[t].epoch, c);
      push_plain(Flip, t);
      software[t].target := (tenants[t].flip_done + 1) % 4;
      software[t].release := software[t].current;
      software[t].current := c;
      software[t].state := FlipWait;
    end;

  endruleset;

  ruleset a: row_t do

    rule "software swaps in a one-row chain and fences"
      software[t].state = Quiet & !rows[a].used
      & queued + 3 <= QUEUE & stamp_free()
    ==>
    var
      c: chain_t;
      s: stamp_t;
    begin
      s := fresh_stamp();
      undefine c;
      c.len := 1;
      c.row := a;
      c.stamp := s;
      allocate(t, a);
      push_row(t, a, s);
      push_index(t, software[t].epoch, c);
      push_plain(Fence, t);
      software[t].sent := software[t].sent + 1;
      software[t].target := software[t].sent;
      software[t].release := software[t].current;
      software[t].current := c;
      software[t].state := FenceWait;
    end;

    rule "software fills the inactive epoch with a one-row chain and flips"
      t = 0 & software[t].state = Quiet & !rows[a].used
      & queued + 3 <= QUEUE & stamp_free()
    ==>
    var
      c: chain_t;
      s: stamp_t;
    begin
      s := fresh_stamp();
      undefine c;
      c.len := 1;
      c.row := a;
      c.stamp := s;
      allocate(t, a);
      push_row(t, a, s);
      push_index(t, 1 - software[t].epoch, c);
      push_plain(Flip, t);
      software[t].target := (tenants[t].flip_done + 1) % 4;
      software[t].release := software[t].current;
      software[t].current := c;
      software[t].state := FlipWait;
    end;

  endruleset;

  rule "software rewrites its one-row chain in place"
    t = 0 & software[t].state = Quiet & software[t].current.len = 1 & queued = 0
  ==>
  begin
    push_row(t, software[t].current.row, software[t].current.stamp);
  end;

  rule "software rewrites a row of its two-row chain in place"
    INPLACE_CHAINED & t = 0 & software[t].state = Quiet & software[t].current.len = 2 & queued = 0
  ==>
  begin
    push_row(t, software[t].current.second, software[t].current.stamp);
  end;

  rule "software sends a fence of its own"
    t = 0 & software[t].state = Quiet & software[t].sent = 0 & queued = 0
  ==>
  begin
    push_plain(Fence, t);
    software[t].sent := 1;
  end;

  rule "software sees its fence in DONE_COUNT"
    software[t].state = FenceWait
    & (POLL_PENDING ? !tenants[t].fence_pending
                    : tenants[t].fence_done = software[t].target)
  ==>
  begin
    release_chain(software[t].release);
    software[t].release := no_chain();
    undefine software[t].target;
    software[t].state := Quiet;
    settle_fence_count(t);
  end;

  rule "software sees its flip in DONE_COUNT"
    software[t].state = FlipWait
    & (POLL_PENDING ? !tenants[t].flip_pending
                    : tenants[t].flip_done = software[t].target)
  ==>
  begin
    release_chain(software[t].release);
    software[t].release := no_chain();
    tenants[t].index[software[t].epoch] := no_chain();
    software[t].epoch := 1 - software[t].epoch;
    if tenants[t].flip_done = software[t].target then
      tenants[t].flip_done := 0;
    endif;
    undefine software[t].target;
    software[t].state := Quiet;
  end;

endruleset;

-- START
-- Tenant 0 (weight 1) starts with a one-row chain in epoch 0. Tenant 1
-- (weight 2) starts with no valid index entry, so its keys end at IX.
startstate
var
  placed: boolean;
begin
  undefine tenants;
  undefine keys;
  undefine rows;
  undefine software;
  undefine last;
  undefine queue;

  for r: row_t do
    rows[r].used := false;
  endfor;
  for k: key_id_t do
    keys[k].state := Idle;
  endfor;
  ks := empty_slot();
  ix := empty_slot();
  ix1 := empty_slot();
  bk := empty_slot();
  rb := empty_slot();
  queued := 0;
  gap_wait := false;

  for t: tenant_t do
    tenants[t].weight := (t = 0 ? 1 : WEIGHT_MAX);
    tenants[t].credit := 0;
    tenants[t].waited := 0;
    tenants[t].active := 0;
    tenants[t].gen := 0;
    tenants[t].inflight[0] := 0;
    tenants[t].inflight[1] := 0;
    tenants[t].fence_pending := false;
    tenants[t].flip_pending := false;
    tenants[t].fence_done := 0;
    tenants[t].flip_done := 0;
    tenants[t].wait_list.count := 0;
    tenants[t].ready_list.count := 0;
    tenants[t].index[0] := no_chain();
    tenants[t].index[1] := no_chain();
    software[t].state := Quiet;
    software[t].epoch := 0;
    software[t].current := no_chain();
    software[t].release := no_chain();
    software[t].sent := 0;
  endfor;

  placed := false;
  for r: row_t do
    if !placed then
      allocate(0, r);
      rows[r].stamp := fresh_stamp();
      tenants[0].index[0].len := 1;
      tenants[0].index[0].row := r;
      tenants[0].index[0].stamp := rows[r].stamp;
      software[0].current := tenants[0].index[0];
      placed := true;
    endif;
  endfor;
end;

-- PROPERTIES
invariant "a key never has a released or foreign row left to read"
  forall k: key_id_t do
    (in_pipeline(k) & !isundefined(keys[k].left) & keys[k].left > 0)
    -> (rows[keys[k].row].used & rows[keys[k].row].tenant = keys[k].tenant
        & (keys[k].left = 2
           -> (rows[keys[k].second].used & rows[keys[k].second].tenant = keys[k].tenant)))
  endforall;

invariant "every waiting key is on its tenant's wait list exactly once"
  forall k: key_id_t do
    keys[k].state = Waiting
    -> (exists i: list_index_t do
          i < tenants[keys[k].tenant].wait_list.count & tenants[keys[k].tenant].wait_list.keys[i] = k
        endexists)
  endforall;

invariant "every key between passes is on its tenant's ready list"
  forall k: key_id_t do
    keys[k].state = Recirculating
    -> (exists i: list_index_t do
          i < tenants[keys[k].tenant].ready_list.count & tenants[keys[k].tenant].ready_list.keys[i] = k
        endexists)
  endforall;

invariant "every key in flight holds exactly one pipeline slot"
  forall k: key_id_t do
    keys[k].state = InFlight
    -> (holds(ks, k) + holds(ix, k) + holds(ix1, k) + holds(bk, k) + holds(rb, k)) = 1
  endforall;

invariant "lists hold no key twice and only keys of their tenant"
  forall t: tenant_t do
    (tenants[t].wait_list.count + tenants[t].ready_list.count <= KEYS)
    & (forall i: list_index_t do
         (i < tenants[t].wait_list.count
          -> (keys[tenants[t].wait_list.keys[i]].state = Waiting
              & keys[tenants[t].wait_list.keys[i]].tenant = t))
         & (i < tenants[t].ready_list.count
          -> (keys[tenants[t].ready_list.keys[i]].state = Recirculating
              & keys[tenants[t].ready_list.keys[i]].tenant = t))
       endforall)
  endforall;

invariant "in-flight counts match the keys whose first pass was granted"
  COUNT_LAG
  | forall t: tenant_t do
      forall g: epoch_t do
        tenants[t].inflight[g] = keys_of(t, g)
      endforall
    endforall;

invariant "software and the engine agree on the active epoch when software is quiet"
  forall t: tenant_t do
    software[t].state = Quiet -> software[t].epoch = tenants[t].active
  endforall;

liveness "the engine can always drain"
  !CHECK_DRAIN
  | queued = 0
  & ks.kind = Empty & ix.kind = Empty & ix1.kind = Empty & bk.kind = Empty & rb.kind = Empty
  & (forall k: key_id_t do keys[k].state = Idle endforall)
  & (forall t: tenant_t do
       !tenants[t].fence_pending & !tenants[t].flip_pending & software[t].state = Quiet
     endforall);
