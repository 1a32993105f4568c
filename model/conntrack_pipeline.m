-- Op pipeline of the connection tracker, cycle by cycle, with the write
-- queues, the stash, the tenant count, the cuckoo walk and the scanner.

-- The switches after CHECK_DRAIN each remove one rule of the pipeline or of
-- an op's decision. Every one of them must make the model fail.
const
  ROWS: 1;                  -- rows per way
  SLOTS: 1;
  STASH: 1;
  KEYS: 2;
  QUEUE: 5;                 -- write queue entries per way
  LIMIT: 1;                 -- connection limit of the tenant
  STATES: 3;
  MAX_WALK: 2;
  IN_FLIGHT: 4;             -- ops in CR1 to CC0 before issue stops
  LOOKUPS: true;            -- key ops with the create bit clear
  DELETES: true;            -- mailbox DELETE
  LAYOUT: 0;                -- key to row map, see hash_row
  START: 0;                 -- 0 empty table, 1 a stashed key with a pending walk
  CHECK_DRAIN: true;

  QUEUE_AT_MERGE: false;    -- write queue compared at the merge, not at the read
  DECIDE_UNFORWARDED: false; -- CT1 does not take the outcome of the op at CC0
  STASH_UNFORWARDED: false; -- stash and count views read from the flops only
  MOVE_UNCHECKED: false;    -- a move takes whatever its stash entry holds
  MOVE_CARRIES_DEAD: false; -- a move carries dead entries like live ones
  CREATE_BESIDE_DEAD: false; -- a create places its key beside its dead entry

  STAGES: 4;
  PASS: (ROWS > STASH ? ROWS : STASH);
  EVENTS: 2 * SLOTS + 1;

type
  way_t: 0..1;
  row_t: 0..ROWS - 1;
  slot_t: 0..SLOTS - 1;
  stash_t: 0..STASH - 1;
  key_t: scalarset(KEYS);
  state_t: 0..STATES - 1;
  epoch_t: 0..1;
  count_t: 0..KEYS + 1;
  delta_t: -EVENTS..1;
  events_t: 0..EVENTS;
  queue_index_t: 0..QUEUE - 1;
  queue_count_t: 0..QUEUE;
  stage_t: 0..STAGES - 1;   -- CR1, CT0, CT1, CC0
  step_t: 0..MAX_WALK - 1;
  pass_t: 0..PASS - 1;

  entry_t: record
    used: boolean;
    key: key_t;
    state: state_t;
    epoch: epoch_t;         -- aging epoch of its key when written
  end;

  row_image_t: array[slot_t] of entry_t;

  kind_t: enum { Bubble, Lookup, Create, Delete, Move, Scan };
  status_t: enum { Hit, Miss, New, Full, Limit, Moved, Swapped, Removed, Stale, Scanned };

  op_t: record
    kind: kind_t;
    key: key_t;                           -- key ops, DELETE, MOVE
    row: row_t;                           -- SCAN
    index: stash_t;                       -- MOVE, SCAN
    victim_way: way_t;                    -- MOVE
    victim_slot: slot_t;                  -- MOVE
    pass: pass_t;                         -- SCAN
    epochs: array[key_t] of epoch_t;      -- taken at issue
    image: array[way_t] of row_image_t;   -- from CR0
    stash: array[stash_t] of entry_t;     -- from CT0
    count: count_t;                       -- from CT0
    write: array[way_t] of boolean;       -- decided at CT1
    stash_write: boolean;
    stash_at: stash_t;
    delta: delta_t;
    status: status_t;
    state: state_t;
    events: events_t;
    victim: key_t;                        -- key a swap sends to the stash
  end;

  queued_t: record
    row: row_t;
    image: row_image_t;
  end;

  queue_t: record
    count: queue_count_t;
    items: array[queue_index_t] of queued_t;
  end;

  walk_state_t: enum { Idle, Ready, Busy };

  walk_t: record
    state: walk_state_t;
    index: stash_t;
    key: key_t;
    step: step_t;
    way: way_t;             -- victim way of the next move
  end;

var
  hash: array[way_t] of array[key_t] of row_t;
  ram: array[way_t] of array[row_t] of row_image_t;
  queue: array[way_t] of queue_t;
  table: array[way_t] of array[row_t] of row_image_t;  -- banks with the queues applied
  stash: array[stash_t] of entry_t;
  count: count_t;
  epochs: array[key_t] of epoch_t;
  pipe: array[stage_t] of op_t;
  walk: walk_t;
  scan_next: pass_t;
  marked: array[key_t] of boolean;        -- dead when the pass started
  ref_rows: array[way_t] of array[row_t] of row_image_t;
  ref_stash: array[stash_t] of entry_t;
  ref_count: count_t;

-- KEY TO ROW MAP
-- Way 0 has every key in row 0. In way 1, layout 0 spreads the keys over
-- the rows, layout 1 puts every key in the last row, and layout 2 puts the
-- first key in row 0 and every other key in the last row.
function hash_row(w: way_t; i: 0..KEYS - 1): row_t;
begin
  if ROWS = 1 | w = 0 then return 0; endif;
  if LAYOUT = 1 then return ROWS - 1; endif;
  if LAYOUT = 2 then return (i = 0 ? 0 : ROWS - 1); endif;
  return i % ROWS;
end;

-- HELPERS
function empty_entry(): entry_t;
var
  e: entry_t;
begin
  undefine e;
  e.used := false;
  return e;
end;

function fresh_entry(k: key_t; g: epoch_t): entry_t;
var
  e: entry_t;
begin
  e.used := true;
  e.key := k;
  e.state := 0;
  e.epoch := g;
  return e;
end;

function empty_row(): row_image_t;
var
  r: row_image_t;
begin
  for s: slot_t do
    r[s] := empty_entry();
  endfor;
  return r;
end;

function bubble(): op_t;
var
  o: op_t;
begin
  undefine o;
  o.kind := Bubble;
  return o;
end;

function advance(s: state_t): state_t;
begin
  return (s + 1 < STATES ? s + 1 : s);
end;

function op_row(var o: op_t; w: way_t): row_t;
begin
  if o.kind = Scan then return o.row; endif;
  return hash[w][o.key];
end;

function dead_for(var o: op_t; var e: entry_t): boolean;
begin
  return e.used & e.epoch != o.epochs[e.key];
end;

function dead_now(var e: entry_t): boolean;
begin
  return e.used & e.epoch != epochs[e.key];
end;

function holds(var e: entry_t; k: key_t): boolean;
begin
  return e.used & e.key = k;
end;

function clamp_count(n: -EVENTS..KEYS + 2): count_t;
begin
  if n < 0 then return 0; endif;
  if n > KEYS + 1 then return KEYS + 1; endif;
  return n;
end;

-- COMMITTED TABLE
-- The table keeps every row as its last commit wrote it, which is the
-- newest queued image of the row or else its bank.
function entries_of(k: key_t): 0..2 * ROWS * SLOTS + STASH;
var
  n: 0..2 * ROWS * SLOTS + STASH;
begin
  n := 0;
  for w: way_t do
    for r: row_t do
      for s: slot_t do
        if holds(table[w][r][s], k) then n := n + 1; endif;
      endfor;
    endfor;
  endfor;
  for j: stash_t do
    if holds(stash[j], k) then n := n + 1; endif;
  endfor;
  return n;
end;

function findable(k: key_t): boolean;
begin
  for w: way_t do
    for s: slot_t do
      if holds(table[w][hash[w][k]][s], k) then return true; endif;
    endfor;
  endfor;
  for j: stash_t do
    if holds(stash[j], k) then return true; endif;
  endfor;
  return false;
end;

-- Entries of a key that are dead (or live) now
function has_entry(k: key_t; dead: boolean): boolean;
begin
  for w: way_t do
    for r: row_t do
      for s: slot_t do
        if holds(table[w][r][s], k) & dead_now(table[w][r][s]) = dead then return true; endif;
      endfor;
    endfor;
  endfor;
  for j: stash_t do
    if holds(stash[j], k) & dead_now(stash[j]) = dead then return true; endif;
  endfor;
  return false;
end;

function connections(): 0..2 * ROWS * SLOTS + STASH;
var
  n: 0..2 * ROWS * SLOTS + STASH;
begin
  n := 0;
  for w: way_t do
    for r: row_t do
      for s: slot_t do
        if table[w][r][s].used then n := n + 1; endif;
      endfor;
    endfor;
  endfor;
  for j: stash_t do
    if stash[j].used then n := n + 1; endif;
  endfor;
  return n;
end;

function ref_present(k: key_t): boolean;
begin
  for w: way_t do
    for r: row_t do
      for s: slot_t do
        if holds(ref_rows[w][r][s], k) then return true; endif;
      endfor;
    endfor;
  endfor;
  for j: stash_t do
    if holds(ref_stash[j], k) then return true; endif;
  endfor;
  return false;
end;

function in_flight(): 0..STAGES;
var
  n: 0..STAGES;
begin
  n := 0;
  for g: stage_t do
    if pipe[g].kind != Bubble then n := n + 1; endif;
  endfor;
  return n;
end;

-- DECISION
-- One op's outcome from its view: two row images, the stash and the count.
-- The pipeline runs it at CT1 and the serial reference at CC0.
procedure decide(var o: op_t);
var
  found: boolean;
  in_stash: boolean;
  fw: way_t;
  fs: slot_t;
  fj: stash_t;
  e: entry_t;
  placed: boolean;
  removed: events_t;
begin
  o.write[0] := false;
  o.write[1] := false;
  o.stash_write := false;
  o.delta := 0;
  o.events := 0;
  undefine o.state;
  undefine o.victim;

  switch o.kind
  case Lookup, Create, Delete:
    -- Find the key
    found := false;
    for w: way_t do
      for s: slot_t do
        if !found & holds(o.image[w][s], o.key) then
          found := true; in_stash := false; fw := w; fs := s;
          e := o.image[w][s];
        endif;
      endfor;
    endfor;
    for j: stash_t do
      if !found & holds(o.stash[j], o.key) then
        found := true; in_stash := true; fj := j;
        e := o.stash[j];
      endif;
    endfor;

    if o.kind = Delete then
      if found then
        o.status := (dead_for(o, e) ? Miss : Hit);
        e := empty_entry();
        o.delta := -1;
      else
        o.status := Miss;
      endif;

    elsif found & !dead_for(o, e) then
      o.status := Hit;
      o.state := advance(e.state);
      if o.state = e.state then
        found := false;       -- no change, no write
      endif;
      e.state := o.state;

    elsif found & o.kind = Create & !CREATE_BESIDE_DEAD then
      -- Reuse the dead entry in place
      e := fresh_entry(o.key, o.epochs[o.key]);
      o.status := New;
      o.state := 0;
      o.events := 1;

    elsif o.kind = Lookup then
      o.status := Miss;
      found := false;

    elsif o.count >= LIMIT then
      o.status := Limit;
      found := false;

    else
      -- Way 0 lowest slot first, then way 1, then the stash
      found := false;
      for w: way_t do
        for s: slot_t do
          if !found & !o.image[w][s].used then
            found := true; in_stash := false; fw := w; fs := s;
          endif;
        endfor;
      endfor;
      for j: stash_t do
        if !found & !o.stash[j].used then
          found := true; in_stash := true; fj := j;
        endif;
      endfor;
      if found then
        e := fresh_entry(o.key, o.epochs[o.key]);
        o.status := New;
        o.state := 0;
        o.delta := 1;
      else
        o.status := Full;
      endif;
    endif;

    if found then
      if in_stash then
        o.stash[fj] := e;
        o.stash_write := true;
        o.stash_at := fj;
      else
        o.image[fw][fs] := e;
        o.write[fw] := true;
      endif;
    endif;

  case Move:
    e := o.stash[o.index];
    o.stash_at := o.index;
    if !e.used | (!MOVE_UNCHECKED & e.key != o.key) then
      o.status := Stale;

    elsif dead_for(o, e) & !MOVE_CARRIES_DEAD then
      o.stash[o.index] := empty_entry();
      o.stash_write := true;
      o.delta := -1;
      o.events := 1;
      o.status := Removed;

    else
      -- A free slot of the rows of the key the engine hashed, else the
      -- victim, whose slot is free if it is dead
      placed := false;
      for w: way_t do
        for s: slot_t do
          if !placed & !o.image[w][s].used then
            placed := true; fw := w; fs := s;
          endif;
        endfor;
      endfor;
      if !placed & !MOVE_CARRIES_DEAD
         & dead_for(o, o.image[o.victim_way][o.victim_slot]) then
        placed := true; fw := o.victim_way; fs := o.victim_slot;
        o.delta := -1;
        o.events := 1;
      endif;

      o.stash_write := true;
      if placed then
        o.image[fw][fs] := e;
        o.write[fw] := true;
        o.stash[o.index] := empty_entry();
        o.status := Moved;
      else
        fw := o.victim_way;
        fs := o.victim_slot;
        o.victim := o.image[fw][fs].key;
        o.stash[o.index] := o.image[fw][fs];
        o.image[fw][fs] := e;
        o.write[fw] := true;
        o.status := Swapped;
      endif;
    endif;

  case Scan:
    removed := 0;
    for w: way_t do
      for s: slot_t do
        if dead_for(o, o.image[w][s]) then
          o.image[w][s] := empty_entry();
          o.write[w] := true;
          removed := removed + 1;
        endif;
      endfor;
    endfor;
    o.stash_at := o.index;
    if dead_for(o, o.stash[o.index]) then
      o.stash[o.index] := empty_entry();
      o.stash_write := true;
      removed := removed + 1;
    endif;
    o.delta := -removed;
    o.events := removed;
    o.status := Scanned;

  else
  endswitch;

  if !o.stash_write then
    undefine o.stash_at;
  endif;
end;

-- Keep only what CC0 and the op behind need
procedure trim(var o: op_t);
begin
  for w: way_t do
    if !o.write[w] then undefine o.image[w]; endif;
  endfor;
  for j: stash_t do
    if !o.stash_write | o.stash_at != j then undefine o.stash[j]; endif;
  endfor;
  undefine o.count;
end;

-- FORWARDING
procedure snoop_rows(var o: op_t; var c: op_t);
begin
  if o.kind != Bubble & c.kind != Bubble then
    for w: way_t do
      if c.write[w] & op_row(c, w) = op_row(o, w) then
        o.image[w] := c.image[w];
      endif;
    endfor;
  endif;
end;

procedure snoop_stash(var o: op_t; var c: op_t);
begin
  if c.kind != Bubble then
    if c.stash_write then
      o.stash[c.stash_at] := c.stash[c.stash_at];
    endif;
    o.count := clamp_count(o.count + c.delta);
  endif;
end;

procedure take_queued(var o: op_t; w: way_t);
begin
  for i: queue_index_t do
    if i < queue[w].count & queue[w].items[i].row = op_row(o, w) then
      o.image[w] := queue[w].items[i].image;
    endif;
  endfor;
end;

-- SERIAL REFERENCE
-- The reference runs each op at its commit on the table as every older op
-- left it, with the epochs the op took at issue. Commits are in issue order,
-- so this is the table updated at issue.
procedure check_against_reference(var c: op_t);
var
  r: op_t;
begin
  r := c;
  for w: way_t do
    r.image[w] := ref_rows[w][op_row(c, w)];
  endfor;
  r.stash := ref_stash;
  r.count := ref_count;
  decide(r);

  assert r.status = c.status
         & (isundefined(r.state) ? isundefined(c.state) : (!isundefined(c.state) & r.state = c.state))
         & r.events = c.events
         & (isundefined(r.victim) ? isundefined(c.victim) : (!isundefined(c.victim) & r.victim = c.victim))
    "no lost or reordered state update";

  for w: way_t do
    if r.write[w] then
      ref_rows[w][op_row(c, w)] := r.image[w];
    endif;
  endfor;
  if r.stash_write then
    ref_stash[r.stash_at] := r.stash[r.stash_at];
  endif;
  ref_count := clamp_count(ref_count + r.delta);
end;

-- SCAN PASS
procedure track_pass(var c: op_t);
begin
  if c.pass = 0 then
    for k: key_t do
      marked[k] := false;
    endfor;
    for w: way_t do
      for r: row_t do
        for s: slot_t do
          if dead_for(c, table[w][r][s]) then
            marked[table[w][r][s].key] := true;
          endif;
        endfor;
      endfor;
    endfor;
    for j: stash_t do
      if dead_for(c, stash[j]) then marked[stash[j].key] := true; endif;
    endfor;
  endif;

  if c.pass = PASS - 1 then
    for k: key_t do
      assert !marked[k] "a dead entry is removed within one scan pass";
    endfor;
  endif;
end;

-- ONE CLOCK CYCLE
procedure cycle(issue_in: op_t);
var
  c: op_t;
  issue: op_t;
  reads: boolean;
begin
  c := pipe[STAGES - 1];
  issue := issue_in;

  -- CT1: decide, taking the outcome of the op at CC0
  if pipe[2].kind != Bubble then
    if !DECIDE_UNFORWARDED then
      snoop_rows(pipe[2], c);
      if !STASH_UNFORWARDED then
        snoop_stash(pipe[2], c);
      endif;
    endif;
    decide(pipe[2]);
    trim(pipe[2]);
  endif;

  -- CT0: stash and count from the flops, with the commit of this cycle
  if pipe[1].kind != Bubble then
    if QUEUE_AT_MERGE then
      for w: way_t do take_queued(pipe[1], w); endfor;
    endif;
    snoop_rows(pipe[1], c);
    pipe[1].stash := stash;
    pipe[1].count := count;
    if !STASH_UNFORWARDED then
      snoop_stash(pipe[1], c);
    endif;
  endif;

  -- CR1
  snoop_rows(pipe[0], c);

  -- CS0 and CR0: bank read and write queue compare
  if issue.kind != Bubble then
    for w: way_t do
      issue.image[w] := ram[w][op_row(issue, w)];
      if !QUEUE_AT_MERGE then take_queued(issue, w); endif;
    endfor;
    snoop_rows(issue, c);
  endif;

  -- Drain the head of each queue unless CR0 reads its bank
  for w: way_t do
    if queue[w].count > 0 then
      reads := issue.kind != Bubble & op_row(issue, w) = queue[w].items[0].row;
      if !reads then
        ram[w][queue[w].items[0].row] := queue[w].items[0].image;
        for i: queue_index_t do
          if i + 1 < queue[w].count then
            queue[w].items[i] := queue[w].items[i + 1];
          endif;
        endfor;
        undefine queue[w].items[queue[w].count - 1];
        queue[w].count := queue[w].count - 1;
      endif;
    endif;
  endfor;

  -- CC0: commit
  if c.kind != Bubble then
    for w: way_t do
      if c.write[w] then
        assert queue[w].count < QUEUE "write queue overflow";
        queue[w].items[queue[w].count].row := op_row(c, w);
        queue[w].items[queue[w].count].image := c.image[w];
        queue[w].count := queue[w].count + 1;
        table[w][op_row(c, w)] := c.image[w];
      endif;
    endfor;
    if c.stash_write then
      stash[c.stash_at] := c.stash[c.stash_at];
    endif;
    count := clamp_count(count + c.delta);

    check_against_reference(c);

    if c.kind = Move then
      assert walk.state = Busy "move commits without a walk";
      if c.status = Swapped & walk.step + 1 < MAX_WALK then
        walk.state := Ready;
        walk.key := c.victim;
        walk.step := walk.step + 1;
        walk.way := 1 - walk.way;
      else
        undefine walk;
        walk.state := Idle;
      endif;
    endif;

    for k: key_t do
      if marked[k] & !has_entry(k, true) then marked[k] := false; endif;
    endfor;
    if c.kind = Scan then
      track_pass(c);
    endif;
  endif;

  -- Shift, and the op issued and read in this cycle enters CR1
  for g: stage_t do
    if g = STAGES - 1 then
      pipe[0] := issue;
    else
      pipe[STAGES - 1 - g] := pipe[STAGES - 2 - g];
    endif;
  endfor;
end;

-- CS0: ISSUE
-- Every op in flight holds one entry of each write queue.
function room(): boolean;
begin
  return in_flight() < IN_FLIGHT
       & queue[0].count + in_flight() + 1 <= QUEUE
       & queue[1].count + in_flight() + 1 <= QUEUE;
end;

function new_op(kind: kind_t): op_t;
var
  o: op_t;
begin
  o := bubble();
  o.kind := kind;
  o.epochs := epochs;
  return o;
end;

-- A key op only looks at the age of its own key
function key_op(kind: kind_t; k: key_t): op_t;
var
  o: op_t;
begin
  o := bubble();
  o.kind := kind;
  o.key := k;
  o.epochs[k] := epochs[k];
  return o;
end;

rule "cycle"
  true
==>
begin
  cycle(bubble());
end;

ruleset k: key_t do

  rule "cycle with a lookup issued"
    LOOKUPS & room()
  ==>
  begin
    cycle(key_op(Lookup, k));
  end;

  rule "cycle with a create issued"
    room()
  ==>
  begin
    cycle(key_op(Create, k));
  end;

  rule "cycle with a delete issued"
    DELETES & room()
  ==>
  begin
    cycle(key_op(Delete, k));
  end;

  -- Aging. A key dies at most once while an entry of it is dead or an op
  -- that saw the earlier epoch is in flight, as the scan pass bound keeps
  -- a stamp from wrapping before its entry is removed.
  rule "connection expires"
    has_entry(k, false) & !has_entry(k, true)
    & forall g: stage_t do
        pipe[g].kind = Bubble | isundefined(pipe[g].epochs[k]) | pipe[g].epochs[k] = epochs[k]
      endforall
  ==>
  begin
    epochs[k] := 1 - epochs[k];
  end;

end;

ruleset s: slot_t do
  rule "cycle with a move issued"
    room() & walk.state = Ready
  ==>
  var o: op_t;
  begin
    o := new_op(Move);
    o.key := walk.key;
    o.index := walk.index;
    o.victim_way := walk.way;
    o.victim_slot := s;
    walk.state := Busy;
    cycle(o);
  end;
end;

rule "cycle with a scan issued"
  room()
==>
var o: op_t;
begin
  o := new_op(Scan);
  o.row := scan_next % ROWS;
  o.index := scan_next % STASH;
  o.pass := scan_next;
  scan_next := (scan_next + 1) % PASS;
  cycle(o);
end;

-- CUCKOO ENGINE
-- A walk starts from what the stash flops hold, and its first victim way
-- is free. Later moves alternate the way.
ruleset j: stash_t; w: way_t do
  rule "walk starts"
    walk.state = Idle & stash[j].used
  ==>
  begin
    walk.state := Ready;
    walk.index := j;
    walk.key := stash[j].key;
    walk.step := 0;
    walk.way := w;
  end;
end;

-- START
startstate
var
  i: 0..KEYS;
  placed: 0..KEYS;
begin
  undefine hash;
  i := 0;
  for k: key_t do
    hash[0][k] := hash_row(0, i);
    hash[1][k] := hash_row(1, i);
    i := i + 1;
  endfor;

  for w: way_t do
    for r: row_t do
      ram[w][r] := empty_row();
    endfor;
    undefine queue[w];
    queue[w].count := 0;
  endfor;
  for j: stash_t do
    stash[j] := empty_entry();
  endfor;
  count := 0;
  for k: key_t do
    epochs[k] := 0;
    marked[k] := false;
  endfor;
  for g: stage_t do
    pipe[g] := bubble();
  endfor;
  undefine walk;
  walk.state := Idle;
  scan_next := 0;

  -- Start 1: the first key waits in stash entry 0 with its walk ready, and
  -- the next two fill way 0 row 0 and the last row of way 1.
  if START = 1 then
    placed := 0;
    i := 0;
    for k: key_t do
      if i = 0 then
        stash[0] := fresh_entry(k, 0);
        walk.state := Ready;
        walk.index := 0;
        walk.key := k;
        walk.step := 0;
        walk.way := 0;
        placed := placed + 1;
      elsif i = 1 then
        ram[0][0][0] := fresh_entry(k, 0);
        placed := placed + 1;
      elsif i = 2 then
        ram[1][ROWS - 1][0] := fresh_entry(k, 0);
        placed := placed + 1;
      endif;
      i := i + 1;
    endfor;
    count := placed;
  endif;

  table := ram;
  ref_rows := ram;
  ref_stash := stash;
  ref_count := count;
end;

-- PROPERTIES
invariant "at most one entry per key"
  forall k: key_t do entries_of(k) <= 1 endforall;

invariant "no lost connection"
  forall k: key_t do ref_present(k) -> findable(k) endforall;

invariant "the tenant count equals its connections"
  count = connections();

liveness "the pipeline, the write queues and the walk drain"
  !CHECK_DRAIN
  | (forall g: stage_t do pipe[g].kind = Bubble endforall)
    & queue[0].count = 0 & queue[1].count = 0 & walk.state = Idle;
