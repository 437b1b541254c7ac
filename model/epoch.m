-- Epoch switchover: controller, host command engine, checksum walker and
-- lookups in flight over one banked and one versioned table.
--
-- One rule "tick" is one clock edge. Host commands, walker completion and
-- the timebase reaching or leaving the activation time are rules that fire
-- between edges in any order. A slot is SlotLen cycles, one lookup is
-- dispatched at every boundary and reads its tables over LookupLen cycles,
-- so two lookups are in flight.
--
-- Left out: several tables with engines of their own (one engine stands for
-- all), host test lookups of the shadow view, scrub, ECC and the content of
-- the checksum (the walk result is free; what it covered is checked).

const
  SlotLen: 2;
  NumItems: 2;
  LookupLen: NumItems + 1;      -- bank read, then one read per item
  NumLookups: 2;
  MaxVal: 1;

  -- Cycles of DRAIN after the flip boundary. The last old-epoch lookup was
  -- dispatched SlotLen cycles before it and reads for LookupLen cycles.
  DrainLen: LookupLen - SlotLen;

  -- Switches that turn a decision off, one at a time, to see its
  -- counterexample.
  HoldArmForEngine: true;      -- arm waits for the command engine to empty
  HoldArmForWalker: true;      -- arm waits for an abandoned walk to finish
  HoldWritesInDrain: true;     -- writes accepted in DRAIN wait for its end
  ShortDrain: false;           -- drain one cycle shorter than needed

type
  view_t: 0..1;
  val_t: 0..MaxVal;
  item_t: 0..NumItems-1;
  lookup_t: 0..NumLookups-1;
  phase_t: 0..SlotLen-1;
  step_t: 0..LookupLen-1;
  drain_t: 0..LookupLen;

  ctrl_t: enum { IDLE, HELD, WALK, ARMED, DRAIN };
  op_t: enum { OP_BANK, OP_ITEM, OP_CLEAR, OP_SYNC };

  item_rec: record
    value: val_t;
    member: array [view_t] of boolean;
  end;

  -- what one view shows
  view_rec: record
    bank: val_t;
    seen: array [item_t] of boolean;
    value: array [item_t] of val_t;   -- undefined where not seen
  end;

  lookup_rec: record
    busy: boolean;
    tag: view_t;
    step: step_t;
    expect: view_rec;
  end;

  engine_rec: record
    busy: boolean;
    op: op_t;
    item: item_t;
    value: val_t;
  end;

var
  epoch: view_t;
  ctrl: ctrl_t;
  phase: phase_t;
  drain: drain_t;
  reached: boolean;
  bank: array [view_t] of val_t;
  items: array [item_t] of item_rec;
  engine: engine_rec;
  walker_busy: boolean;
  walk_abandoned: boolean;
  walked: view_rec;                    -- shadow view at walk start
  lookups: array [lookup_t] of lookup_rec;

-- VIEWS

function view_of(v: view_t): view_rec;
var r: view_rec;
begin
  r.bank := bank[v];
  for i: item_t do
    r.seen[i] := items[i].member[v];
    if items[i].member[v] then
      r.value[i] := items[i].value;
    else
      undefine r.value[i];
    endif;
  endfor;
  return r;
end;

function same_view(a: view_rec; b: view_rec): boolean;
begin
  if a.bank != b.bank then
    return false;
  endif;
  for i: item_t do
    if a.seen[i] != b.seen[i] then
      return false;
    endif;
    if a.seen[i] then
      if a.value[i] != b.value[i] then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- Rumur cannot take a record returned by a function inside a property.
function shadow_walked(): boolean;
var shadow: view_rec;
begin
  shadow := view_of(1 - epoch);
  return same_view(walked, shadow);
end;

function locked(): boolean;
begin
  return ctrl = HELD | ctrl = WALK | ctrl = ARMED;
end;

-- COMMAND ENGINE

procedure clear_engine();
begin
  engine.busy := false;
  undefine engine.op;
  undefine engine.item;
  undefine engine.value;
end;

procedure accept(op: op_t; i: item_t; v: val_t);
begin
  engine.busy := true;
  engine.op := op;
  if op = OP_ITEM | op = OP_CLEAR then
    engine.item := i;
  endif;
  if op = OP_BANK | op = OP_ITEM then
    engine.value := v;
  endif;
end;

-- Host writes are accepted in IDLE and DRAIN and refused while the shadow
-- is locked; a refused write changes nothing and is not modelled further.
ruleset i: item_t; v: val_t do
  rule "host writes bank word"
    !engine.busy & (ctrl = IDLE | ctrl = DRAIN) & i = 0
  ==>
    accept(OP_BANK, i, v);
  end;

  rule "host writes item"
    !engine.busy & (ctrl = IDLE | ctrl = DRAIN)
  ==>
    accept(OP_ITEM, i, v);
  end;

  rule "host clears shadow bit"
    !engine.busy & (ctrl = IDLE | ctrl = DRAIN) & v = 0
  ==>
    accept(OP_CLEAR, i, v);
  end;
end;

rule "host starts sync"
  !engine.busy & (ctrl = IDLE | ctrl = DRAIN)
==>
  accept(OP_SYNC, 0, 0);
end;

-- The engine takes the shadow view at execution time. An item write that
-- would change an item of the active view is refused with an error.
rule "engine executes"
  engine.busy & !(HoldWritesInDrain & ctrl = DRAIN)
==>
var before: view_rec; after: view_rec; shadow: view_t;
begin
  before := view_of(epoch);
  shadow := 1 - epoch;
  switch engine.op
    case OP_BANK:
      bank[shadow] := engine.value;
    case OP_ITEM:
      if !items[engine.item].member[epoch] then
        items[engine.item].value := engine.value;
        items[engine.item].member[shadow] := true;
      endif;
    case OP_CLEAR:
      items[engine.item].member[shadow] := false;
    case OP_SYNC:
      bank[shadow] := bank[epoch];
      for i: item_t do
        items[i].member[shadow] := items[i].member[epoch];
      endfor;
  endswitch;
  after := view_of(epoch);
  assert same_view(before, after) "host command changed the active view";
  clear_engine();
end;

-- CONTROLLER

rule "host arms"
  ctrl = IDLE
==>
  ctrl := HELD;
  reached := false;
end;

procedure leave_walk();
begin
  if ctrl = WALK then
    walk_abandoned := true;
  endif;
  if ctrl = WALK | ctrl = ARMED then
    undefine walked;
  endif;
  ctrl := IDLE;
  reached := false;
end;

rule "host disarms"
  locked()
==>
  leave_walk();
end;

rule "timebase reaches activation time"
  locked() & !reached
==>
  reached := true;
end;

rule "timebase steps back before activation time"
  locked() & reached
==>
  reached := false;
end;

-- The arm is held until the engine is empty and no walk is running.
rule "arm released, walk starts"
  ctrl = HELD & !reached
  & !(HoldArmForEngine & engine.busy)
  & !(HoldArmForWalker & walker_busy)
==>
  assert !walker_busy "walk start while the walker is busy";
  ctrl := WALK;
  walker_busy := true;
  walked := view_of(1 - epoch);
end;

-- A completion is expected in WALK, or after the walk was abandoned.
ruleset ok: boolean do
  rule "walker completes"
    walker_busy
  ==>
    walker_busy := false;
    if walk_abandoned then
      walk_abandoned := false;
    elsif ctrl = WALK then
      if ok then
        ctrl := ARMED;
      else
        ctrl := IDLE;
        reached := false;
        undefine walked;
      endif;
    else
      error "walk completion that no state expects";
    endif;
  end;
end;

-- LOOKUPS AND CLOCK

procedure lookup_read(l: lookup_t);
var now: view_rec; s: step_t;
begin
  now := view_of(lookups[l].tag);
  s := lookups[l].step;
  if s = 0 then
    assert now.bank = lookups[l].expect.bank "lookup read a bank word its view did not hold at dispatch";
  else
    assert now.seen[s - 1] = lookups[l].expect.seen[s - 1] "lookup saw an item membership change";
    if now.seen[s - 1] then
      assert now.value[s - 1] = lookups[l].expect.value[s - 1] "lookup read an item value its view did not hold at dispatch";
    endif;
  endif;
end;

rule "tick"
  true
==>
var boundary: boolean; dispatched: boolean;
begin
  -- reads of this cycle
  for l: lookup_t do
    if lookups[l].busy then
      lookup_read(l);
      if lookups[l].step = LookupLen - 1 then
        lookups[l].busy := false;
        undefine lookups[l].tag;
        undefine lookups[l].step;
        undefine lookups[l].expect;
      else
        lookups[l].step := lookups[l].step + 1;
      endif;
    endif;
  endfor;

  -- drain count
  if ctrl = DRAIN then
    drain := drain - 1;
    if drain = 0 then
      ctrl := IDLE;
      undefine drain;
    endif;
  endif;

  -- late arm, compared in every cycle
  if (ctrl = HELD | ctrl = WALK) & reached then
    leave_walk();
  endif;

  -- The compare in the cycle before a boundary decides the flip, so the
  -- lookup dispatched at the boundary carries the new epoch.
  boundary := phase = SlotLen - 1;
  if boundary & ctrl = ARMED & reached then
    assert phase = SlotLen - 1 & ctrl = ARMED & reached "flip outside ARMED, the boundary or the activation time";
    assert shadow_walked() "flip activates content the walk did not cover";
    epoch := 1 - epoch;
    ctrl := DRAIN;
    reached := false;
    undefine walked;
    if ShortDrain then
      drain := DrainLen - 1;
    else
      drain := DrainLen;
    endif;
    if drain = 0 then
      ctrl := IDLE;
      undefine drain;
    endif;
  endif;

  if boundary then
    phase := 0;
    dispatched := false;
    for l: lookup_t do
      if !lookups[l].busy & !dispatched then
        lookups[l].busy := true;
        lookups[l].tag := epoch;
        lookups[l].step := 0;
        lookups[l].expect := view_of(epoch);
        dispatched := true;
      endif;
    endfor;
    assert dispatched "no free lookup at a boundary";
  else
    phase := phase + 1;
  endif;
end;

-- START

startstate
begin
  epoch := 0;
  ctrl := IDLE;
  phase := 0;
  undefine drain;
  reached := false;
  for v: view_t do
    bank[v] := 0;
  endfor;
  for i: item_t do
    items[i].value := 0;
    for v: view_t do
      items[i].member[v] := false;
    endfor;
  endfor;
  clear_engine();
  walker_busy := false;
  walk_abandoned := false;
  undefine walked;
  for l: lookup_t do
    lookups[l].busy := false;
    undefine lookups[l].tag;
    undefine lookups[l].step;
    undefine lookups[l].expect;
  endfor;
end;

-- PROPERTIES

invariant "shadow unchanged from walk start to flip"
  (ctrl = WALK | ctrl = ARMED) -> shadow_walked();

invariant "armed only with the walker idle"
  ctrl = ARMED -> !walker_busy;

liveness "controller returns to IDLE"
  ctrl = IDLE;

liveness "accepted command completes"
  !engine.busy;

liveness "walker finishes"
  !walker_busy;
