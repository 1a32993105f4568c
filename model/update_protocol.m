-- Update protocol of one tenant at message level: chain swap, fence, epoch flip.

-- Keys read the index of the active epoch once and then the rows of the
-- chain one at a time. Software builds a new chain in free rows, swaps the
-- index entry and fences, or fills the inactive epoch and flips. Each chain
-- carries a stamp, and a key must only ever read rows of the stamp its index
-- entry had. POLL_PENDING set to true makes software poll the pending bit
-- instead of the done count, which the model shows to be unsafe.

const
  ROWS: 3;
  KEYS: 2;
  STAMPS: 4;
  QUEUE: 4;
  POLL_PENDING: false;

type
  row_t: 0..ROWS-1;
  stamp_t: scalarset(STAMPS);
  key_id_t: scalarset(KEYS);
  epoch_t: 0..1;
  count_t: 0..KEYS;
  len_t: 1..2;
  left_t: 0..2;
  done_t: 0..3;
  op_t: enum { RowWrite, IndexWrite, Fence, Flip };

  command_t: record
    op: op_t;
    row: row_t;
    len: len_t;
    stamp: stamp_t;
    epoch: epoch_t;
  end;

  entry_t: record
    valid: boolean;
    ptr: row_t;
    len: len_t;
    stamp: stamp_t;
  end;

  key_state_t: enum { Idle, Waiting, InFlight };

  key_t: record
    state: key_state_t;
    ptr: row_t;
    left: left_t;
    stamp: stamp_t;
    gen: epoch_t;
  end;

  software_t: enum { Ready, WaitFence, WaitFlip };

var
  row_stamp: array[row_t] of stamp_t;
  row_used: array[row_t] of boolean;
  index: array[epoch_t] of entry_t;
  active: epoch_t;
  queue: array[0..QUEUE-1] of command_t;
  queued: 0..QUEUE;
  gen: epoch_t;
  inflight: array[epoch_t] of count_t;
  fence_pending: boolean;
  flip_pending: boolean;
  fence_done: done_t;
  flip_done: done_t;
  keys: array[key_id_t] of key_t;
  software: software_t;
  software_epoch: epoch_t;
  software_target: done_t;
  release: entry_t;

-- HELPERS
function stamp_in_use(s: stamp_t): boolean;
begin
  for r: row_t do
    if row_used[r] & row_stamp[r] = s then return true; endif;
  endfor;
  for e: epoch_t do
    if index[e].valid & index[e].stamp = s then return true; endif;
  endfor;
  for k: key_id_t do
    if keys[k].state = InFlight & keys[k].stamp = s then return true; endif;
  endfor;
  for i: 0..QUEUE-1 do
    if i < queued & (queue[i].op = RowWrite | queue[i].op = IndexWrite) then
      if queue[i].stamp = s then return true; endif;
    endif;
  endfor;
  return false;
end;

function rows_free(r: row_t; l: len_t): boolean;
begin
  if r + l > ROWS then return false; endif;
  for i: row_t do
    if i >= r & i < r + l & row_used[i] then return false; endif;
  endfor;
  return true;
end;

procedure push(op: op_t; row: row_t; len: len_t; stamp: stamp_t; epoch: epoch_t);
begin
  assert queued < QUEUE "command queue overflow";
  queue[queued].op := op;
  queue[queued].row := row;
  queue[queued].len := len;
  queue[queued].stamp := stamp;
  queue[queued].epoch := epoch;
  queued := queued + 1;
end;

procedure push_control(op: op_t);
begin
  assert queued < QUEUE "command queue overflow";
  undefine queue[queued];
  queue[queued].op := op;
  queued := queued + 1;
end;

procedure pop();
begin
  for i: 0..QUEUE-2 do
    queue[i] := queue[i + 1];
  endfor;
  undefine queue[QUEUE-1];
  queued := queued - 1;
end;

procedure write_chain(r: row_t; l: len_t; s: stamp_t);
begin
  for i: row_t do
    if i >= r & i < r + l then
      row_used[i] := true;
      push(RowWrite, i, 1, s, 0);
      undefine queue[queued - 1].len;
      undefine queue[queued - 1].epoch;
    endif;
  endfor;
end;

procedure finish(k: key_id_t);
begin
  inflight[keys[k].gen] := inflight[keys[k].gen] - 1;
  undefine keys[k];
  keys[k].state := Idle;
end;

-- KEYS
ruleset k: key_id_t do

  rule "key arrives"
    keys[k].state = Idle
  ==>
  begin
    keys[k].state := Waiting;
  end;

  rule "first pass reads the index"
    keys[k].state = Waiting & !flip_pending
  ==>
  begin
    if index[active].valid then
      keys[k].state := InFlight;
      keys[k].ptr := index[active].ptr;
      keys[k].left := index[active].len;
      keys[k].stamp := index[active].stamp;
      keys[k].gen := gen;
      inflight[gen] := inflight[gen] + 1;
    else
      undefine keys[k];
      keys[k].state := Idle;
    endif;
  end;

  rule "pass reads a row"
    keys[k].state = InFlight
  ==>
  begin
    assert row_stamp[keys[k].ptr] = keys[k].stamp "key reads a row of another rule-set version";
    if keys[k].left = 1 then
      finish(k);
    else
      keys[k].ptr := keys[k].ptr + 1;
      keys[k].left := keys[k].left - 1;
    endif;
  end;

  rule "pass hits and ends the key"
    keys[k].state = InFlight
  ==>
  begin
    assert row_stamp[keys[k].ptr] = keys[k].stamp "key reads a row of another rule-set version";
    finish(k);
  end;

endruleset;

-- ENGINE
rule "engine takes a command"
  queued > 0
  & !(queue[0].op = Fence & fence_pending)
  & !(queue[0].op = Flip & flip_pending)
==>
begin
  switch queue[0].op
    case RowWrite:
      row_stamp[queue[0].row] := queue[0].stamp;
    case IndexWrite:
      index[queue[0].epoch].valid := true;
      index[queue[0].epoch].ptr := queue[0].row;
      index[queue[0].epoch].len := queue[0].len;
      index[queue[0].epoch].stamp := queue[0].stamp;
    case Fence:
      fence_pending := true;
      gen := 1 - gen;
    case Flip:
      flip_pending := true;
  endswitch;
  pop();
end;

rule "fence completes"
  fence_pending & inflight[1 - gen] = 0
==>
begin
  fence_pending := false;
  fence_done := (fence_done + 1) % 4;
end;

rule "flip completes"
  flip_pending & inflight[0] = 0 & inflight[1] = 0
==>
begin
  active := 1 - active;
  flip_pending := false;
  flip_done := (flip_done + 1) % 4;
end;

-- SOFTWARE
ruleset r: row_t; l: len_t; s: stamp_t do

  rule "software swaps a chain and fences"
    software = Ready & queued + l + 2 <= QUEUE & rows_free(r, l) & !stamp_in_use(s)
  ==>
  begin
    write_chain(r, l, s);
    release := index[software_epoch];
    push(IndexWrite, r, l, s, software_epoch);
    push_control(Fence);
    software_target := (fence_done + 1) % 4;
    software := WaitFence;
  end;

  rule "software fills the inactive epoch and flips"
    software = Ready & queued + l + 2 <= QUEUE & rows_free(r, l) & !stamp_in_use(s)
    & !index[1 - software_epoch].valid
  ==>
  begin
    write_chain(r, l, s);
    release := index[software_epoch];
    push(IndexWrite, r, l, s, 1 - software_epoch);
    push_control(Flip);
    software_target := (flip_done + 1) % 4;
    software := WaitFlip;
  end;

endruleset;

rule "software sees the fence done"
  software = WaitFence
  & (POLL_PENDING ? !fence_pending : fence_done = software_target)
==>
begin
  if release.valid then
    for i: row_t do
      if i >= release.ptr & i < release.ptr + release.len then
        row_used[i] := false;
      endif;
    endfor;
  endif;
  undefine release;
  release.valid := false;
  software := Ready;
end;

rule "software sees the flip done"
  software = WaitFlip
  & (POLL_PENDING ? !flip_pending : flip_done = software_target)
==>
begin
  if release.valid then
    for i: row_t do
      if i >= release.ptr & i < release.ptr + release.len then
        row_used[i] := false;
      endif;
    endfor;
  endif;
  undefine release;
  release.valid := false;
  index[software_epoch].valid := false;
  software_epoch := 1 - software_epoch;
  software := Ready;
end;

-- START
ruleset first: stamp_t do
startstate
begin
  for r: row_t do
    undefine row_stamp[r];
    row_used[r] := false;
  endfor;
  row_stamp[0] := first;
  row_used[0] := true;
  index[0].valid := true;
  index[0].ptr := 0;
  index[0].len := 1;
  index[0].stamp := first;
  undefine index[1];
  index[1].valid := false;
  active := 0;
  undefine queue;
  queued := 0;
  gen := 0;
  inflight[0] := 0;
  inflight[1] := 0;
  fence_pending := false;
  flip_pending := false;
  fence_done := 0;
  flip_done := 0;
  for k: key_id_t do
    undefine keys[k];
    keys[k].state := Idle;
  endfor;
  software := Ready;
  software_epoch := 0;
  software_target := 0;
  undefine release;
  release.valid := false;
end;
endruleset;

-- PROPERTIES
invariant "an in-flight key never reaches a free row"
  forall k: key_id_t do
    keys[k].state = InFlight
    -> forall i: row_t do
         (i >= keys[k].ptr & i < keys[k].ptr + keys[k].left) -> row_used[i]
       endforall
  endforall;

invariant "software and the engine agree on the active epoch when idle"
  (software = Ready & queued = 0 & !flip_pending) -> software_epoch = active;

liveness "a fence always completes" !fence_pending;
liveness "a flip always completes" !flip_pending;
liveness "software always gets back to ready" software = Ready;
