-- Zarasai-L2 bank pipeline, one rule firing per clock cycle.
-- One tag sub-bank holds one set of two ways that three lines compete for.
-- An operation is scheduled (S0), reads the sub-bank and its write buffer
-- (S1), decides against the tracker and the set (S2) and hands its tag and
-- directory write to the write buffer (S3), which drains into the sub-bank in
-- cycles without a read. The directory is abstracted to a version number that
-- every hit and fill changes, so a stale read shows up as a version mismatch.

const
  NUM_LINES: 3;
  NUM_WAYS: 2;
  TRACKER_ENTRIES: 2;
  SLOTS: 2;
  WB_DEPTH: 2;
  VERSIONS: 2;
  SWAP_LINE: 2;

  -- configuration, set by the Makefile
  ATOMIC: false;
  MERGE_ENABLE: true;
  SWAP_ENABLE: true;
  PLAN_BYPASS: false;
  PLAN_FILL_ENTRY: false;
  PLAN_RECORD_MOVE: false;

type
  Line: 0..NUM_LINES-1;
  Way: 0..NUM_WAYS-1;
  Version: 0..VERSIONS-1;
  Entry: 0..TRACKER_ENTRIES-1;
  SlotId: 0..SLOTS-1;

  WayState: record
    valid: boolean;
    tag: Line;
    version: Version;
  end;

  SetState: array [Way] of WayState;

  OpKind: enum { OP_NONE, OP_REQ, OP_FILL, OP_REPLAY, OP_COMP, OP_MOVEIN, OP_RESERVE };

  StageReg: record
    kind: OpKind;
    line: Line;
    slot: SlotId;
    entry: Entry;
    snapshot: SetState;
    write: boolean;
    write_way: Way;
    write_data: WayState;
  end;

  WakeOn: enum { W_LINE, W_ENTRY, W_EVICT };

  SlotState: enum { S_FREE, S_READY, S_PIPE, S_SLEEP };

  Slot: record
    state: SlotState;
    line: Line;
    wake: WakeOn;
  end;

  EntryState: enum { T_FREE, T_MISS, T_ACK, T_ACKED, T_COMP_PIPE, T_HANDOFF, T_RESERVED };

  TrackerEntry: record
    state: EntryState;
    line: Line;
  end;

  FillState: enum { F_FREE, F_READY, F_PIPE, F_REPLAY, F_REPLAY_PIPE, F_REPLAY_SLEEP };

  WriteEntry: record
    way: Way;
    data: WayState;
  end;

  SwapState: enum { SW_NONE, SW_RESERVE, SW_RESERVE_PIPE, SW_LOCKED, SW_MOVE_PIPE, SW_DONE };

  Source: enum { SRC_NONE, SRC_SLOT0, SRC_SLOT1, SRC_FILL, SRC_COMP0, SRC_COMP1, SRC_SWAP };

  Event: enum { EV_NONE, EV_REQ, EV_COMP0, EV_COMP1, EV_FILL, EV_FILL_MERGED, EV_EVICT_DONE, EV_SWAP };

var
  sets: SetState;
  ghost: SetState;
  write_count: 0..WB_DEPTH;
  write_buffer: array [0..WB_DEPTH-1] of WriteEntry;
  s1: StageReg;
  s2: StageReg;
  s3: StageReg;
  slots: array [SlotId] of Slot;
  tracker: array [Entry] of TrackerEntry;
  fill_state: FillState;
  fill_line: Line;
  fill_merged: boolean;
  merge_pending: array [Line] of boolean;
  evict_valid: boolean;
  evict_line: Line;
  swap: SwapState;
  reserved: Entry;
  draining: boolean;

-- Helpers

function ReadSet(): SetState;
var r: SetState;
begin
  r := sets;
  for i := 0 to WB_DEPTH - 1 do
    if i < write_count then
      r[write_buffer[i].way] := write_buffer[i].data;
    endif;
  end;
  return r;
end;

function FindWay(st: SetState; l: Line): 0..NUM_WAYS;
begin
  for w: Way do
    if st[w].valid & st[w].tag = l then
      return w;
    endif;
  end;
  return NUM_WAYS;
end;

function EntryOf(l: Line): 0..TRACKER_ENTRIES;
begin
  for e: Entry do
    if tracker[e].state != T_FREE & tracker[e].state != T_RESERVED & tracker[e].line = l then
      return e;
    endif;
  end;
  return TRACKER_ENTRIES;
end;

function FreeEntry(): 0..TRACKER_ENTRIES;
begin
  for e: Entry do
    if tracker[e].state = T_FREE then
      return e;
    endif;
  end;
  return TRACKER_ENTRIES;
end;

function Busy(l: Line): boolean;
begin
  return EntryOf(l) != TRACKER_ENTRIES;
end;

function Writers(): 0..4;
var n: 0..4;
begin
  n := 0;
  if s1.kind != OP_NONE then n := n + 1; endif;
  if s2.kind != OP_NONE then n := n + 1; endif;
  if s3.kind != OP_NONE then n := n + 1; endif;
  return n;
end;

procedure Wake(w: WakeOn; l: Line);
begin
  for s: SlotId do
    if slots[s].state = S_SLEEP & slots[s].wake = w & (w != W_LINE | slots[s].line = l) then
      slots[s].state := S_READY;
      undefine slots[s].wake;
    endif;
  end;
  if fill_state = F_REPLAY_SLEEP & (w != W_LINE | fill_line = l) then
    fill_state := F_REPLAY;
  endif;
end;

procedure ClearStage(var r: StageReg);
begin
  undefine r;
  r.kind := OP_NONE;
  r.write := false;
end;

-- Decide stage for a request from a slot or a merged request from the fill buffer.
-- Returns through the stage register whether a write follows.
procedure DecideRequest(var r: StageReg; st: SetState);
var e: 0..TRACKER_ENTRIES;
    w: 0..NUM_WAYS;
    sleep: boolean;
    wake: WakeOn;
    done: boolean;
begin
  sleep := false;
  done := false;
  e := EntryOf(r.line);
  w := FindWay(st, r.line);

  if evict_valid & evict_line = r.line then
    sleep := true;
    wake := W_EVICT;
  elsif e != TRACKER_ENTRIES & tracker[e].state = T_MISS then
    -- leaves as MERGE toward the OS home
    if MERGE_ENABLE then
      merge_pending[r.line] := true;
    endif;
    done := true;
  elsif e != TRACKER_ENTRIES & tracker[e].state = T_HANDOFF & r.kind = OP_REPLAY then
    tracker[e].state := T_ACK;
    r.write := true;
    r.write_way := w;
    r.write_data := st[w];
    r.write_data.version := (st[w].version + 1) % VERSIONS;
    done := true;
  elsif e != TRACKER_ENTRIES then
    sleep := true;
    wake := W_LINE;
  else
    e := FreeEntry();
    if e = TRACKER_ENTRIES then
      sleep := true;
      wake := W_ENTRY;
    elsif w != NUM_WAYS then
      tracker[e].state := T_ACK;
      tracker[e].line := r.line;
      r.write := true;
      r.write_way := w;
      r.write_data := st[w];
      r.write_data.version := (st[w].version + 1) % VERSIONS;
      done := true;
    else
      tracker[e].state := T_MISS;
      tracker[e].line := r.line;
      done := true;
    endif;
  endif;

  if r.kind = OP_REQ then
    if done then
      undefine slots[r.slot];
      slots[r.slot].state := S_FREE;
    elsif sleep then
      slots[r.slot].state := S_SLEEP;
      slots[r.slot].wake := wake;
    endif;
  else
    if done then
      fill_state := F_FREE;
      undefine fill_line;
      fill_merged := false;
    else
      fill_state := F_REPLAY_SLEEP;
    endif;
  endif;
end;

procedure DecideFill(var r: StageReg; st: SetState);
var e: 0..TRACKER_ENTRIES;
    w: 0..NUM_WAYS;
begin
  e := EntryOf(r.line);
  if e = TRACKER_ENTRIES | tracker[e].state != T_MISS then
    error "fill without a pending-miss record";
  endif;
  if FindWay(st, r.line) != NUM_WAYS then
    error "fill for a line already present";
  endif;

  -- way choice: invalid first, otherwise a way whose line is idle
  w := NUM_WAYS;
  for v: Way do
    if w = NUM_WAYS & !st[v].valid then w := v; endif;
  end;
  if w = NUM_WAYS & !evict_valid then
    for v: Way do
      if w = NUM_WAYS & !Busy(st[v].tag) then w := v; endif;
    end;
  endif;

  if w = NUM_WAYS then
    -- no way free and no room to evict, try again later
    fill_state := F_READY;
    return;
  endif;

  if st[w].valid then
    evict_valid := true;
    evict_line := st[w].tag;
  endif;
  r.write := true;
  r.write_way := w;
  r.write_data.valid := true;
  r.write_data.tag := r.line;
  r.write_data.version := 0;
  tracker[e].state := T_ACK;
  if fill_merged then
    fill_state := F_REPLAY;
  else
    fill_state := F_FREE;
    undefine fill_line;
  endif;
end;

procedure DecideComp(var r: StageReg);
var l: Line;
begin
  if tracker[r.entry].state != T_COMP_PIPE then
    error "completion for an idle entry";
  endif;
  l := tracker[r.entry].line;
  if !PLAN_FILL_ENTRY & (fill_state = F_REPLAY | fill_state = F_REPLAY_SLEEP) & fill_line = l then
    -- the entry passes straight to the merged request of this line
    tracker[r.entry].state := T_HANDOFF;
    if fill_state = F_REPLAY_SLEEP then
      fill_state := F_REPLAY;
    endif;
  else
    undefine tracker[r.entry];
    tracker[r.entry].state := T_FREE;
    Wake(W_LINE, l);
    Wake(W_ENTRY, l);
  endif;
end;

procedure DecideMoveIn(var r: StageReg);
var e: 0..TRACKER_ENTRIES;
begin
  if PLAN_RECORD_MOVE then
    e := FreeEntry();
    if e = TRACKER_ENTRIES then
      error "swap stream waits under lock for a tracker entry";
    endif;
  else
    e := reserved;
    if tracker[e].state != T_RESERVED then
      error "moved record without its reserved entry";
    endif;
  endif;
  tracker[e].state := T_MISS;
  tracker[e].line := SWAP_LINE;
  swap := SW_DONE;
end;

procedure DecideReserve(var r: StageReg);
var e: 0..TRACKER_ENTRIES;
begin
  e := FreeEntry();
  if e = TRACKER_ENTRIES then
    swap := SW_RESERVE;
  else
    tracker[e].state := T_RESERVED;
    reserved := e;
    swap := SW_LOCKED;
  endif;
end;

procedure Decide(var r: StageReg; st: SetState);
begin
  if r.kind = OP_REQ | r.kind = OP_REPLAY | r.kind = OP_FILL then
    if st != ghost then
      error "read after write sees an old tag or directory state";
    endif;
  endif;
  switch r.kind
  case OP_REQ, OP_REPLAY:
    DecideRequest(r, st);
  case OP_FILL:
    DecideFill(r, st);
  case OP_COMP:
    DecideComp(r);
  case OP_MOVEIN:
    DecideMoveIn(r);
  case OP_RESERVE:
    DecideReserve(r);
  endswitch;
  if r.write then
    ghost[r.write_way] := r.write_data;
  endif;
end;

function Eligible(src: Source): boolean;
begin
  switch src
  case SRC_NONE: return true;
  case SRC_SLOT0: return slots[0].state = S_READY;
  case SRC_SLOT1: return slots[1].state = S_READY;
  case SRC_FILL: return fill_state = F_READY | fill_state = F_REPLAY;
  case SRC_COMP0: return tracker[0].state = T_ACKED;
  case SRC_COMP1: return tracker[1].state = T_ACKED;
  case SRC_SWAP: return swap = SW_LOCKED | swap = SW_RESERVE;
  endswitch;
  return false;
end;

function Quiet(): boolean;
begin
  return s1.kind = OP_NONE & s2.kind = OP_NONE & s3.kind = OP_NONE
    & (forall s: SlotId do slots[s].state = S_FREE end)
    & (forall e: Entry do tracker[e].state = T_FREE end)
    & fill_state = F_FREE & !evict_valid & (swap = SW_NONE | swap = SW_DONE);
end;

startstate "reset"
begin
  undefine sets;
  for w: Way do sets[w].valid := false; end;
  ghost := sets;
  write_count := 0;
  undefine write_buffer;
  ClearStage(s1);
  ClearStage(s2);
  ClearStage(s3);
  for s: SlotId do
    undefine slots[s];
    slots[s].state := S_FREE;
  end;
  for e: Entry do
    undefine tracker[e];
    tracker[e].state := T_FREE;
  end;
  fill_state := F_FREE;
  undefine fill_line;
  fill_merged := false;
  for l: Line do merge_pending[l] := false; end;
  evict_valid := false;
  undefine evict_line;
  swap := SW_NONE;
  undefine reserved;
  draining := false;
end;

ruleset src: Source; ev: Event; l: Line do
  rule "clock"
    Eligible(src)
    & (src = SRC_NONE | Writers() + write_count < WB_DEPTH + 1)
    & (ev = EV_NONE | l = 0 | ev = EV_REQ | ev = EV_FILL | ev = EV_FILL_MERGED)
    & !(draining & (ev = EV_REQ | ev = EV_SWAP))
    & !(draining & src = SRC_NONE & ev = EV_NONE & s1.kind = OP_NONE & s2.kind = OP_NONE
        & s3.kind = OP_NONE & write_count = 0)
  ==>
  var st: SetState;
      e: 0..TRACKER_ENTRIES;
      s: 0..SLOTS;
  begin
    -- S3: write into the write buffer
    if s3.kind != OP_NONE & s3.write then
      if write_count = WB_DEPTH then
        error "write buffer overflow";
      endif;
      write_buffer[write_count].way := s3.write_way;
      write_buffer[write_count].data := s3.write_data;
      write_count := write_count + 1;
    endif;

    -- S2: decide
    if s2.kind != OP_NONE then
      if PLAN_BYPASS then
        st := s2.snapshot;
      else
        st := ReadSet();
      endif;
      Decide(s2, st);
    endif;

    -- S1: sub-bank read with write-buffer bypass
    if s1.kind != OP_NONE & PLAN_BYPASS then
      s1.snapshot := ReadSet();
    endif;

    -- drain one buffered write when the port is idle
    if s1.kind = OP_NONE & write_count > 0 then
      sets[write_buffer[0].way] := write_buffer[0].data;
      for i := 0 to WB_DEPTH - 2 do
        write_buffer[i] := write_buffer[i + 1];
      end;
      undefine write_buffer[WB_DEPTH - 1];
      write_count := write_count - 1;
    endif;

    -- advance
    s3 := s2;
    undefine s3.snapshot;
    if !s3.write then
      undefine s3.write_way;
      undefine s3.write_data;
    endif;
    s2 := s1;
    ClearStage(s1);

    -- S0: schedule
    switch src
    case SRC_SLOT0, SRC_SLOT1:
      if src = SRC_SLOT0 then s := 0; else s := 1; endif;
      s1.kind := OP_REQ;
      s1.line := slots[s].line;
      s1.slot := s;
      slots[s].state := S_PIPE;
    case SRC_FILL:
      s1.line := fill_line;
      if fill_state = F_READY then
        s1.kind := OP_FILL;
        fill_state := F_PIPE;
      else
        s1.kind := OP_REPLAY;
        fill_state := F_REPLAY_PIPE;
      endif;
    case SRC_COMP0, SRC_COMP1:
      if src = SRC_COMP0 then e := 0; else e := 1; endif;
      s1.kind := OP_COMP;
      s1.entry := e;
      tracker[e].state := T_COMP_PIPE;
    case SRC_SWAP:
      if swap = SW_RESERVE then
        s1.kind := OP_RESERVE;
        swap := SW_RESERVE_PIPE;
      else
        s1.kind := OP_MOVEIN;
        swap := SW_MOVE_PIPE;
      endif;
    endswitch;

    -- without pipeline timing the operation completes in its own cycle
    if ATOMIC & s1.kind != OP_NONE then
      Decide(s1, ghost);
      if s1.write then
        sets[s1.write_way] := s1.write_data;
      endif;
      ClearStage(s1);
    endif;

    -- environment
    switch ev
    case EV_REQ:
      s := SLOTS;
      for i: SlotId do
        if s = SLOTS & slots[i].state = S_FREE then s := i; endif;
      end;
      if s != SLOTS & (l != SWAP_LINE | swap = SW_DONE) then
        slots[s].state := S_READY;
        slots[s].line := l;
      endif;
    case EV_COMP0, EV_COMP1:
      if ev = EV_COMP0 then e := 0; else e := 1; endif;
      if tracker[e].state = T_ACK then
        tracker[e].state := T_ACKED;
      endif;
    case EV_FILL, EV_FILL_MERGED:
      e := EntryOf(l);
      if ev = EV_FILL_MERGED & !MERGE_ENABLE then
        e := TRACKER_ENTRIES;
      endif;
      if fill_state = F_FREE & e != TRACKER_ENTRIES then
        if tracker[e].state = T_MISS then
          fill_state := F_READY;
          fill_line := l;
          fill_merged := (ev = EV_FILL_MERGED) & merge_pending[l];
          merge_pending[l] := false;
        endif;
      endif;
    case EV_EVICT_DONE:
      if evict_valid then
        evict_valid := false;
        Wake(W_EVICT, evict_line);
        undefine evict_line;
      endif;
    case EV_SWAP:
      if swap = SW_NONE & SWAP_ENABLE then
        if PLAN_RECORD_MOVE then
          swap := SW_LOCKED;
        else
          swap := SW_RESERVE;
        endif;
      endif;
    endswitch;
  end;
end;

-- Deadlock check: once draining, no request or swap starts and idle cycles
-- are not offered, so a state with work left and no enabled rule is reported.

rule "drain starts"
  !draining
==>
begin
  draining := true;
end;

rule "drain ends"
  draining & Quiet()
==>
begin
  draining := false;
end;

invariant "no line in two ways"
  forall v: Way do forall w: Way do
    (v != w & ghost[v].valid & ghost[w].valid) -> ghost[v].tag != ghost[w].tag
  end end;

invariant "no line both cached and in the eviction buffer"
  evict_valid -> FindWay(ghost, evict_line) = NUM_WAYS;

invariant "one tracker entry per line"
  forall d: Entry do forall e: Entry do
    (d != e & tracker[d].state != T_FREE & tracker[d].state != T_RESERVED
      & tracker[e].state != T_FREE & tracker[e].state != T_RESERVED)
    -> tracker[d].line != tracker[e].line
  end end;

invariant "a pending-miss record has no cached copy"
  forall e: Entry do
    tracker[e].state = T_MISS -> FindWay(ghost, tracker[e].line) = NUM_WAYS
  end;

invariant "write buffer within bounds"
  write_count <= WB_DEPTH;
