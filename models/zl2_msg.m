-- Zarasai-L2 coherence protocol at message level.
-- Two cores in two clusters, two banks at their stops, two pages of one line
-- each. Page p has its OS home at bank p and starts in frame p, or in the
-- other frame when START_MAP says so. We explore the demand protocol
-- (directory, snoops, writebacks, pending-miss records, MSHR merging, fills),
-- evictions with back-invalidation, one swap of the two frames with stale
-- forwarding, presence exchange, way reservation and quarantine, and one
-- double-bit error on a clean line.
-- Data is tracked by freshness: a store marks the writer's copy current (1)
-- and every other copy of the line, cached, buffered or in flight, stale (0).
-- Every lane between one source and one destination keeps its order, and no
-- order holds between lanes or between sources.

const
  NUM_CORES: 2;
  NUM_BANKS: 2;
  NUM_PAGES: 2;
  DEPTH: 2;
  PARK_SLOTS: 2;
  HANDOFF_SLOTS: 2;

  -- configuration, set by the Makefile
  SWAP_ENABLE: true;
  DBE_ENABLE: true;
  PLAN_DBE_DROP: false;
  ACTIVE_PAGES: 1;
  WB_ENABLE: true;
  EVICT_ENABLE: true;
  DROP_ENABLE: true;  -- silent drops and read unique from S
  UPGRADE_ENABLE: true;
  SHARED_ENABLE: true;  -- read shared
  START_MAP: 2;  -- 0 identity, 1 crossed, 2 either
  PRESENCE_ENABLE: false;  -- presence exchange, way reservation, other frames' lines
  QUARANTINE_ENABLE: false;  -- one tag parity error in a locked frame's set
  PLAN_LOCAL_QUARANTINE: false;
  PLAN_QUARANTINE_RECORD: false;  -- a record stays behind with its quarantined line
  PLAN_QUARANTINE_FILL: false;  -- a quarantined set refuses fills
  WAYS: 2;

type
  Core: scalarset(NUM_CORES);
  Bank: 0..NUM_BANKS-1;
  Page: 0..NUM_PAGES-1;
  Value: 0..1;
  L1State: enum { L1_I, L1_S, L1_E, L1_M };
  Kind: enum { K_RS, K_RU, K_UP, K_WB };

  Op: enum {
    OP_REQ, OP_MISS, OP_MERGE,
    OP_SNP_INV, OP_SNP_DOWN,
    OP_SNP_ACK, OP_COMP_ACK, OP_GRANT, OP_WB_GO, OP_WB_ACK, OP_RETRY,
    OP_FILL_ACK, OP_FILL_NACK,
    OP_RD_DATA, OP_WB_DATA, OP_SNP_DATA, OP_FILL, OP_MEM_WR
  };

  Msg: record
    op: Op;
    core: Core;
    kind: Kind;
    page: Page;
    val: Value;
    state: L1State;
    flag: boolean;
  end;

  Slot: record
    full: boolean;
    msg: Msg;
  end;

  Fifo: record
    count: 0..DEPTH;
    item: array [0..DEPTH-1] of Msg;
  end;

  FillMsg: record
    full: boolean;
    installed: boolean;
    core: Core;
    kind: Kind;
    page: Page;
    val: Value;
    merged: boolean;
    merged_core: Core;
    merged_kind: Kind;
  end;

  Action: enum { A_WAIT, A_PARK, A_STALE, A_ERROR, A_MERGE, A_MISS, A_HIT };

  LineEntry: record
    valid: boolean;
    page: Page;
    dirty: boolean;
    val: Value;
    sharer: array [Core] of boolean;
    owner: boolean;
    bad: boolean;
  end;

  BusyState: enum { B_NONE, B_SNOOP, B_ACK, B_WB, B_MISS };

  Tracker: record
    busy: BusyState;
    page: Page;
    core: Core;
    kind: Kind;
    downgrade: boolean;
    need: array [Core] of boolean;
    wait: array [Core] of boolean;
  end;

  EvictState: enum { EV_FREE, EV_SNOOP, EV_WRITE };

  EvictEntry: record
    state: EvictState;
    page: Page;
    dirty: boolean;
    val: Value;
    need: array [Core] of boolean;
    wait: array [Core] of boolean;
  end;

  MshrState: enum { M_FREE, M_MEM, M_DATA, M_SENT };

  MshrEntry: record
    state: MshrState;
    core: Core;
    kind: Kind;
    val: Value;
    merged: boolean;
    merged_core: Core;
    merged_kind: Kind;
  end;

  ForwardEntry: record
    valid: boolean;
    dst: Bank;
    msg: Msg;
  end;

  SwapPhase: enum { P_IDLE, P_SCANNED, P_RESERVED, P_LOCKED, P_DONE };

  Transfer: record
    valid: boolean;
    quarantine: boolean;
    line: LineEntry;
    miss_open: boolean;
    miss: Tracker;
  end;

  BankState: record
    occupant: Page;
    forward: Bank;
    line: LineEntry;
    tracker: Tracker;
    evict: EvictEntry;
    mshr: MshrEntry;
    fwd_queue: ForwardEntry;
    park_count: 0..PARK_SLOTS;
    park: array [0..PARK_SLOTS-1] of Msg;
    handoff_count: 0..HANDOFF_SLOTS;
    handoff: array [0..HANDOFF_SLOTS-1] of Msg;
    fill: array [Bank] of FillMsg;
    fill_credit: array [Bank] of boolean;
    wr_ack: boolean;
    foreign: 0..WAYS;
    reserved: boolean;
    vacated: boolean;
    quarantined: boolean;
    phase: SwapPhase;
    presence: boolean;
    locked: boolean;
    committed: boolean;
    sent: boolean;
    received: boolean;
  end;

  ReqPhase: enum { R_IDLE, R_SEND, R_WAIT };

  CoreState: record
    l1: array [Page] of L1State;
    l1_val: array [Page] of Value;
    req_phase: ReqPhase;
    req_kind: Kind;
    req_page: Page;
    wb_valid: boolean;
    wb_page: Page;
    wb_val: Value;
    wb_given: boolean;
    map_pending: boolean;
  end;

var
  cores: array [Core] of CoreState;
  banks: array [Bank] of BankState;
  mem: array [Page] of Value;

  -- lanes
  req_agent: array [Core] of array [Bank] of Slot;
  req_bank: array [Bank] of array [Bank] of Slot;
  snp: array [Bank] of array [Core] of Slot;
  rsp_agent: array [Bank] of array [Core] of Slot;
  dat_agent: array [Bank] of array [Core] of Slot;
  rsp_bank: array [Core] of array [Bank] of Fifo;
  dat_bank: array [Core] of array [Bank] of Fifo;
  fill_ch: array [Bank] of array [Bank] of FillMsg;
  fill_rsp: array [Bank] of array [Bank] of Slot;
  mem_wr: array [Bank] of Slot;

  -- migration lane
  swap_running: boolean;
  swap_done: boolean;
  map_sent: boolean;
  transfer: array [Bank] of Transfer;

  dbe_used: boolean;
  parity_used: boolean;
  lost: array [Page] of boolean;
  draining: boolean;

-- Channels

procedure Push(var f: Fifo; m: Msg);
begin
  if f.count = DEPTH then
    error "lane overflow";
  endif;
  f.item[f.count] := m;
  f.count := f.count + 1;
end;

procedure Pop(var f: Fifo);
begin
  for i := 0 to DEPTH - 2 do
    f.item[i] := f.item[i + 1];
  end;
  undefine f.item[DEPTH - 1];
  f.count := f.count - 1;
end;

function Home(p: Page): Bank;
begin
  return p;
end;

function Partner(b: Bank): Bank;
begin
  return NUM_BANKS - 1 - b;
end;

procedure Place(var f: Slot; m: Msg);
begin
  if f.full then
    error "lane overflow";
  endif;
  f.full := true;
  f.msg := m;
end;

procedure Take(var f: Slot);
begin
  f.full := false;
  undefine f.msg;
end;

procedure Make(var m: Msg; op: Op; c: Core; p: Page);
begin
  undefine m;
  m.op := op;
  m.core := c;
  m.page := p;
  m.flag := false;
end;

procedure SendFlag(var f: Slot; op: Op; c: Core; p: Page; e: boolean);
var m: Msg;
begin
  Make(m, op, c, p);
  m.flag := e;
  Place(f, m);
end;

procedure SendCore(var f: Slot; op: Op; c: Core; p: Page);
var m: Msg;
begin
  Make(m, op, c, p);
  Place(f, m);
end;

procedure SendData(var f: Slot; op: Op; c: Core; p: Page; v: Value; s: L1State; e: boolean);
var m: Msg;
begin
  Make(m, op, c, p);
  m.val := v;
  if op = OP_RD_DATA then
    m.state := s;
  endif;
  m.flag := e;
  Place(f, m);
end;

procedure QueueCore(var f: Fifo; op: Op; c: Core; p: Page; e: boolean);
var m: Msg;
begin
  Make(m, op, c, p);
  m.flag := e;
  Push(f, m);
end;

procedure QueueData(var f: Fifo; op: Op; c: Core; p: Page; v: Value; e: boolean);
var m: Msg;
begin
  Make(m, op, c, p);
  m.val := v;
  m.flag := e;
  Push(f, m);
end;

procedure SendMemory(b: Bank; p: Page; v: Value);
var m: Msg;
begin
  undefine m;
  m.op := OP_MEM_WR;
  m.page := p;
  m.val := v;
  m.flag := false;
  Place(mem_wr[b], m);
end;

procedure SendRetry(b: Bank; c: Core; p: Page);
begin
  SendCore(rsp_agent[b][c], OP_RETRY, c, p);
end;

-- Bank request decision

function OtherSharer(b: Bank; c: Core): boolean;
begin
  return exists o: Core do o != c & banks[b].line.sharer[o] end;
end;

function ReqAction(b: Bank; p: Page; k: Kind): Action;
var ln: LineEntry;
begin
  ln := banks[b].line;
  if banks[b].locked then
    return A_PARK;
  endif;
  if banks[b].occupant != p then
    return A_STALE;
  endif;
  if banks[b].quarantined then
    if banks[b].tracker.busy != B_NONE then
      return A_WAIT;
    endif;
    return A_ERROR;
  endif;
  if banks[b].evict.state != EV_FREE & banks[b].evict.page = p then
    return A_WAIT;
  endif;
  if banks[b].tracker.busy = B_MISS & banks[b].tracker.page = p then
    if k = K_WB then
      return A_HIT;
    endif;
    return A_MERGE;
  endif;
  if banks[b].tracker.busy != B_NONE then
    return A_WAIT;
  endif;
  if !ln.valid & k != K_WB then
    return A_MISS;
  endif;
  if ln.valid & ln.bad & !ln.dirty & !PLAN_DBE_DROP & k != K_WB then
    -- wait for the back-invalidating eviction of the bad line
    return A_WAIT;
  endif;
  return A_HIT;
end;

procedure Grant(b: Bank);
var c: Core;
    k: Kind;
    st: L1State;
begin
  alias t: banks[b].tracker; ln: banks[b].line do
    c := t.core;
    k := t.kind;
    if k = K_RS then
      if OtherSharer(b, c) then
        st := L1_S;
      else
        st := L1_E;
      endif;
      ln.sharer[c] := true;
      ln.owner := (st = L1_E);
      SendData(dat_agent[b][c], OP_RD_DATA, c, t.page, ln.val, st, false);
    elsif k = K_UP & ln.sharer[c] then
      for o: Core do ln.sharer[o] := (o = c); end;
      ln.owner := true;
      SendCore(rsp_agent[b][c], OP_GRANT, c, t.page);
    else
      for o: Core do ln.sharer[o] := (o = c); end;
      ln.owner := true;
      SendData(dat_agent[b][c], OP_RD_DATA, c, t.page, ln.val, L1_M, false);
    endif;
    t.busy := B_ACK;
    t.downgrade := false;
  end;
end;

procedure StartHit(b: Bank; m: Msg);
var snooping: boolean;
begin
  alias t: banks[b].tracker; ln: banks[b].line do
    if m.kind = K_WB then
      if ln.valid & ln.page = m.page & ln.sharer[m.core] & ln.owner then
        t.busy := B_WB;
        t.page := m.page;
        t.core := m.core;
        t.kind := K_WB;
        SendCore(rsp_agent[b][m.core], OP_WB_GO, m.core, m.page);
      else
        SendCore(rsp_agent[b][m.core], OP_WB_ACK, m.core, m.page);
      endif;
      return;
    endif;

    t.page := m.page;
    t.core := m.core;
    t.kind := m.kind;

    -- plan as written: a clean line with a double-bit error is dropped
    if PLAN_DBE_DROP & ln.bad & !ln.dirty & !(m.kind = K_UP & ln.sharer[m.core]) then
      SendData(dat_agent[b][m.core], OP_RD_DATA, m.core, m.page, ln.val, L1_I, true);
      ln.valid := false;
      for o: Core do ln.sharer[o] := false; end;
      ln.owner := false;
      ln.bad := false;
      undefine ln.val;
      t.busy := B_ACK;
      return;
    endif;

    snooping := false;
    for o: Core do
      t.need[o] := false;
      t.wait[o] := false;
      if o != m.core & ln.sharer[o] & (m.kind != K_RS | ln.owner) then
        t.need[o] := true;
        snooping := true;
      endif;
    end;
    t.downgrade := (m.kind = K_RS);
    if snooping then
      t.busy := B_SNOOP;
    else
      Grant(b);
    endif;
  end;
end;

procedure DoReq(b: Bank; m: Msg; act: Action);
var f: Msg;
begin
  alias bk: banks[b] do
    switch act
    case A_PARK:
      if bk.park_count < PARK_SLOTS then
        bk.park[bk.park_count] := m;
        bk.park_count := bk.park_count + 1;
      else
        SendRetry(b, m.core, m.page);
      endif;
    case A_STALE:
      if bk.fwd_queue.valid then
        SendRetry(b, m.core, m.page);
      else
        bk.fwd_queue.valid := true;
        if b = Home(m.page) then
          bk.fwd_queue.dst := bk.forward;
        else
          bk.fwd_queue.dst := Home(m.page);
        endif;
        bk.fwd_queue.msg := m;
      endif;
    case A_MERGE:
      if bk.fwd_queue.valid then
        SendRetry(b, m.core, m.page);
      else
        f := m;
        f.op := OP_MERGE;
        bk.fwd_queue.valid := true;
        bk.fwd_queue.dst := Home(m.page);
        bk.fwd_queue.msg := f;
      endif;
    case A_MISS:
      if bk.fwd_queue.valid then
        SendRetry(b, m.core, m.page);
      else
        f := m;
        f.op := OP_MISS;
        bk.fwd_queue.valid := true;
        bk.fwd_queue.dst := Home(m.page);
        bk.fwd_queue.msg := f;
        bk.tracker.busy := B_MISS;
        bk.tracker.page := m.page;
        bk.tracker.core := m.core;
        bk.tracker.kind := m.kind;
      endif;
    case A_ERROR:
      -- a quarantined set answers with the error flag, and a writeback's
      -- data is dropped
      if m.kind = K_WB then
        SendCore(rsp_agent[b][m.core], OP_WB_ACK, m.core, m.page);
        lost[m.page] := true;
      else
        bk.tracker.busy := B_ACK;
        bk.tracker.page := m.page;
        bk.tracker.core := m.core;
        bk.tracker.kind := m.kind;
        SendData(dat_agent[b][m.core], OP_RD_DATA, m.core, m.page, 0, L1_I, true);
      endif;
    case A_HIT:
      StartHit(b, m);
    else
      error "request acted on while waiting";
    endswitch;
  end;
end;

-- MSHR at the OS home

function MshrCanTake(h: Bank; m: Msg): boolean;
begin
  if m.op = OP_MISS then
    return banks[h].mshr.state != M_SENT;
  endif;
  return true;
end;

procedure MshrTake(h: Bank; m: Msg);
begin
  alias e: banks[h].mshr do
    if m.op = OP_MISS then
      if e.state != M_FREE then
        error "second miss in flight for one line";
      endif;
      e.state := M_MEM;
      e.core := m.core;
      e.kind := m.kind;
      e.merged := false;
    else
      if (e.state = M_MEM | e.state = M_DATA) & !e.merged then
        e.merged := true;
        e.merged_core := m.core;
        e.merged_kind := m.kind;
      else
        SendRetry(h, m.core, m.page);
      endif;
    endif;
  end;
end;

-- Snoop answers at the bank

procedure SnoopAnswer(b: Bank; c: Core; m: Msg);
var done: boolean;
begin
  alias t: banks[b].tracker; ln: banks[b].line; ev: banks[b].evict do
    if m.flag then
      if ev.state != EV_SNOOP | !ev.wait[c] | ev.page != m.page then
        error "unexpected eviction snoop answer";
      endif;
      ev.wait[c] := false;
      if m.op = OP_SNP_DATA then
        ev.val := m.val;
        ev.dirty := true;
      endif;
      done := !exists o: Core do ev.need[o] | ev.wait[o] end;
      if done then
        if ev.dirty then
          SendMemory(b, ev.page, ev.val);
          ev.state := EV_WRITE;
        else
          undefine ev;
          ev.state := EV_FREE;
        endif;
      endif;
    else
      if t.busy != B_SNOOP | !t.wait[c] | t.page != m.page then
        error "unexpected snoop answer";
      endif;
      t.wait[c] := false;
      if m.op = OP_SNP_DATA then
        ln.val := m.val;
        ln.dirty := true;
        ln.bad := false;
      endif;
      if t.downgrade then
        ln.owner := false;
      else
        ln.sharer[c] := false;
        ln.owner := false;
      endif;
      done := !exists o: Core do t.need[o] | t.wait[o] end;
      if done then
        Grant(b);
      endif;
    endif;
  end;
end;

procedure MarkStale(p: Page);
begin
  mem[p] := 0;
  for c: Core do
    if cores[c].l1[p] != L1_I then cores[c].l1_val[p] := 0; endif;
    if cores[c].wb_valid & cores[c].wb_page = p then cores[c].wb_val := 0; endif;
  end;
  for b: Bank do
    alias bk: banks[b] do
      if bk.line.valid & bk.line.page = p & !isundefined(bk.line.val) then bk.line.val := 0; endif;
      if bk.evict.state != EV_FREE & bk.evict.page = p & !isundefined(bk.evict.val) then
        bk.evict.val := 0;
      endif;
      if b = Home(p) & (bk.mshr.state = M_DATA | bk.mshr.state = M_SENT) then bk.mshr.val := 0; endif;
      for h: Bank do
        if bk.fill[h].full & bk.fill[h].page = p then bk.fill[h].val := 0; endif;
        if fill_ch[h][b].full & fill_ch[h][b].page = p then fill_ch[h][b].val := 0; endif;
      end;
      if transfer[b].valid & transfer[b].line.valid & transfer[b].line.page = p
         & !isundefined(transfer[b].line.val) then
        transfer[b].line.val := 0;
      endif;
      if mem_wr[b].full & mem_wr[b].msg.page = p then mem_wr[b].msg.val := 0; endif;
    end;
    for c: Core do
      if dat_agent[b][c].full & dat_agent[b][c].msg.page = p & !isundefined(dat_agent[b][c].msg.val) then
        dat_agent[b][c].msg.val := 0;
      endif;
      for i := 0 to DEPTH - 1 do
        if i < dat_bank[c][b].count & dat_bank[c][b].item[i].page = p then
          dat_bank[c][b].item[i].val := 0;
        endif;
      end;
    end;
  end;
end;

-- Ways of the set taken by the own frame's line, other frames' lines, a
-- reservation and the way that the outgoing line left, which stays reserved
-- for the incoming one
function Occupancy(b: Bank): 0..WAYS+3;
var n: 0..WAYS+3;
begin
  n := banks[b].foreign;
  if banks[b].line.valid then n := n + 1; endif;
  if banks[b].reserved then n := n + 1; endif;
  if banks[b].vacated then n := n + 1; endif;
  return n;
end;

-- whether an arriving line has a way: the one its outgoing partner left or a
-- reserved one, in a set that is not quarantined
function Placed(b: Bank): boolean;
begin
  if banks[b].quarantined | transfer[Partner(b)].quarantine then
    return false;
  endif;
  if PRESENCE_ENABLE then
    return banks[b].vacated | banks[b].reserved;
  endif;
  return !banks[b].line.valid;
end;

-- Start the eviction of a line through the eviction buffer, with
-- back-invalidation of every sharer.
procedure Evict(b: Bank; ln: LineEntry);
begin
  alias ev: banks[b].evict do
    if ev.state != EV_FREE then
      error "eviction buffer busy";
    endif;
    ev.page := ln.page;
    ev.dirty := ln.dirty;
    if ln.bad then
      undefine ev.val;
    else
      ev.val := ln.val;
    endif;
    for o: Core do
      ev.need[o] := ln.sharer[o];
      ev.wait[o] := false;
    end;
    if exists o: Core do ln.sharer[o] end then
      ev.state := EV_SNOOP;
    elsif ln.dirty then
      SendMemory(b, ln.page, ln.val);
      ev.state := EV_WRITE;
    else
      undefine ev;
      ev.state := EV_FREE;
    endif;
  end;
end;

-- Invariant helpers

function CopiesOf(p: Page): 0..8;
var n: 0..8;
begin
  n := 0;
  for b: Bank do
    if banks[b].line.valid & banks[b].line.page = p then n := n + 1; endif;
    if banks[b].evict.state != EV_FREE & banks[b].evict.page = p then n := n + 1; endif;
    if banks[b].tracker.busy = B_MISS & banks[b].tracker.page = p then n := n + 1; endif;
    if transfer[b].valid & transfer[b].line.valid & transfer[b].line.page = p then n := n + 1; endif;
    if transfer[b].valid & transfer[b].miss_open & transfer[b].miss.page = p then n := n + 1; endif;
  end;
  return n;
end;

function Tracked(c: Core; p: Page; need_owner: boolean): boolean;
begin
  return exists b: Bank do
      (banks[b].line.valid & banks[b].line.page = p & banks[b].line.sharer[c]
    & (!need_owner | banks[b].line.owner))
    | (banks[b].evict.state = EV_SNOOP & banks[b].evict.page = p
    & (banks[b].evict.need[c] | banks[b].evict.wait[c]))
    | (transfer[b].valid & transfer[b].line.valid & transfer[b].line.page = p
        & transfer[b].line.sharer[c] & (!need_owner | transfer[b].line.owner))
  end;
end;

function Quiet(): boolean;
begin
  return
    (forall c: Core do cores[c].req_phase = R_IDLE & !cores[c].map_pending end)
  & (forall b: Bank do
        banks[b].tracker.busy = B_NONE & banks[b].evict.state = EV_FREE
      & banks[b].mshr.state = M_FREE & !banks[b].fwd_queue.valid
      & banks[b].park_count = 0 & banks[b].handoff_count = 0
      & !banks[b].locked & !transfer[b].valid & !banks[b].wr_ack
      & (forall h: Bank do !banks[b].fill[h].full & req_bank[b][h].full = false
            & !fill_ch[b][h].full & fill_rsp[b][h].full = false end)
      & (forall c: Core do req_agent[c][b].full = false & snp[b][c].full = false
            & rsp_agent[b][c].full = false & dat_agent[b][c].full = false
            & rsp_bank[c][b].count = 0 & dat_bank[c][b].count = 0 end)
      & mem_wr[b].full = false
     end)
  & !swap_running;
end;

-- Start state

ruleset crossed: boolean do
startstate "reset"
begin
  undefine cores;
  undefine banks;
  undefine req_agent;
  undefine req_bank;
  undefine snp;
  undefine rsp_agent;
  undefine dat_agent;
  undefine rsp_bank;
  undefine dat_bank;
  undefine fill_ch;
  undefine fill_rsp;
  undefine mem_wr;
  undefine transfer;
  for c: Core do
    for p: Page do
      cores[c].l1[p] := L1_I;
    end;
    cores[c].req_phase := R_IDLE;
    cores[c].wb_valid := false;
    cores[c].map_pending := false;
    for b: Bank do
      req_agent[c][b].full := false;
      rsp_bank[c][b].count := 0;
      dat_bank[c][b].count := 0;
    end;
  end;
  for b: Bank do
    if !SWAP_ENABLE & (START_MAP = 1 | START_MAP = 2 & crossed) then
      banks[b].occupant := Partner(b);
      banks[b].forward := Partner(b);
    else
      banks[b].occupant := b;
      banks[b].forward := b;
    endif;
    banks[b].line.valid := false;
    banks[b].line.owner := false;
    banks[b].line.bad := false;
    for c: Core do
      banks[b].line.sharer[c] := false;
      snp[b][c].full := false;
      rsp_agent[b][c].full := false;
      dat_agent[b][c].full := false;
    end;
    banks[b].tracker.busy := B_NONE;
    banks[b].evict.state := EV_FREE;
    banks[b].mshr.state := M_FREE;
    banks[b].fwd_queue.valid := false;
    banks[b].park_count := 0;
    banks[b].handoff_count := 0;
    for h: Bank do
      banks[b].fill[h].full := false;
      banks[b].fill_credit[h] := true;
      req_bank[b][h].full := false;
      fill_ch[b][h].full := false;
      fill_rsp[b][h].full := false;
    end;
    banks[b].wr_ack := false;
    banks[b].foreign := 0;
    banks[b].reserved := false;
    banks[b].vacated := false;
    banks[b].quarantined := false;
    banks[b].phase := P_IDLE;
    banks[b].locked := false;
    banks[b].committed := false;
    banks[b].sent := false;
    banks[b].received := false;
    mem_wr[b].full := false;
    transfer[b].valid := false;
  end;
  for p: Page do
    mem[p] := 1;
    lost[p] := false;
  end;
  swap_running := false;
  swap_done := false;
  map_sent := false;
  dbe_used := false;
  parity_used := false;
  draining := false;
end;
end;

-- Cores

ruleset c: Core; p: 0..ACTIVE_PAGES-1 do

  rule "core read shared"
    !draining & SHARED_ENABLE
    & (cores[c].req_phase = R_IDLE & cores[c].l1[p] = L1_I
      & !(cores[c].wb_valid & cores[c].wb_page = p))
  ==>
  begin
    cores[c].req_phase := R_SEND;
    cores[c].req_kind := K_RS;
    cores[c].req_page := p;
  end;

  rule "core read unique"
    !draining
    & (cores[c].req_phase = R_IDLE & (cores[c].l1[p] = L1_I | cores[c].l1[p] = L1_S & DROP_ENABLE)
      & !(cores[c].wb_valid & cores[c].wb_page = p))
  ==>
  begin
    cores[c].req_phase := R_SEND;
    cores[c].req_kind := K_RU;
    cores[c].req_page := p;
  end;

  rule "core upgrade"
    !draining & UPGRADE_ENABLE
    & (cores[c].req_phase = R_IDLE & cores[c].l1[p] = L1_S)
  ==>
  begin
    cores[c].req_phase := R_SEND;
    cores[c].req_kind := K_UP;
    cores[c].req_page := p;
  end;

  rule "core writeback"
    !draining & WB_ENABLE
    & (cores[c].req_phase = R_IDLE & cores[c].l1[p] = L1_M & !cores[c].wb_valid)
  ==>
  begin
    cores[c].wb_valid := true;
    cores[c].wb_page := p;
    cores[c].wb_val := cores[c].l1_val[p];
    cores[c].wb_given := false;
    cores[c].l1[p] := L1_I;
    undefine cores[c].l1_val[p];
    cores[c].req_phase := R_SEND;
    cores[c].req_kind := K_WB;
    cores[c].req_page := p;
  end;

  rule "core store"
    !draining
    & (cores[c].l1[p] = L1_E | cores[c].l1[p] = L1_M)
  ==>
  begin
    cores[c].l1[p] := L1_M;
    MarkStale(p);
    cores[c].l1_val[p] := 1;
  end;

  rule "core drops clean line"
    !draining & DROP_ENABLE
    & ((cores[c].l1[p] = L1_S | cores[c].l1[p] = L1_E)
      & !(cores[c].req_phase != R_IDLE & cores[c].req_page = p))
  ==>
  begin
    cores[c].l1[p] := L1_I;
    undefine cores[c].l1_val[p];
  end;

end;

ruleset c: Core; b: Bank do

  -- any bank: a remap entry can be absent, current or stale
  rule "agent sends request"
    cores[c].req_phase = R_SEND & req_agent[c][b].full = false
  ==>
  begin
    SendCore(req_agent[c][b], OP_REQ, c, cores[c].req_page);
    req_agent[c][b].msg.kind := cores[c].req_kind;
    cores[c].req_phase := R_WAIT;
  end;

  rule "agent takes snoop"
    snp[b][c].full
  ==>
  var m: Msg;
      p: Page;
      inv: boolean;
  begin
    m := snp[b][c].msg;
    Take(snp[b][c]);
    p := m.page;
    inv := (m.op = OP_SNP_INV);
    alias cs: cores[c] do
      if cs.wb_valid & cs.wb_page = p then
        if !cs.wb_given then
          QueueData(dat_bank[c][b], OP_SNP_DATA, c, p, cs.wb_val, m.flag);
          cs.wb_given := true;
        else
          QueueCore(rsp_bank[c][b], OP_SNP_ACK, c, p, m.flag);
        endif;
      elsif cs.l1[p] = L1_M then
        QueueData(dat_bank[c][b], OP_SNP_DATA, c, p, cs.l1_val[p], m.flag);
        if inv then
          cs.l1[p] := L1_I;
          undefine cs.l1_val[p];
        else
          cs.l1[p] := L1_S;
        endif;
      else
        QueueCore(rsp_bank[c][b], OP_SNP_ACK, c, p, m.flag);
        if inv then
          cs.l1[p] := L1_I;
          undefine cs.l1_val[p];
        elsif cs.l1[p] = L1_E then
          cs.l1[p] := L1_S;
        endif;
      endif;
    end;
  end;

  rule "agent takes response"
    rsp_agent[b][c].full
  ==>
  var m: Msg;
  begin
    m := rsp_agent[b][c].msg;
    Take(rsp_agent[b][c]);
    alias cs: cores[c] do
      if cs.req_phase != R_WAIT | cs.req_page != m.page then
        error "response without a request";
      endif;
      switch m.op
      case OP_GRANT:
        if cs.req_kind != K_UP | cs.l1[m.page] != L1_S then
          error "grant without a shared copy";
        endif;
        cs.l1[m.page] := L1_M;
        QueueCore(rsp_bank[c][b], OP_COMP_ACK, c, m.page, false);
        cs.req_phase := R_IDLE;
      case OP_WB_GO:
        if cs.req_kind != K_WB | !cs.wb_valid | cs.wb_given then
          error "writeback go without the data";
        endif;
        QueueData(dat_bank[c][b], OP_WB_DATA, c, m.page, cs.wb_val, false);
        cs.wb_valid := false;
        undefine cs.wb_page;
        undefine cs.wb_val;
        undefine cs.wb_given;
        cs.req_phase := R_IDLE;
      case OP_WB_ACK:
        if cs.req_kind != K_WB then
          error "writeback ack for a read";
        endif;
        cs.wb_valid := false;
        undefine cs.wb_page;
        undefine cs.wb_val;
        undefine cs.wb_given;
        cs.req_phase := R_IDLE;
      case OP_RETRY:
        cs.req_phase := R_SEND;
      else
        error "unexpected response at agent";
      endswitch;
      if cs.req_phase = R_IDLE then
        undefine cs.req_kind;
        undefine cs.req_page;
      endif;
    end;
  end;

  rule "agent takes read data"
    dat_agent[b][c].full
  ==>
  var m: Msg;
  begin
    m := dat_agent[b][c].msg;
    Take(dat_agent[b][c]);
    alias cs: cores[c] do
      if cs.req_phase != R_WAIT | cs.req_page != m.page | cs.req_kind = K_WB then
        error "read data without a request";
      endif;
      if !m.flag then
        cs.l1[m.page] := m.state;
        cs.l1_val[m.page] := m.val;
      else
        cs.l1[m.page] := L1_I;
        undefine cs.l1_val[m.page];
      endif;
      QueueCore(rsp_bank[c][b], OP_COMP_ACK, c, m.page, false);
      cs.req_phase := R_IDLE;
      undefine cs.req_kind;
      undefine cs.req_page;
    end;
  end;

end;

ruleset c: Core do

  rule "agent applies map update"
    cores[c].map_pending
  ==>
  begin
    cores[c].map_pending := false;
  end;

end;

-- Banks: requests

ruleset c: Core; b: Bank do

  rule "bank takes agent request"
    req_agent[c][b].full
    & ReqAction(b, req_agent[c][b].msg.page, req_agent[c][b].msg.kind) != A_WAIT
  ==>
  var m: Msg;
  begin
    m := req_agent[c][b].msg;
    Take(req_agent[c][b]);
    DoReq(b, m, ReqAction(b, m.page, m.kind));
  end;

  rule "bank takes snoop ack or completion"
    rsp_bank[c][b].count > 0
  ==>
  var m: Msg;
  begin
    m := rsp_bank[c][b].item[0];
    Pop(rsp_bank[c][b]);
    if m.op = OP_SNP_ACK then
      SnoopAnswer(b, c, m);
    elsif m.op = OP_COMP_ACK then
      alias t: banks[b].tracker do
        if t.busy != B_ACK | t.core != c | t.page != m.page then
          error "unexpected completion ack";
        endif;
        undefine t;
        t.busy := B_NONE;
      end;
    else
      error "unexpected response at bank";
    endif;
  end;

  rule "bank takes core data"
    dat_bank[c][b].count > 0
  ==>
  var m: Msg;
  begin
    m := dat_bank[c][b].item[0];
    Pop(dat_bank[c][b]);
    if m.op = OP_SNP_DATA then
      SnoopAnswer(b, c, m);
    elsif m.op = OP_WB_DATA then
      alias t: banks[b].tracker; ln: banks[b].line do
        if t.busy != B_WB | t.core != c | t.page != m.page | !ln.valid then
          error "unexpected writeback data";
        endif;
        ln.val := m.val;
        ln.dirty := true;
        ln.bad := false;
        ln.sharer[c] := false;
        ln.owner := false;
        undefine t;
        t.busy := B_NONE;
      end;
    else
      error "unexpected data at bank";
    endif;
  end;

  rule "bank sends tracker snoop"
    banks[b].tracker.busy = B_SNOOP & banks[b].tracker.need[c] & snp[b][c].full = false
  ==>
  begin
    if banks[b].tracker.downgrade then
      SendCore(snp[b][c], OP_SNP_DOWN, c, banks[b].tracker.page);
    else
      SendCore(snp[b][c], OP_SNP_INV, c, banks[b].tracker.page);
    endif;
    banks[b].tracker.need[c] := false;
    banks[b].tracker.wait[c] := true;
  end;

  rule "bank sends eviction snoop"
    banks[b].evict.state = EV_SNOOP & banks[b].evict.need[c] & snp[b][c].full = false
  ==>
  begin
    SendFlag(snp[b][c], OP_SNP_INV, c, banks[b].evict.page, true);
    banks[b].evict.need[c] := false;
    banks[b].evict.wait[c] := true;
  end;

end;

ruleset s: Bank; b: Bank do

  rule "bank takes bank request"
    req_bank[s][b].full
    & (req_bank[s][b].msg.op = OP_REQ
         -> ReqAction(b, req_bank[s][b].msg.page, req_bank[s][b].msg.kind) != A_WAIT)
    & (req_bank[s][b].msg.op != OP_REQ
         -> MshrCanTake(b, req_bank[s][b].msg))
  ==>
  var m: Msg;
  begin
    m := req_bank[s][b].msg;
    Take(req_bank[s][b]);
    if m.op = OP_REQ then
      DoReq(b, m, ReqAction(b, m.page, m.kind));
    else
      if Home(m.page) != b then
        error "miss sent to a bank that is not the OS home";
      endif;
      MshrTake(b, m);
    endif;
  end;

  rule "forward queue sends"
    banks[s].fwd_queue.valid & banks[s].fwd_queue.dst = b & req_bank[s][b].full = false
  ==>
  begin
    Place(req_bank[s][b], banks[s].fwd_queue.msg);
    undefine banks[s].fwd_queue;
    banks[s].fwd_queue.valid := false;
  end;

  -- MSHR sends the fill after a fresh forward lookup
  rule "mshr sends fill"
    Home(s) = s & banks[s].mshr.state = M_DATA
    & banks[s].forward = b & banks[s].fill_credit[b]
  ==>
  begin
    alias e: banks[s].mshr; f: fill_ch[s][b] do
      if f.full then
        error "fill lane overflow";
      endif;
      f.full := true;
      f.installed := false;
      f.core := e.core;
      f.kind := e.kind;
      f.page := s;
      f.val := e.val;
      f.merged := e.merged;
      if e.merged then
        f.merged_core := e.merged_core;
        f.merged_kind := e.merged_kind;
      endif;
      e.state := M_SENT;
    end;
    banks[s].fill_credit[b] := false;
  end;

  rule "live bank takes fill"
    fill_ch[s][b].full
  ==>
  begin
    if banks[b].fill[s].full then
      error "fill without a fill buffer entry";
    endif;
    banks[b].fill[s] := fill_ch[s][b];
    undefine fill_ch[s][b];
    fill_ch[s][b].full := false;
  end;

  rule "live bank installs fill"
    banks[b].fill[s].full & !banks[b].fill[s].installed
  ==>
  var st: L1State;
  begin
    alias t: banks[b].tracker; ln: banks[b].line; f: banks[b].fill[s] do
      if !banks[b].locked & banks[b].occupant = f.page
         & t.busy = B_MISS & t.page = f.page then
        if ln.valid & !banks[b].quarantined | t.core != f.core | t.kind != f.kind then
          error "fill does not match the pending-miss record";
        endif;
      endif;
      if !banks[b].locked & banks[b].occupant = f.page
         & t.busy = B_MISS & t.page = f.page & banks[b].quarantined & !PLAN_QUARANTINE_FILL then
        -- a quarantined set takes no fill: the record closes with the error flag
        SendData(dat_agent[b][t.core], OP_RD_DATA, t.core, f.page, 0, L1_I, true);
        t.busy := B_ACK;
        if f.merged then
          f.installed := true;
        else
          SendCore(fill_rsp[b][s], OP_FILL_ACK, f.core, f.page);
          undefine f;
          f.full := false;
        endif;
      elsif !banks[b].locked & banks[b].occupant = f.page
         & t.busy = B_MISS & t.page = f.page & !banks[b].quarantined then
        if Occupancy(b) = WAYS then
          -- victim from another frame
          if banks[b].foreign = 0 then
            error "no victim way for the fill";
          endif;
          banks[b].foreign := banks[b].foreign - 1;
        endif;
        ln.valid := true;
        ln.page := f.page;
        ln.dirty := false;
        ln.val := f.val;
        ln.bad := false;
        for o: Core do ln.sharer[o] := (o = t.core); end;
        ln.owner := true;
        if t.kind = K_RS then st := L1_E; else st := L1_M; endif;
        SendData(dat_agent[b][t.core], OP_RD_DATA, t.core, f.page, f.val, st, false);
        t.busy := B_ACK;
        if f.merged then
          f.installed := true;
        else
          SendCore(fill_rsp[b][s], OP_FILL_ACK, f.core, f.page);
          undefine f;
          f.full := false;
        endif;
      else
        -- the MSHR would send this fill back here for ever
        if !banks[b].locked & banks[b].occupant = f.page then
          error "a fill is refused by the unlocked frame that holds its page";
        endif;
        SendCore(fill_rsp[b][s], OP_FILL_NACK, f.core, f.page);
        undefine f;
        f.full := false;
      endif;
    end;
  end;

  -- the fill credit comes back only when the merged request has left the buffer
  rule "live bank replays merged request"
    banks[b].fill[s].full & banks[b].fill[s].installed
    & ReqAction(b, banks[b].fill[s].page, banks[b].fill[s].merged_kind) != A_WAIT
  ==>
  var m: Msg;
  begin
    alias f: banks[b].fill[s] do
      Make(m, OP_REQ, f.merged_core, f.page);
      m.kind := f.merged_kind;
      DoReq(b, m, ReqAction(b, m.page, m.kind));
      SendCore(fill_rsp[b][s], OP_FILL_ACK, f.core, f.page);
      undefine f;
      f.full := false;
    end;
  end;

  rule "mshr takes fill answer"
    fill_rsp[b][s].full
  ==>
  var m: Msg;
  begin
    m := fill_rsp[b][s].msg;
    Take(fill_rsp[b][s]);
    alias e: banks[s].mshr do
      if e.state != M_SENT then
        error "fill answer without a fill";
      endif;
      if m.op = OP_FILL_ACK then
        undefine e;
        e.state := M_FREE;
      else
        e.state := M_DATA;
      endif;
    end;
    banks[s].fill_credit[b] := true;
  end;

end;

ruleset b: Bank do

  rule "memory read returns"
    banks[b].mshr.state = M_MEM
  ==>
  begin
    banks[b].mshr.val := mem[b];
    banks[b].mshr.state := M_DATA;
  end;

  rule "bridge takes memory write"
    mem_wr[b].full & !banks[b].wr_ack
  ==>
  begin
    mem[mem_wr[b].msg.page] := mem_wr[b].msg.val;
    Take(mem_wr[b]);
    banks[b].wr_ack := true;
  end;

  rule "bank takes write ack"
    banks[b].wr_ack
  ==>
  begin
    if banks[b].evict.state != EV_WRITE then
      error "write ack without an eviction";
    endif;
    undefine banks[b].evict;
    banks[b].evict.state := EV_FREE;
    banks[b].wr_ack := false;
  end;

  rule "bank evicts line"
    (!draining & EVICT_ENABLE | banks[b].line.bad)
    & (banks[b].line.valid & banks[b].tracker.busy = B_NONE & !banks[b].locked
      & banks[b].evict.state = EV_FREE & !banks[b].quarantined)
  ==>
  begin
    alias ln: banks[b].line do
      Evict(b, ln);
      undefine ln;
      ln.valid := false;
      ln.owner := false;
      ln.bad := false;
      for o: Core do ln.sharer[o] := false; end;
    end;
  end;

  rule "double-bit error on clean line"
    !draining
    & (DBE_ENABLE & !dbe_used & banks[b].line.valid & !banks[b].line.dirty
      & banks[b].tracker.busy = B_NONE & !banks[b].locked)
  ==>
  begin
    banks[b].line.bad := true;
    dbe_used := true;
  end;

  rule "bank replays parked request"
    !banks[b].locked & banks[b].park_count > 0
    & ReqAction(b, banks[b].park[0].page, banks[b].park[0].kind) != A_WAIT
  ==>
  var m: Msg;
  begin
    m := banks[b].park[0];
    for i := 0 to PARK_SLOTS - 2 do
      banks[b].park[i] := banks[b].park[i + 1];
    end;
    undefine banks[b].park[PARK_SLOTS - 1];
    banks[b].park_count := banks[b].park_count - 1;
    DoReq(b, m, ReqAction(b, m.page, m.kind));
  end;

  rule "bank replays handed-over request"
    banks[b].handoff_count > 0 & !transfer[Partner(b)].valid
    & ReqAction(b, banks[b].handoff[0].page, banks[b].handoff[0].kind) != A_WAIT
  ==>
  var m: Msg;
  begin
    m := banks[b].handoff[0];
    for i := 0 to HANDOFF_SLOTS - 2 do
      banks[b].handoff[i] := banks[b].handoff[i + 1];
    end;
    undefine banks[b].handoff[HANDOFF_SLOTS - 1];
    banks[b].handoff_count := banks[b].handoff_count - 1;
    DoReq(b, m, ReqAction(b, m.page, m.kind));
  end;

  -- Swap of frame 0 (page 0) with frame 1 (page 1)

  rule "swap starts"
    !draining
    & (SWAP_ENABLE & !swap_running & !swap_done & b = 0)
  ==>
  begin
    swap_running := true;
  end;

  -- presence exchange and way reservation, before anything is locked
  rule "engine scans frame"
    PRESENCE_ENABLE & swap_running & banks[b].phase = P_IDLE
  ==>
  begin
    banks[b].presence := banks[b].line.valid;
    banks[b].phase := P_SCANNED;
  end;

  rule "engine reserves way"
    swap_running & banks[b].phase = P_SCANNED & banks[Partner(b)].phase != P_IDLE
  ==>
  begin
    if banks[Partner(b)].presence & !banks[b].line.valid then
      banks[b].reserved := true;
      if Occupancy(b) > WAYS then
        banks[b].foreign := banks[b].foreign - 1;
      endif;
    endif;
    banks[b].phase := P_RESERVED;
  end;

  rule "other frame takes a way"
    !draining
    & (PRESENCE_ENABLE & Occupancy(b) < WAYS & !banks[b].quarantined)
  ==>
  begin
    banks[b].foreign := banks[b].foreign + 1;
  end;

  rule "engine locks frame"
    swap_running
    & (PRESENCE_ENABLE
        -> banks[b].phase = P_RESERVED
         & (banks[Partner(b)].phase = P_RESERVED | banks[Partner(b)].phase = P_LOCKED))
    & (!PRESENCE_ENABLE -> banks[b].phase = P_IDLE)
  ==>
  begin
    banks[b].phase := P_LOCKED;
    banks[b].locked := true;
    undefine banks[b].presence;
  end;

  rule "engine commits tables"
    swap_running & banks[b].phase = P_LOCKED & !banks[b].committed
    & (banks[Partner(b)].phase = P_LOCKED | banks[Partner(b)].phase = P_DONE)
  ==>
  begin
    banks[b].occupant := Partner(b);
    banks[b].forward := Partner(b);
    banks[b].committed := true;
  end;

  rule "engine broadcasts map"
    swap_running & b = 0 & !map_sent
    & (banks[0].phase = P_LOCKED | banks[0].phase = P_DONE)
    & (banks[1].phase = P_LOCKED | banks[1].phase = P_DONE)
  ==>
  begin
    for c: Core do cores[c].map_pending := true; end;
    map_sent := true;
  end;

  rule "tag parity error in a locked frame's set"
    QUARANTINE_ENABLE & !parity_used & banks[b].locked
  ==>
  begin
    banks[b].quarantined := true;
    parity_used := true;
  end;

  rule "engine sends line"
    swap_running & banks[b].phase = P_LOCKED & !banks[b].sent
    & banks[0].committed & banks[1].committed & map_sent
    & (forall c: Core do !cores[c].map_pending end)
    & (banks[b].tracker.busy = B_NONE | banks[b].tracker.busy = B_MISS)
    & !(banks[b].evict.state != EV_FREE & banks[b].evict.page = b)
  ==>
  begin
    alias tr: transfer[b] do
      tr.valid := true;
      tr.quarantine := banks[b].quarantined & !PLAN_LOCAL_QUARANTINE;
      if banks[b].quarantined then
        -- the line stays behind in the bad set
        undefine tr.line;
        tr.line.valid := false;
      else
        tr.line := banks[b].line;
      endif;
      tr.miss_open := (banks[b].tracker.busy = B_MISS)
                    & !(PLAN_QUARANTINE_RECORD & banks[b].quarantined);
      if tr.miss_open then
        tr.miss := banks[b].tracker;
      else
        undefine tr.miss;
      endif;
    end;
    if !banks[b].quarantined then
      banks[b].vacated := banks[b].line.valid & PRESENCE_ENABLE;
      undefine banks[b].line;
      banks[b].line.valid := false;
      banks[b].line.owner := false;
      banks[b].line.bad := false;
      for o: Core do banks[b].line.sharer[o] := false; end;
    endif;
    if !(PLAN_QUARANTINE_RECORD & banks[b].quarantined) then
      undefine banks[b].tracker;
      banks[b].tracker.busy := B_NONE;
    endif;
    banks[b].sent := true;
  end;

  -- An incoming line takes the way its outgoing partner left or the reserved
  -- way. Otherwise, or when the set is quarantined, it is evicted with
  -- back-invalidation.
  rule "engine receives line"
    swap_running & transfer[Partner(b)].valid & banks[b].sent & !banks[b].received
    & (transfer[Partner(b)].line.valid & !Placed(b)
       -> banks[b].evict.state = EV_FREE)
  ==>
  begin
    alias tr: transfer[Partner(b)] do
      if tr.miss_open & banks[b].tracker.busy != B_NONE then
        error "no tracker entry for the moved record";
      endif;
      if tr.quarantine then
        banks[b].quarantined := true;
      endif;
      if tr.line.valid then
        if Placed(b) then
          banks[b].line := tr.line;
        else
          Evict(b, tr.line);
        endif;
      endif;
      banks[b].reserved := false;
      banks[b].vacated := false;
      if tr.miss_open then
        banks[b].tracker := tr.miss;
      endif;
      undefine tr;
      tr.valid := false;
    end;
    banks[b].received := true;
  end;

  -- the evictions of the swap finish under the lock
  rule "engine unlocks frame"
    swap_running & banks[b].phase = P_LOCKED & banks[b].sent & banks[b].received
    & !(banks[b].evict.state != EV_FREE & banks[b].evict.page = banks[b].occupant)
  ==>
  var keep: 0..PARK_SLOTS;
      kept: array [0..PARK_SLOTS-1] of Msg;
  begin
    keep := 0;
    undefine kept;
    for i := 0 to PARK_SLOTS - 1 do
      if i < banks[b].park_count then
        if banks[b].park[i].page = banks[b].occupant then
          kept[keep] := banks[b].park[i];
          keep := keep + 1;
        else
          alias d: banks[Partner(b)] do
            if d.handoff_count = HANDOFF_SLOTS then
              error "handoff buffer overflow";
            endif;
            d.handoff[d.handoff_count] := banks[b].park[i];
            d.handoff_count := d.handoff_count + 1;
          end;
        endif;
      endif;
    end;
    banks[b].park := kept;
    banks[b].park_count := keep;
    banks[b].locked := false;
    banks[b].phase := P_DONE;
  end;

  rule "swap ends"
    swap_running & b = 0 & banks[0].phase = P_DONE & banks[1].phase = P_DONE
  ==>
  begin
    swap_running := false;
    swap_done := true;
    for d: Bank do
      banks[d].committed := false;
      banks[d].sent := false;
      banks[d].received := false;
      banks[d].phase := P_IDLE;
    end;
    map_sent := false;
  end;

end;

-- Deadlock check: once draining, nothing new starts, so a state with work
-- left and no enabled rule is reported by the deadlock check.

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

-- Properties

invariant "single writer or many readers"
  forall p: Page do
    forall c: Core do
      (cores[c].l1[p] = L1_M | cores[c].l1[p] = L1_E)
      -> forall o: Core do o = c | cores[o].l1[p] = L1_I end
    end
  end;

invariant "read value is the last written"
  forall p: Page do
    forall c: Core do
      cores[c].l1[p] != L1_I -> cores[c].l1_val[p] = 1
    end
  end;

invariant "memory holds the last written value when no copy is cached"
  forall p: Page do
    (CopiesOf(p) = 0 & !lost[p]
     & (forall c: Core do cores[c].l1[p] = L1_I & !(cores[c].wb_valid & cores[c].wb_page = p) end)
     & (forall b: Bank do mem_wr[b].full = false end)
     & (forall b: Bank do forall c: Core do dat_bank[c][b].count = 0 end end)
     & (forall b: Bank do banks[b].mshr.state = M_FREE end))
    -> mem[p] = 1
  end;

invariant "inclusion"
  forall p: Page do
    forall c: Core do
      (cores[c].l1[p] != L1_I -> Tracked(c, p, false))
    & ((cores[c].l1[p] = L1_E | cores[c].l1[p] = L1_M) -> Tracked(c, p, true))
    & ((cores[c].wb_valid & cores[c].wb_page = p & !cores[c].wb_given) -> Tracked(c, p, true))
    end
  end;

invariant "owner flag names one sharer"
  forall b: Bank do
    (banks[b].line.valid & banks[b].line.owner)
    -> forall c: Core do forall o: Core do
         (banks[b].line.sharer[c] & banks[b].line.sharer[o]) -> c = o end end
  end;

invariant "no line in two banks"
  forall p: Page do CopiesOf(p) <= 1 end;

invariant "a set holds at most its ways"
  forall b: Bank do Occupancy(b) <= WAYS end;

invariant "forward and inverse tables agree"
  banks[0].committed = banks[1].committed
  -> forall p: Page do banks[banks[Home(p)].forward].occupant = p end;

-- Scenarios that a check must reach. Each one names the feature it needs
-- and counts as reached in a check that leaves the feature out.

cover "a fill reaches a frame its page has left"
  !SWAP_ENABLE
  | exists b: Bank do exists s: Bank do
      banks[b].fill[s].full & !banks[b].fill[s].installed
    & banks[b].occupant != banks[b].fill[s].page
    end end;

cover "a writeback parks on a locked frame"
  !(SWAP_ENABLE & WB_ENABLE)
  | exists b: Bank do exists i: 0..PARK_SLOTS-1 do
      i < banks[b].park_count & banks[b].park[i].kind = K_WB
    end end;

cover "a parked writeback is handed to the partner"
  !(SWAP_ENABLE & WB_ENABLE)
  | exists b: Bank do exists i: 0..HANDOFF_SLOTS-1 do
      i < banks[b].handoff_count & banks[b].handoff[i].kind = K_WB
    end end;

cover "a way is reserved for the partner's line"
  !PRESENCE_ENABLE
  | exists b: Bank do banks[b].reserved & banks[b].locked end;

cover "an arriving line without a way is evicted under the lock"
  !PRESENCE_ENABLE
  | exists b: Bank do
      banks[b].locked & !banks[b].quarantined & banks[b].evict.state != EV_FREE
    & banks[b].evict.page != b
    end;

cover "a line stays behind in a quarantined set"
  !QUARANTINE_ENABLE
  | exists b: Bank do
      banks[b].quarantined & banks[b].line.valid & banks[b].line.page != banks[b].occupant
    & !banks[b].locked
    end;

cover "a quarantined set answers with the error flag"
  !QUARANTINE_ENABLE
  | exists b: Bank do exists c: Core do
      banks[b].quarantined & dat_agent[b][c].full & dat_agent[b][c].msg.flag
    end end;
