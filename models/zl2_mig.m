-- Zarasai-L2 swap control: permits, frame choice, the four table changes
-- with refusals and homing swaps, pins and one-bank swaps.
-- Frame f below NUM_PAGES sits in bank f / FRAMES_PER_BANK, and page p has
-- frame p as its own frame and that frame's bank as its OS home. The
-- phantom frames above them have no own page and start empty, so a swap
-- into one leaves the other frame empty. The forward table of a bank holds
-- entries for its home pages and the inverse table entries for its frames,
-- each with FWD_WAYS and INV_WAYS entries in one set, and an inverse entry
-- naming a non-phantom frame's own page marks the frame empty. The lines of
-- a frame are one token (data, NONE when empty), which the message model
-- follows in detail; here the stream moves the two tokens at once.

const
  NUM_BANKS: 2;

  -- configuration, set by the Makefile
  FRAMES_PER_BANK: 2;
  PHANTOMS_PER_BANK: 1;
  FWD_WAYS: 1;
  INV_WAYS: 1;
  MAX_MOVES: 2;  -- migrations asked for by the placement logic
  MAX_PINS: 1;  -- software pins
  PAIR_RULE: true;  -- a permit needs both banks out of any swap
  PLAN_VICTIM: false;  -- nothing but the victim's own pin bit keeps a pinned page in place
  PLAN_HOMING_EARLY: false;  -- a homing swap reads its frames before its permit
  PLAN_EMPTY_REMOVAL: false;  -- emptying a non-phantom frame removes its inverse entry

  NUM_PAGES: NUM_BANKS * FRAMES_PER_BANK;
  NUM_FRAMES: NUM_BANKS * (FRAMES_PER_BANK + PHANTOMS_PER_BANK);
  NONE: NUM_PAGES;  -- no occupant

type
  Bank: 0..NUM_BANKS-1;
  Frame: 0..NUM_FRAMES-1;
  Page: 0..NUM_PAGES-1;
  Occupant: 0..NUM_PAGES;
  Holder: 0..NUM_BANKS;  -- NUM_BANKS for none

  Kind: enum { S_MOVE, S_PIN, S_PIN_HERE, S_HOME };
  Phase: enum { E_IDLE, E_PERMIT, E_FRAME, E_RESERVE, E_LOCKED, E_COMMITTED, E_MOVED };
  Room: enum { R_NONE, R_NEW, R_REPLACE };

  FwdEntry: record
    valid: boolean;
    frame: Frame;
    pin: boolean;
  end;

  InvEntry: record
    valid: boolean;
    page: Page;
  end;

  Engine: record
    phase: Phase;
    kind: Kind;
    own: Frame;  -- P, holding page Q
    page: Occupant;
    dest: Bank;  -- D
    fixed: boolean;
    other: Frame;  -- P', holding page Q'
    other_page: Occupant;
    step: 0..4;
    room: array [0..3] of Room;  -- fwd Q, fwd Q', inv P, inv P'
  end;

  -- A homing swap exchanges frame key with the frame where page key lives,
  -- for a forward victim (page key) and an inverse victim (frame key) alike.
  Victim: record
    forward: boolean;
    key: Frame;
  end;

  Homing: record
    count: 0..1;
    item: array [0..0] of Victim;
  end;

var
  fwd: array [Page] of FwdEntry;
  inv: array [Frame] of InvEntry;
  data: array [Frame] of Occupant;
  locked: array [Frame] of boolean;
  held: array [Frame] of Holder;
  engine: array [Bank] of Engine;
  homing: array [Bank] of Homing;
  permit: array [Bank] of boolean;
  moves: 0..MAX_MOVES;
  pins: 0..MAX_PINS;
  draining: boolean;

function Phantom(f: Frame): boolean;
begin
  return f >= NUM_PAGES;
end;

function FrameBank(f: Frame): Bank;
begin
  if Phantom(f) then return (f - NUM_PAGES) / PHANTOMS_PER_BANK; endif;
  return f / FRAMES_PER_BANK;
end;

function Home(p: Page): Bank;
begin
  return p / FRAMES_PER_BANK;
end;

function FwdFrame(p: Page): Frame;
begin
  if fwd[p].valid then return fwd[p].frame; endif;
  return p;
end;

function InvPage(f: Frame): Occupant;
begin
  if inv[f].valid then
    if !Phantom(f) & inv[f].page = f then return NONE; endif;
    return inv[f].page;
  endif;
  if Phantom(f) then return NONE; endif;
  return f;
end;

function Pinned(p: Occupant): boolean;
begin
  if p = NONE then return false; endif;
  return fwd[p].valid & fwd[p].pin;
end;

-- an inverse change to occupant p writes an entry, rather than removing one
function WritesInverse(f: Frame; p: Occupant): boolean;
begin
  if p = NONE then return !Phantom(f) & !PLAN_EMPTY_REMOVAL; endif;
  return p != f;
end;

-- Table changes: 0 forward entry of Q at HOME(Q), 1 forward entry of Q' at
-- HOME(Q'), 2 inverse entry of P at B, 3 inverse entry of P' at D.

function ChangeHolder(b: Bank; i: 0..3): Bank;
begin
  alias e: engine[b] do
    switch i
    case 0: return Home(e.page);
    case 1: return Home(e.other_page);
    case 2: return FrameBank(e.own);
    else return FrameBank(e.other);
    endswitch;
  end;
end;

function ChangeForward(i: 0..3): boolean;
begin
  return i < 2;
end;

-- no forward change for a page that does not exist
function ChangeNeeded(b: Bank; i: 0..3): boolean;
begin
  alias e: engine[b] do
    switch i
    case 0: return e.page != NONE;
    case 1: return e.other_page != NONE;
    else return true;
    endswitch;
  end;
end;

-- a change that writes an entry where the key has none needs a free way
function ChangeNew(b: Bank; i: 0..3): boolean;
begin
  alias e: engine[b] do
    if e.kind = S_PIN_HERE then
      return i = 0 & !fwd[e.page].valid;
    endif;
    if !ChangeNeeded(b, i) then return false; endif;
    switch i
    case 0: return !fwd[e.page].valid & (e.other != e.page | e.kind = S_PIN);
    case 1: return !fwd[e.other_page].valid & e.own != e.other_page;
    case 2: return !inv[e.own].valid & WritesInverse(e.own, e.other_page);
    else return !inv[e.other].valid & WritesInverse(e.other, e.page);
    endswitch;
  end;
end;

function Used(h: Bank; forward: boolean): 0..NUM_FRAMES+4;
var n: 0..NUM_FRAMES+4;
begin
  n := 0;
  for p: Page do
    if forward & Home(p) = h & fwd[p].valid then n := n + 1; endif;
  end;
  for f: Frame do
    if !forward & FrameBank(f) = h & inv[f].valid then n := n + 1; endif;
  end;
  for b: Bank do
    for i := 0 to 3 do
      if engine[b].phase != E_IDLE & engine[b].room[i] = R_NEW
         & ChangeForward(i) = forward & ChangeHolder(b, i) = h then
        n := n + 1;
      endif;
    end;
  end;
  return n;
end;

function Full(h: Bank; forward: boolean): boolean;
begin
  if forward then return Used(h, true) >= FWD_WAYS; endif;
  return Used(h, false) >= INV_WAYS;
end;

-- A holder names as victim any entry that is neither pinned nor locked.
function VictimAllowed(h: Bank; forward: boolean; key: Frame): boolean;
begin
  if forward then
    if Phantom(key) then return false; endif;
    return Home(key) = h & fwd[key].valid & fwd[key].frame != key
         & !Pinned(key) & !locked[fwd[key].frame] & !locked[key];
  endif;
  return FrameBank(key) = h & inv[key].valid & !Pinned(inv[key].page) & !locked[key];
end;

-- The holder of a pinned page's forward entry refuses a change that moves
-- the page, unless it is the page's own pin swap.
function PinRefused(b: Bank; i: 0..3): boolean;
begin
  alias e: engine[b] do
    if PLAN_VICTIM | e.kind = S_PIN_HERE then return false; endif;
    if i = 0 then return Pinned(e.page) & e.other != e.own & e.kind != S_PIN; endif;
    if i = 1 then return Pinned(e.other_page) & e.other != e.own; endif;
    return false;
  end;
end;

procedure Hold(f: Frame; b: Bank);
begin
  if held[f] != NUM_BANKS & held[f] != b then
    error "a frame is in two swaps";
  endif;
  held[f] := b;
end;

procedure Release(b: Bank);
begin
  for f: Frame do
    if held[f] = b then held[f] := NUM_BANKS; locked[f] := false; endif;
  end;
  if engine[b].phase != E_PERMIT then
    permit[b] := false;
    permit[engine[b].dest] := false;
  endif;
  undefine engine[b];
  engine[b].phase := E_IDLE;
end;

procedure Start(b: Bank; k: Kind; p: Frame; d: Bank);
begin
  alias e: engine[b] do
    undefine e;
    e.phase := E_PERMIT;
    e.kind := k;
    e.own := p;
    e.page := InvPage(p);
    e.dest := d;
    e.fixed := false;
    e.step := 0;
    for i := 0 to 3 do e.room[i] := R_NONE; end;
  end;
end;

procedure Queue(h: Bank; v: Victim);
begin
  alias q: homing[h] do
    -- a holder keeps one victim, and names none while it has one
    if q.count = 1 then
      return;
    endif;
    q.item[q.count] := v;
    q.count := q.count + 1;
  end;
end;

procedure WriteForward(p: Occupant; f: Frame; pin: boolean);
begin
  if p = NONE then return; endif;
  if f = p & !pin then
    undefine fwd[p];
    fwd[p].valid := false;
  else
    fwd[p].valid := true;
    fwd[p].frame := f;
    fwd[p].pin := pin;
  endif;
end;

procedure WriteInverse(f: Frame; p: Occupant);
begin
  if !WritesInverse(f, p) then
    undefine inv[f];
    inv[f].valid := false;
  elsif p = NONE then
    inv[f].valid := true;
    inv[f].page := f;
  else
    inv[f].valid := true;
    inv[f].page := p;
  endif;
end;

function PermitPartner(b: Bank): Bank;
begin
  if engine[b].kind = S_HOME & !PLAN_HOMING_EARLY then
    return FrameBank(FwdFrame(engine[b].own));
  endif;
  return engine[b].dest;
end;

function Idle(): boolean;
begin
  return forall b: Bank do engine[b].phase = E_IDLE & homing[b].count = 0 end;
end;

startstate "reset"
begin
  undefine fwd;
  undefine inv;
  undefine engine;
  undefine homing;
  for p: Page do
    fwd[p].valid := false;
  end;
  for f: Frame do
    inv[f].valid := false;
    data[f] := Phantom(f) ? NONE : f;
    locked[f] := false;
    held[f] := NUM_BANKS;
  end;
  for b: Bank do
    engine[b].phase := E_IDLE;
    homing[b].count := 0;
    permit[b] := false;
  end;
  moves := 0;
  pins := 0;
  draining := false;
end;

-- Requests

ruleset b: Bank; p: Frame; d: Bank do

  rule "placement asks for a migration"
    !draining & moves < MAX_MOVES
    & engine[b].phase = E_IDLE & homing[b].count = 0
    & FrameBank(p) = b & d != b & held[p] = NUM_BANKS & InvPage(p) != NONE & !Pinned(InvPage(p))
  ==>
  begin
    moves := moves + 1;
    Start(b, S_MOVE, p, d);
  end;

  -- the pin command reaches the bank that holds the page
  rule "software pins a page"
    !draining & pins < MAX_PINS
    & engine[b].phase = E_IDLE & FrameBank(p) = b & InvPage(p) != NONE & !Pinned(InvPage(p))
  ==>
  begin
    pins := pins + 1;
    if d = b then
      Start(b, S_PIN_HERE, p, d);
    else
      Start(b, S_PIN, p, d);
    endif;
  end;

end;

ruleset b: Bank do

  -- a homing swap rereads its entry when it starts
  rule "engine starts a homing swap"
    engine[b].phase = E_IDLE & homing[b].count > 0
  ==>
  var v: Victim;
      there: Frame;
      go: boolean;
  begin
    v := homing[b].item[0];
    undefine homing[b];
    homing[b].count := 0;

    -- a phantom frame has no own page to bring back
    go := !Phantom(v.key);
    if go then
      there := FwdFrame(v.key);
      go := there != v.key & (v.forward -> fwd[v.key].valid);
    endif;
    if go then
      Start(b, S_HOME, v.key, FrameBank(there));
      engine[b].fixed := true;
      engine[b].other := there;
    endif;
  end;

  -- Permits. A migration may be refused. A pin and a homing swap wait for
  -- the pair and for their frames, and a pin fails when its page has left
  -- its frame meanwhile.
  rule "arbiter grants permit"
    engine[b].phase = E_PERMIT
    & (PAIR_RULE -> !permit[b] & !permit[PermitPartner(b)])
    & held[engine[b].own] = NUM_BANKS & !locked[engine[b].own]
    & (engine[b].kind = S_HOME & PLAN_HOMING_EARLY
       -> held[engine[b].other] = NUM_BANKS & !locked[engine[b].other])
    & (engine[b].kind = S_HOME & !PLAN_HOMING_EARLY
       -> held[FwdFrame(engine[b].own)] = NUM_BANKS & !locked[FwdFrame(engine[b].own)])
  ==>
  begin
    alias e: engine[b] do
      -- a homing swap reads where its page lives once it holds the permit,
      -- and is dropped when the page has gone home meanwhile
      if e.kind = S_HOME & !PLAN_HOMING_EARLY then
        e.other := FwdFrame(e.own);
        e.dest := FrameBank(e.other);
      endif;
      if (e.kind = S_PIN | e.kind = S_PIN_HERE) & InvPage(e.own) != e.page
         | e.kind = S_MOVE & (InvPage(e.own) = NONE | Pinned(InvPage(e.own)))
         | e.kind = S_HOME & e.other = e.own then
        Release(b);
      else
        permit[b] := true;
        permit[e.dest] := true;
        Hold(e.own, b);
        e.page := InvPage(e.own);
        if e.kind = S_PIN_HERE then
          e.other := e.own;
          e.other_page := e.page;
          e.phase := E_RESERVE;
        else
          e.phase := E_FRAME;
        endif;
      endif;
    end;
  end;

  rule "arbiter refuses permit"
    engine[b].phase = E_PERMIT & engine[b].kind = S_MOVE
  ==>
  begin
    Release(b);
  end;

  -- Frame request: D takes a frame that is neither pinned nor locked
  rule "destination refuses frame"
    engine[b].phase = E_FRAME
    & (engine[b].fixed
       -> locked[engine[b].other] | held[engine[b].other] != NUM_BANKS
        | Pinned(InvPage(engine[b].other)))
  ==>
  begin
    Release(b);
  end;

end;

ruleset b: Bank; f: Frame do

  rule "destination picks frame"
    engine[b].phase = E_FRAME
    & (engine[b].fixed
       -> f = engine[b].other & !locked[f] & held[f] = NUM_BANKS & !Pinned(InvPage(f)))
    & (!engine[b].fixed
       -> FrameBank(f) = engine[b].dest & f != engine[b].own & !locked[f] & !Pinned(InvPage(f)))
  ==>
  begin
    Hold(f, b);
    engine[b].other := f;
    engine[b].other_page := InvPage(f);
    engine[b].phase := E_RESERVE;
    engine[b].step := 0;
  end;

end;

-- Table reservations, one holder at a time

ruleset b: Bank do

  rule "holder refuses change of a pinned page"
    engine[b].phase = E_RESERVE & engine[b].step < 4 & PinRefused(b, engine[b].step)
  ==>
  begin
    Release(b);
  end;

  rule "holder reserves change"
    engine[b].phase = E_RESERVE
    & (engine[b].step < 4 & !PinRefused(b, engine[b].step)
      & (ChangeNew(b, engine[b].step)
         -> !Full(ChangeHolder(b, engine[b].step), ChangeForward(engine[b].step))))
  ==>
  begin
    alias e: engine[b] do
      if e.kind = S_HOME & ChangeNew(b, e.step) then
        error "a homing swap needs table space";
      endif;
      if ChangeNew(b, e.step) then
        e.room[e.step] := R_NEW;
      else
        e.room[e.step] := R_REPLACE;
      endif;
      if e.kind = S_PIN_HERE then
        e.step := 4;
      else
        e.step := e.step + 1;
      endif;
    end;
  end;

  rule "holder refuses change without victim"
    engine[b].phase = E_RESERVE
    & (engine[b].step < 4 & !PinRefused(b, engine[b].step) & ChangeNew(b, engine[b].step)
      & Full(ChangeHolder(b, engine[b].step), ChangeForward(engine[b].step)))
    & !exists k: Frame do
        VictimAllowed(ChangeHolder(b, engine[b].step), ChangeForward(engine[b].step), k) end
  ==>
  begin
    Release(b);
  end;

end;

ruleset b: Bank; k: Frame do

  rule "holder refuses change and names victim"
    engine[b].phase = E_RESERVE
    & (engine[b].step < 4 & !PinRefused(b, engine[b].step) & ChangeNew(b, engine[b].step)
      & Full(ChangeHolder(b, engine[b].step), ChangeForward(engine[b].step))
      & VictimAllowed(ChangeHolder(b, engine[b].step), ChangeForward(engine[b].step), k))
  ==>
  var v: Victim;
      h: Bank;
  begin
    h := ChangeHolder(b, engine[b].step);
    v.forward := ChangeForward(engine[b].step);
    v.key := k;
    Release(b);
    Queue(h, v);
  end;

end;

ruleset b: Bank do

  -- Lock both frames, then commit every change, then move the lines
  rule "engines lock frames"
    engine[b].phase = E_RESERVE & engine[b].step = 4
  ==>
  begin
    if engine[b].kind = S_PIN_HERE then
      WriteForward(engine[b].page, engine[b].own, true);
      Release(b);
    else
      locked[engine[b].own] := true;
      locked[engine[b].other] := true;
      engine[b].phase := E_LOCKED;
    endif;
  end;

  rule "engines commit tables"
    engine[b].phase = E_LOCKED
  ==>
  var pin_q: boolean;
      pin_r: boolean;
  begin
    alias e: engine[b] do
      if !locked[e.own] | !locked[e.other] then
        error "commit before both frames are locked";
      endif;
      for i := 0 to 3 do
        if ChangeNew(b, i) & e.room[i] != R_NEW then
          error "a change writes a new entry without room";
        endif;
      end;
      pin_q := Pinned(e.page) | e.kind = S_PIN;
      pin_r := Pinned(e.other_page);
      WriteForward(e.page, e.other, pin_q);
      WriteForward(e.other_page, e.own, pin_r);
      WriteInverse(e.own, e.other_page);
      WriteInverse(e.other, e.page);
      for i := 0 to 3 do e.room[i] := R_NONE; end;
      e.phase := E_COMMITTED;
    end;
    for h: Bank do
      if Used(h, true) > FWD_WAYS | Used(h, false) > INV_WAYS then
        error "table overflow";
      endif;
    end;
  end;

  rule "engines move lines"
    engine[b].phase = E_COMMITTED
  ==>
  var t: Occupant;
  begin
    alias e: engine[b] do
      if Pinned(data[e.other]) then
        error "a swap moves a pinned page";
      endif;
      if Pinned(data[e.own]) & e.kind != S_PIN then
        error "a swap moves a pinned page";
      endif;
      t := data[e.own];
      data[e.own] := data[e.other];
      data[e.other] := t;
      e.phase := E_MOVED;
    end;
  end;

  rule "engines unlock frames"
    engine[b].phase = E_MOVED
  ==>
  begin
    Release(b);
  end;

end;

rule "drain starts"
  !draining
==>
begin
  draining := true;
end;

rule "drain ends"
  draining & Idle()
==>
begin
  draining := false;
end;

-- Properties

invariant "forward and inverse tables agree with the frames"
  forall p: Page do !locked[FwdFrame(p)] -> data[FwdFrame(p)] = p end
  & forall f: Frame do !locked[f] -> data[f] = InvPage(f) end;

invariant "tables within their ways"
  forall h: Bank do Used(h, true) <= FWD_WAYS & Used(h, false) <= INV_WAYS end;

cover "a refused change names a victim"
  exists h: Bank do homing[h].count > 0 end;

cover "a homing swap runs"
  exists b: Bank do engine[b].phase = E_COMMITTED & engine[b].kind = S_HOME end;

cover "a one-bank swap runs"
  exists b: Bank do engine[b].phase = E_COMMITTED & engine[b].dest = b end;

cover "a swap leaves a non-phantom frame empty"
  exists f: Frame do !Phantom(f) & !locked[f] & data[f] = NONE end;

cover "a homing swap fills an empty frame"
  exists b: Bank do engine[b].phase = E_COMMITTED & engine[b].kind = S_HOME & engine[b].page = NONE end;

cover "a pin swap runs"
  exists b: Bank do engine[b].phase = E_COMMITTED & engine[b].kind = S_PIN end;
