-- Hitless moves in a two-way cuckoo table with a stash, cycle by cycle:
-- insertion engine, scrub write-back, checksum walk, epoch flip and lookups.
--
-- Each rule is one cycle of the table's maintenance sequencer or of the
-- epoch controller. Lookups read both ways and the stash in one cycle, so a
-- lookup is the invariant "every key of a view is found with its result",
-- checked in every state for both views. A move writes the new place in one
-- cycle and clears the old place in a later one, so a lookup in between
-- finds two copies of one entry and must take them as one.
--
-- Size: 2 ways of 2 buckets of 1 slot and a 1-entry stash. With a single
-- bucket a way every key has the same two homes, so a free slot is always
-- reached without a kick; two buckets a way is the smallest table in which
-- a path needs kicks. Three keys with the bucket pairs (0,0), (0,1) and
-- (1,0) collide in every bucket, and two results per key allow a
-- shadow-only second entry beside an active one.
--
-- Left out: buckets of several slots (one slot a bucket gives the same
-- paths with fewer states), SYNC and host bit changes other than delete,
-- ECC (scrub writes back what it read), and moves out of the stash.

const
  NumKeys: 3;
  NumResults: 2;
  MaxKicks: 3;
  NumPlaces: 5;                 -- way 0 buckets 0-1, way 1 buckets 0-1, stash
  Stash: 4;

  -- Switches that turn a decision off, one at a time, to see its
  -- counterexample.
  PathMayRevisit: false;        -- search may use a place twice on its path
  ExecuteForward: false;        -- path executed from the new key's end
  ScrubAtomic: true;            -- no write between a scrub read and its write-back
  MovesDuringWalk: false;       -- moves run in WALK and ARMED
  ClearBeforeWrite: false;      -- a move frees the old place before writing the new one

type
  key_t: 0..NumKeys-1;
  res_t: 0..NumResults-1;
  view_t: 0..1;
  place_t: 0..NumPlaces-1;
  way_t: 0..1;
  plen_t: 0..MaxKicks+1;
  count_t: 0..2;

  entry_rec: record
    full: boolean;
    key: key_t;
    result: res_t;
    member: array [view_t] of boolean;
  end;

  ghost_rec: record
    present: boolean;
    result: res_t;
  end;

  ctrl_t: enum { IDLE, LOCKED, DRAIN };    -- LOCKED stands for WALK and ARMED
  engine_t: enum { E_IDLE, E_SEARCH, E_EXEC, E_COMMIT };

var
  table: array [place_t] of entry_rec;
  ghost: array [key_t] of array [view_t] of ghost_rec;   -- what each view holds
  epoch: view_t;
  ctrl: ctrl_t;

  -- insertion engine
  engine: engine_t;
  new_key: key_t;
  new_result: res_t;
  path: array [0..MaxKicks] of place_t;
  path_entry: array [0..MaxKicks] of entry_rec;         -- as read by the search
  plen: plen_t;
  step: plen_t;
  half_done: boolean;           -- first of the two writes of the current move made

  -- scrub
  scrub_busy: boolean;
  scrub_place: place_t;
  scrub_word: entry_rec;

  -- checksum walk of the shadow view
  walk_pos: 0..NumPlaces;
  walk_count: array [key_t] of count_t;
  walk_result: array [key_t] of res_t;

-- HASHING

function home(k: key_t; w: way_t): place_t;
begin
  if w = 0 then
    if k = 2 then return 1; else return 0; endif;
  else
    if k = 1 then return 3; else return 2; endif;
  endif;
end;

function can_hold(k: key_t; p: place_t): boolean;
begin
  return p = Stash | p = home(k, 0) | p = home(k, 1);
end;

-- TABLE

procedure make_empty(var e: entry_rec);
begin
  e.full := false;
  undefine e.key;
  undefine e.result;
  undefine e.member;
end;

function sees(p: place_t; k: key_t; v: view_t): boolean;
begin
  if !table[p].full then
    return false;
  endif;
  return table[p].key = k & table[p].member[v] & can_hold(k, p);
end;

function copies(k: key_t; v: view_t): 0..NumPlaces;
var n: 0..NumPlaces;
begin
  n := 0;
  for p: place_t do
    if sees(p, k, v) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function on_path(q: place_t): boolean;
begin
  for i: 0..MaxKicks do
    if i < plen then
      if path[i] = q then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function may_write(): boolean;
begin
  return !(ScrubAtomic & scrub_busy);
end;

function moves_allowed(): boolean;
begin
  return MovesDuringWalk | ctrl != LOCKED;
end;

procedure clear_engine();
begin
  engine := E_IDLE;
  undefine new_key;
  undefine new_result;
  undefine path;
  undefine path_entry;
  undefine plen;
  undefine step;
  undefine half_done;
end;

-- HOST COMMANDS
-- Commands go through the sequencer one at a time. Insert takes a key that
-- is not in the shadow view; delete clears the shadow bit of an entry.

ruleset k: key_t; r: res_t; w: way_t do
  rule "insert starts, search reads home bucket"
    engine = E_IDLE & (ctrl != LOCKED | MovesDuringWalk) & !ghost[k][1 - epoch].present
  ==>
    engine := E_SEARCH;
    new_key := k;
    new_result := r;
    path[0] := home(k, w);
    path_entry[0] := table[home(k, w)];
    plen := 1;
  end;
end;

ruleset k: key_t; r: res_t do
  rule "insert starts, search reads stash"
    engine = E_IDLE & (ctrl != LOCKED | MovesDuringWalk) & !ghost[k][1 - epoch].present
    & !table[Stash].full
  ==>
    engine := E_SEARCH;
    new_key := k;
    new_result := r;
    path[0] := Stash;
    path_entry[0] := table[Stash];
    plen := 1;
  end;
end;

-- Bit changes wait for the end of DRAIN and stop while locked.
ruleset p: place_t do
  rule "host deletes from shadow view"
    engine = E_IDLE & ctrl = IDLE & may_write()
    & table[p].full & table[p].member[1 - epoch]
  ==>
    ghost[table[p].key][1 - epoch].present := false;
    undefine ghost[table[p].key][1 - epoch].result;
    table[p].member[1 - epoch] := false;
    if !table[p].member[epoch] then
      make_empty(table[p]);
    endif;
  end;
end;

-- INSERTION ENGINE

-- One read a cycle: the entry at the end of the path is kicked to its
-- other bucket, or to the stash when that is free.
ruleset q: place_t do
  rule "search extends path"
    engine = E_SEARCH & plen <= MaxKicks
    & path_entry[plen - 1].full
    & path[plen - 1] != Stash
    & q != path[plen - 1]
    & can_hold(path_entry[plen - 1].key, q)
    & (PathMayRevisit | !on_path(q))
    & (q != Stash | !table[Stash].full)
  ==>
    path[plen] := q;
    path_entry[plen] := table[q];
    plen := plen + 1;
  end;
end;

rule "search finds free end"
  engine = E_SEARCH & !path_entry[plen - 1].full
==>
  if plen = 1 then
    engine := E_COMMIT;
  else
    engine := E_EXEC;
    half_done := false;
    if ExecuteForward then
      step := 1;
    else
      step := plen - 1;
    endif;
  endif;
end;

rule "search fails, table full"
  engine = E_SEARCH & path_entry[plen - 1].full
==>
  clear_engine();
end;

-- Backward: the entry read at path[step-1] is written to path[step],
-- newest place first, and its old place is freed in a later cycle, so each
-- moved entry is written before its old place is overwritten or freed. A
-- moved entry keeps both bits.
procedure write_new_place();
begin
  table[path[step]] := path_entry[step - 1];
end;

procedure free_old_place();
begin
  make_empty(table[path[step - 1]]);
end;

rule "move makes its first write"
  engine = E_EXEC & may_write() & moves_allowed() & !half_done
==>
  if ClearBeforeWrite then
    free_old_place();
  else
    write_new_place();
  endif;
  half_done := true;
end;

rule "move makes its second write"
  engine = E_EXEC & may_write() & moves_allowed() & half_done
==>
  if ClearBeforeWrite then
    write_new_place();
  else
    free_old_place();
  endif;
  half_done := false;
  if ExecuteForward then
    step := step + 1;
    if step = plen then
      engine := E_COMMIT;
      undefine step;
      undefine half_done;
    endif;
  else
    step := step - 1;
    if step = 0 then
      engine := E_COMMIT;
      undefine step;
      undefine half_done;
    endif;
  endif;
end;

-- The new entry is the only write that changes a view, so it waits for
-- the end of DRAIN and never runs while locked.
rule "new entry written"
  engine = E_COMMIT & ctrl = IDLE & may_write()
==>
  table[path[0]].full := true;
  table[path[0]].key := new_key;
  table[path[0]].result := new_result;
  table[path[0]].member[epoch] := false;
  table[path[0]].member[1 - epoch] := true;
  ghost[new_key][1 - epoch].present := true;
  ghost[new_key][1 - epoch].result := new_result;
  clear_engine();
end;

-- SCRUB

-- A scrub meets only the writes of a path, so it starts only while one is
-- pending (host deletes wait for an idle engine and are left out here).
ruleset p: place_t do
  rule "scrub reads word"
    !scrub_busy & (engine = E_EXEC | engine = E_COMMIT)
  ==>
    scrub_busy := true;
    scrub_place := p;
    scrub_word := table[p];
  end;
end;

rule "scrub writes word back"
  scrub_busy
==>
  table[scrub_place] := scrub_word;
  scrub_busy := false;
  undefine scrub_place;
  undefine scrub_word;
end;

-- EPOCH CONTROLLER AND WALK

rule "arm, walk starts"
  ctrl = IDLE & engine = E_IDLE
==>
  ctrl := LOCKED;
  walk_pos := 0;
  for k: key_t do
    walk_count[k] := 0;
    undefine walk_result[k];
  endfor;
end;

rule "walk reads word"
  ctrl = LOCKED & walk_pos < NumPlaces
==>
  if table[walk_pos].full then
    if sees(walk_pos, table[walk_pos].key, 1 - epoch) then
      if walk_count[table[walk_pos].key] < 2 then
        walk_count[table[walk_pos].key] := walk_count[table[walk_pos].key] + 1;
      endif;
      walk_result[table[walk_pos].key] := table[walk_pos].result;
    endif;
  endif;
  walk_pos := walk_pos + 1;
end;

procedure end_walk();
begin
  undefine walk_pos;
  undefine walk_count;
  undefine walk_result;
end;

rule "flip at a boundary"
  ctrl = LOCKED & walk_pos = NumPlaces
==>
  for k: key_t do
    if ghost[k][1 - epoch].present then
      assert walk_count[k] = 1 & walk_result[k] = ghost[k][1 - epoch].result "walk saw a shadow entry twice, never, or with another result";
    else
      assert walk_count[k] = 0 "walk saw an entry the shadow view does not hold";
    endif;
  endfor;
  end_walk();
  epoch := 1 - epoch;
  ctrl := DRAIN;
end;

rule "disarm"
  ctrl = LOCKED
==>
  end_walk();
  ctrl := IDLE;
end;

rule "drain ends"
  ctrl = DRAIN
==>
  ctrl := IDLE;
end;

-- START

startstate
begin
  for p: place_t do
    make_empty(table[p]);
  endfor;
  for k: key_t do
    for v: view_t do
      ghost[k][v].present := false;
      undefine ghost[k][v].result;
    endfor;
  endfor;
  epoch := 0;
  ctrl := IDLE;
  clear_engine();
  scrub_busy := false;
  undefine scrub_place;
  undefine scrub_word;
  end_walk();
end;

-- PROPERTIES

invariant "lookup finds every entry of its view"
  forall k: key_t do forall v: view_t do
    ghost[k][v].present -> exists p: place_t do
      sees(p, k, v) & table[p].result = ghost[k][v].result
    endexists
  endforall endforall;

invariant "lookup finds no entry its view does not hold"
  forall p: place_t do forall v: view_t do
    table[p].full -> (table[p].member[v] ->
      (ghost[table[p].key][v].present & table[p].result = ghost[table[p].key][v].result))
  endforall endforall;

invariant "two places a key and view at most, during a move"
  forall k: key_t do forall v: view_t do
    copies(k, v) <= 2
  endforall endforall;

invariant "one place a key and view once the engine is idle"
  engine = E_IDLE -> forall k: key_t do forall v: view_t do
    copies(k, v) <= 1
  endforall endforall;

invariant "every entry in a place its lookups read"
  forall p: place_t do
    table[p].full -> can_hold(table[p].key, p)
  endforall;

liveness "insertion ends"
  engine = E_IDLE;

liveness "scrub ends"
  !scrub_busy;
