-- Zarasai-L2 engine operation queue and the stage A picks of both lanes, one
-- rule firing per clock cycle. The age and hold bits are kept as
-- zl2_tagdir_engine keeps them, and a ghost rank per entry records the push
-- order that they must follow. With LANE_D_INSTALLS, lane D also takes an
-- install in a cycle without demand, and the mover has a second port for
-- installs.

const
  QUEUE_N: 3;
  NUM_INDICES: 3;
  NUM_SUBS: 2;

  -- configuration, set by the Makefile
  PLAN_INDEX_ONLY: false;
  PLAN_KEEP_STALE: false;
  LANE_D_INSTALLS: false;
  -- ruleset sizes of the lane-D install choices, 0 without them so that the
  -- other configurations fire no more rules than before
  INSTALL_CHOICES: 0;
  PORT2_CHOICES: 0;
  PORT2_INDICES: 0;
  PLAN_INSTALL_SAME_SUB: false;
  PLAN_INSTALL_PORTS: false;

type
  Slot: 0..QUEUE_N-1;
  Count: 0..QUEUE_N;
  Index: 0..NUM_INDICES-1;
  Sub: 0..NUM_SUBS;
  Choice: 0..INSTALL_CHOICES;
  Port2Choice: 0..PORT2_CHOICES;
  Index2: 0..PORT2_INDICES;
  -- replays go down lane D, tracker reservations and releases down lane E,
  -- and both are barriers in the queue. Installs may take either lane.
  Kind: enum { K_LINE, K_INSTALL, K_REPLAY, K_TRACKER };

  Entry: record
    valid: boolean;
    index: Index;
    kind: Kind;
    needs_idle: boolean;
    older: array [Slot] of boolean;
    hold: array [Slot] of boolean;
    rank: Slot;
  end;

var
  queue: array [Slot] of Entry;
  draining: boolean;

-- Helpers

function SubOf(i: Index): Sub;
begin
  return i % NUM_SUBS;
end;

function Barrier(k: Kind): boolean;
begin
  return k = K_REPLAY | k = K_TRACKER;
end;

function Held(k: Slot): boolean;
begin
  for j: Slot do
    if queue[j].valid & queue[k].hold[j] then
      return true;
    endif;
  end;
  return false;
end;

function Oldest(): Count;
begin
  for k: Slot do
    if queue[k].valid & queue[k].rank = 0 then return k; endif;
  end;
  return QUEUE_N;
end;

function ValidCount(): Count;
var n: Count;
begin
  n := 0;
  for j: Slot do
    if queue[j].valid then n := n + 1; endif;
  end;
  return n;
end;

function FreeSlot(): Count;
begin
  for k: Slot do
    if !queue[k].valid then return k; endif;
  end;
  return QUEUE_N;
end;

function SecondFreeSlot(): Count;
var first: boolean;
begin
  first := true;
  for k: Slot do
    if !queue[k].valid then
      if !first then return k; endif;
      first := false;
    endif;
  end;
  return QUEUE_N;
end;

-- Lane E candidate beside a lane-D pick in sub-bank d (NUM_SUBS for none)
function Fits(k: Slot; d: Sub; replay_taken: boolean): boolean;
begin
  return queue[k].valid & queue[k].kind != K_REPLAY & !Held(k) & SubOf(queue[k].index) != d
      & (!queue[k].needs_idle | (d = NUM_SUBS & !replay_taken));
end;

function OldestFit(d: Sub; replay_taken: boolean): Count;
var pick: Count;
    blocked: boolean;
begin
  pick := QUEUE_N;
  for k: Slot do
    if Fits(k, d, replay_taken) then
      blocked := false;
      for j: Slot do
        if Fits(j, d, replay_taken) & queue[k].older[j] then
          blocked := true;
        endif;
      end;
      if !blocked then
        assert pick = QUEUE_N "two lane-E picks in one cycle";
        pick := k;
      endif;
    endif;
  end;
  return pick;
end;

-- Lane D's install in a cycle without demand. It never takes the cycle from
-- the entry that lane E would take with lane D empty: when that entry needs
-- the shared ports lane D stays empty, and otherwise the install must be that
-- entry or lie in another sub-bank.
function InstallPick(): Count;
var o: Count;
    pick: Count;
    blocked: boolean;
begin
  o := OldestFit(NUM_SUBS, false);
  if o = QUEUE_N then
    return QUEUE_N;
  endif;
  if queue[o].needs_idle & !PLAN_INSTALL_PORTS then
    return QUEUE_N;
  endif;
  if queue[o].kind = K_INSTALL then
    return o;
  endif;
  pick := QUEUE_N;
  for k: Slot do
    if queue[k].valid & queue[k].kind = K_INSTALL & !Held(k)
        & (PLAN_INSTALL_SAME_SUB | SubOf(queue[k].index) != SubOf(queue[o].index)) then
      blocked := false;
      for j: Slot do
        if queue[j].valid & queue[j].kind = K_INSTALL & !Held(j) & queue[k].older[j]
            & (PLAN_INSTALL_SAME_SUB | SubOf(queue[j].index) != SubOf(queue[o].index)) then
          blocked := true;
        endif;
      end;
      if !blocked then
        pick := k;
      endif;
    endif;
  end;
  return pick;
end;

function ReplayOffer(): Count;
begin
  for k: Slot do
    if queue[k].valid & queue[k].kind = K_REPLAY & !Held(k) then
      return k;
    endif;
  end;
  return QUEUE_N;
end;

-- An entry leaves: the ghost ranks close up behind it. The fields of a free
-- entry are never read, so they are cleared to keep the state space small,
-- but its age and hold bits stay as the queue leaves them.
procedure Leave(x: Slot);
begin
  for j: Slot do
    if queue[j].valid & j != x & queue[j].rank > queue[x].rank then
      queue[j].rank := queue[j].rank - 1;
    endif;
  end;
  queue[x].valid := false;
  queue[x].index := 0;
  queue[x].kind := K_LINE;
  queue[x].needs_idle := false;
  queue[x].rank := 0;
end;

-- A push into entry m: its age and hold bits come from the entries valid at
-- the start of the cycle and, for the second port, the first port's entry
procedure Push(m: Slot; index: Index; kind: Kind; needs_idle: boolean;
               valid_before: array [Slot] of boolean);
begin
  for k: Slot do
    if k != m & !PLAN_KEEP_STALE then
      queue[k].older[m] := false;
      queue[k].hold[m] := false;
    endif;
  end;
  queue[m].index := index;
  queue[m].kind := kind;
  queue[m].needs_idle := needs_idle;
  for j: Slot do
    queue[m].older[j] := valid_before[j];
    if PLAN_INDEX_ONLY then
      queue[m].hold[j] := valid_before[j] & queue[j].index = index;
    else
      queue[m].hold[j] := valid_before[j]
          & (queue[j].index = index | Barrier(queue[j].kind) | Barrier(kind));
    endif;
  end;
end;

-- Ghost checks of a leaving entry against the push order
procedure CheckLeave(x: Slot);
begin
  for j: Slot do
    if queue[j].valid & j != x & queue[j].rank < queue[x].rank then
      assert !Barrier(queue[x].kind) "a barrier leaves past an older entry";
      assert queue[j].index != queue[x].index "an operation passes an older one of its line index";
      assert !Barrier(queue[j].kind) "an operation passes an older barrier";
    endif;
  end;
end;

startstate "reset"
begin
  for k: Slot do
    undefine queue[k];
    queue[k].valid := false;
    for j: Slot do
      queue[k].older[j] := false;
      queue[k].hold[j] := false;
    end;
    queue[k].rank := 0;
    queue[k].index := 0;
    queue[k].kind := K_LINE;
    queue[k].needs_idle := false;
  end;
  draining := false;
end;

-- One cycle: lane D picks demand in sub-bank d or nothing, takes the oldest
-- replay when it picks no demand, or else an install, lane E takes the
-- oldest entry that fits when it is open, and the mover may push one
-- operation, and an install on its second port. While draining, demand and
-- the mover stop and every cycle must take an entry, so a queue that cannot
-- empty shows up as a deadlock.
ruleset d: Sub; take_replay: boolean; take_install_choice: Choice; lane_e_open: boolean;
        push: boolean; index: Index; kind: Kind; needs_idle: boolean;
        push2_choice: Port2Choice; index2: Index2; needs_idle2_choice: Port2Choice do
  alias take_install: take_install_choice = 1;
        push2: push2_choice = 1;
        needs_idle2: needs_idle2_choice = 1 do
  rule "cycle"
    (!draining | (d = NUM_SUBS & !push & !push2 & lane_e_open
                  & ((take_replay & ReplayOffer() != QUEUE_N)
                     | (!take_replay & OldestFit(NUM_SUBS, false) != QUEUE_N))))
    & (push | (index = 0 & kind = K_LINE & !needs_idle))
    & (push2 | (index2 = 0 & !needs_idle2))
    & (LANE_D_INSTALLS | (!take_install & !push2 & kind != K_INSTALL))
    & (!push2 | ValidCount() + 2 <= QUEUE_N)
    & (!take_replay | (d = NUM_SUBS & ReplayOffer() != QUEUE_N))
    & (!take_install | (d = NUM_SUBS & !take_replay & lane_e_open))
    & (kind = K_LINE | kind = K_INSTALL | needs_idle = (kind = K_TRACKER))
  ==>
  var valid_before: array [Slot] of boolean;
      r: Count;
      i: Count;
      e: Count;
      o: Count;
      m: Count;
      m2: Count;
      de: Sub;
  begin
    for k: Slot do valid_before[k] := queue[k].valid; end;
    m := FreeSlot();
    m2 := SecondFreeSlot();
    o := Oldest();

    r := QUEUE_N;
    if take_replay then
      r := ReplayOffer();
    endif;
    i := QUEUE_N;
    if take_install then
      i := InstallPick();
    endif;
    de := d;
    if i != QUEUE_N then
      de := SubOf(queue[i].index);
    endif;
    e := QUEUE_N;
    if lane_e_open & r = QUEUE_N then
      e := OldestFit(de, take_replay);
    endif;

    if r != QUEUE_N then
      CheckLeave(r);
    endif;
    if i != QUEUE_N then
      CheckLeave(i);
      if e != QUEUE_N then
        assert SubOf(queue[i].index) != SubOf(queue[e].index) "two engine picks in one sub-bank";
      endif;
    endif;
    if e != QUEUE_N then
      CheckLeave(e);
      for j: Slot do
        if queue[j].valid & j != e & j != i & queue[j].rank < queue[e].rank then
          assert !Fits(j, de, take_replay) "lane E passes an older entry that fits";
        endif;
      end;
    endif;

    -- A cycle in which lane D picks no demand and lane E is open takes the
    -- oldest entry, unless it is a replay that lane D did not take
    if d = NUM_SUBS & !take_replay & lane_e_open & o != QUEUE_N then
      if queue[o].kind != K_REPLAY then
        assert o = e | o = i "a cycle without demand leaves the oldest entry waiting";
      endif;
    endif;

    -- Pushes into the lowest entries free at the start of the cycle
    if push & m != QUEUE_N then
      Push(m, index, kind, needs_idle, valid_before);
    endif;
    if push2 then
      if push & m != QUEUE_N then
        valid_before[m] := true;
        Push(m2, index2 % NUM_INDICES, K_INSTALL, needs_idle2, valid_before);
      else
        Push(m, index2 % NUM_INDICES, K_INSTALL, needs_idle2, valid_before);
      endif;
    endif;

    if r != QUEUE_N then
      Leave(r);
    endif;
    if e != QUEUE_N then
      Leave(e);
    endif;
    if i != QUEUE_N then
      Leave(i);
    endif;
    if push & m != QUEUE_N then
      queue[m].valid := true;
      queue[m].rank := ValidCount() - 1;
    endif;
    if push2 then
      if push & m != QUEUE_N then
        queue[m2].valid := true;
        queue[m2].rank := ValidCount() - 1;
      else
        queue[m].valid := true;
        queue[m].rank := ValidCount() - 1;
      endif;
    endif;
  end;
  end;
end;

rule "drain starts"
  !draining
==>
begin
  draining := true;
end;

rule "drain ends"
  draining & ValidCount() = 0
==>
begin
  draining := false;
end;

invariant "age bits follow the push order"
  forall k: Slot do forall j: Slot do
    (queue[k].valid & queue[j].valid & j != k)
    -> (queue[k].older[j] = (queue[j].rank < queue[k].rank))
  end end;

invariant "ranks are distinct"
  forall k: Slot do forall j: Slot do
    (queue[k].valid & queue[j].valid & j != k) -> queue[k].rank != queue[j].rank
  end end;

invariant "the oldest entry is never held"
  forall k: Slot do
    (queue[k].valid & queue[k].rank = 0) -> !Held(k)
  end;
