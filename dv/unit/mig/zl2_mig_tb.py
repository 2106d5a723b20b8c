"""cocotb testbench for the swap engines of four banks, with their remap tables and the arbiter.

The testbench plays the ring (in order per source and destination), the agents
(every MAP_UPDATE is acknowledged), the line movers and the counter units, and
keeps its own model of the forward and inverse tables, written from the
migration description: a swap of frame P (occupant Q) with frame P'
(occupant Q') maps Q to P' and Q' to P. A non-phantom frame left without an
occupant keeps an inverse entry naming its own page, which reads as empty.
"""

import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

PAGE_W = 32
CPN_W = 33
PAGE_MASK = (1 << PAGE_W) - 1
DATA_AUX_W = 64
LINES = 64
REMAP_WAYS = 8

OP_MAP_UPDATE, OP_MAP_ACK, OP_MIG = 29, 30, 31
(FRAME_REQ, FRAME_RSP, TBL_RESERVE, TBL_RSP, TBL_COMMIT, TBL_RELEASE, TBL_DONE, PRESENCE, LOCK,
 LOCKED, STREAM, HEAT, UNLOCK, FINISH, CANCEL, PIN) = range(16)
XF_SCAN, XF_RESERVE, XF_LOCK, XF_STREAM, XF_UNLOCK, XF_ABORT = range(6)
OK_BIT, PIN_BIT, TO_SOURCE_BIT = 6, 7, 5
FIXED_BIT, EMPTY_BIT = 12, 13
CAUSE_BUSY, CAUSE_NO_FRAME, CAUSE_PINNED = 1, 2, 3
CTRL_ENABLE = 1


class Flit:
    """Fields of a data-ring flit."""

    def __init__(self, value, data_w):
        h = value >> data_w
        self.payload = value & ((1 << data_w) - 1)
        self.aux = h & ((1 << 64) - 1)
        h >>= 65
        self.cpn = h & ((1 << CPN_W) - 1)
        h >>= CPN_W
        self.addr = h & ((1 << 38) - 1)
        h >>= 38
        self.txn = h & 0xFF
        h >>= 8
        self.core = h & 0xF
        h >>= 4
        self.op = h & 0x1F
        h >>= 5
        self.src = h & 0x3F
        h >>= 6
        self.dst = h & 0x3F
        h >>= 6
        self.lane = h & 1
        self.sub = self.aux & 0x1F
        self.value = value

    @staticmethod
    def build(data_w, lane, dst, src, op, core, txn, addr, cpn, aux, payload=0):
        h = lane
        h = (h << 6) | dst
        h = (h << 6) | src
        h = (h << 5) | op
        h = (h << 4) | core
        h = (h << 8) | txn
        h = (h << 38) | addr
        h = (h << CPN_W) | cpn
        h = (h << 1)
        h = (h << 64) | aux
        return (h << data_w) | payload


class TableModel:
    """Forward and inverse maps of the whole chip; an absent entry is identity."""

    def __init__(self):
        self.fwd = {}
        self.inv = {}
        self.pinned = set()

    def frame_of(self, page):
        return self.fwd.get(page, page)

    def occupant(self, frame):
        if frame in self.inv:
            page = self.inv[frame]
            return None if page == frame else page
        return None if frame >> PAGE_W else frame

    def set_fwd(self, page, frame):
        if frame == page and page not in self.pinned:
            self.fwd.pop(page, None)
        else:
            self.fwd[page] = frame

    def set_inv(self, frame, page):
        phantom = frame >> PAGE_W
        if (page is None and phantom) or (not phantom and page == frame):
            self.inv.pop(frame, None)
        elif page is None:
            # the empty entry names the frame's own page
            self.inv[frame] = frame
        else:
            self.inv[frame] = page

    def swap(self, frame_out, page_out, frame_in, page_in):
        if page_out is not None:
            self.set_fwd(page_out, frame_in)
        if page_in is not None:
            self.set_fwd(page_in, frame_out)
        self.set_inv(frame_out, page_in)
        self.set_inv(frame_in, page_out)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.nb = int(dut.NUM_BANKS.value)
        self.data_w = int(dut.RING_DATA_W.value)
        self.bank_w = max(1, (self.nb - 1).bit_length())
        self.df_w = len(dut.m_ring_flit) // self.nb
        self.heat_w = len(dut.hx_wr_entry) // self.nb
        self.clusters = self.nb // 2
        self.model = TableModel()
        self.cycle = 0
        self.ring = defaultdict(deque)  # (bank, port) -> deque of (due, flit value)
        self.agent_q = deque()
        self.acks_due = defaultdict(list)  # source bank -> cycles its map acks reach it
        self.ring_ready_rate = 1.0
        self.xf_busy = {}
        self.xf_done = {}
        self.xf_fail = 0.0
        self.stream_delay = {}
        self.lock_delay = {}
        # Cycle from which each locked bank reports its frame drained
        self.drained_at = {}
        self.xf_times = defaultdict(list)
        self.fc_pending = {}
        self.fc_fail = 0.0
        self.hx_pending = {}
        self.entries = {}
        # Frames whose pin bit the counter units hold, and pin queries in flight
        self.pinned_frames = set()
        self.pq_pending = {}
        self.pin_queries = []
        self.read_entries = {}
        self.locked = defaultdict(int)
        self.swaps = {}
        self.finished = []
        self.migration_events = defaultdict(int)
        self.cancel_events = defaultdict(int)
        self.expected_migrations = defaultdict(int)
        self.pin_done = []
        self.query_answers = []
        self.inv_answers = []
        self.maps = defaultdict(list)
        self.mv_request = {}
        self.frame_pool = {}
        self.next_frame = {}
        self.xf_log = defaultdict(list)
        self.stream_empty = defaultdict(list)
        self.history = deque(maxlen=40)

    # Endpoints
    def cluster_stop(self, cluster):
        return cluster + 1 if cluster < self.clusters // 2 else cluster + 2

    def bank_ep(self, bank):
        return (self.cluster_stop(bank >> 1) << 2) | (2 if bank & 1 else 1)

    def agent_ep(self, cluster):
        return self.cluster_stop(cluster) << 2

    def ep_bank(self, ep):
        stop, port = ep >> 2, ep & 3
        for bank in range(self.nb):
            if self.bank_ep(bank) == ep:
                return bank
        return None

    def home(self, page):
        return page & (self.nb - 1)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.cfg_ctrl.value = 0xE | CTRL_ENABLE
        dut.cfg_rate_cap.value = 0
        for name in ["s_ring_valid", "s_ring_flit", "xf_cmd_ready", "xf_done_valid", "xf_done_ok",
                     "xf_done_vector", "xf_done_count", "xf_drained", "mv_valid", "mv_frame", "mv_dest", "fc_ready",
                     "fc_rsp_valid", "fc_rsp_ok", "fc_rsp_frame", "hx_rd_rsp_valid", "hx_rd_rsp_entry",
                     "s_pin_valid", "s_pin_unpin", "s_pin_page", "s_pin_bank", "s_query_valid",
                     "s_query_page", "inv_valid", "inv_cpn", "pq_rsp_valid", "pq_rsp_pinned"]:
            getattr(dut, name).value = 0
        dut.m_ring_ready.value = (1 << self.nb) - 1
        dut.pq_ready.value = (1 << self.nb) - 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        while int(dut.init_done.value) != (1 << self.nb) - 1:
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)

    # One clock of every model
    async def step(self):
        dut = self.dut
        nb = self.nb
        # Outputs of the last edge
        ring_valid = int(dut.m_ring_valid.value)
        ring_flits = int(dut.m_ring_flit.value)
        ready = sum(1 << b for b in range(nb) if self.rng.random() < self.ring_ready_rate)
        dut.m_ring_ready.value = ready
        for bank in range(nb):
            if ring_valid >> bank & 1 and ready >> bank & 1:
                value = (ring_flits >> (bank * self.df_w)) & ((1 << self.df_w) - 1)
                self.on_flit(bank, Flit(value, self.data_w))
        migration = int(dut.event_migration.value)
        cancel = int(dut.event_cancel.value)
        for bank in range(nb):
            self.migration_events[bank] += migration >> bank & 1
            self.cancel_events[bank] += cancel >> bank & 1
        done = int(dut.m_pin_done_valid.value)
        if done:
            assert done & (done - 1) == 0, "two pin results at once"
            bank = done.bit_length() - 1
            ok = int(dut.m_pin_done_ok.value) >> bank & 1
            cause = (int(dut.m_pin_done_cause.value) >> (4 * bank)) & 0xF
            self.pin_done.append((bank, ok, cause))
        query = int(dut.m_query_valid.value)
        if query:
            bank = query.bit_length() - 1
            cpn = (int(dut.m_query_cpn.value) >> (CPN_W * bank)) & ((1 << CPN_W) - 1)
            self.query_answers.append((bank, cpn, int(dut.m_query_pin.value) >> bank & 1,
                                       int(dut.m_query_err.value) >> bank & 1))
        inv = int(dut.inv_rsp_valid.value)
        if inv:
            bank = inv.bit_length() - 1
            page = (int(dut.inv_rsp_page.value) >> (PAGE_W * bank)) & PAGE_MASK
            none = int(dut.inv_rsp_no_occupant.value) >> bank & 1
            self.inv_answers.append((bank, None if none else page))

        self.drive_ring()
        self.drive_xf()
        self.drive_fc()
        self.drive_hx()
        self.drive_pq()
        self.drive_mv()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.cycle += 1

    def on_flit(self, bank, flit):
        """A flit the engine of bank has sent."""
        assert flit.lane == 1, "swap engine flit off the migration lane"
        assert flit.src == self.bank_ep(bank)
        if flit.op == OP_MAP_UPDATE:
            page = flit.addr >> 6
            self.maps[flit.txn].append((flit.dst, page, flit.cpn))
            self.agent_q.append((self.cycle + 6, flit))
            return
        assert flit.op == OP_MIG, f"unexpected op {flit.op}"
        sub = flit.sub
        self.history.append((self.cycle, bank, self.ep_bank(flit.dst), sub, flit.txn, hex(flit.cpn), hex(flit.aux)))
        if sub == FRAME_REQ:
            empty = flit.aux >> EMPTY_BIT & 1
            self.swaps[bank] = dict(partner=self.ep_bank(flit.dst), frame=flit.cpn,
                                    page=None if empty else flit.addr >> 6, pin=flit.aux >> PIN_BIT & 1,
                                    fixed=flit.aux >> FIXED_BIT & 1)
            self.maps[bank] = []
        elif sub == FRAME_RSP:
            source = flit.txn
            if flit.aux >> OK_BIT & 1:
                word = flit.payload & ((1 << CPN_W) - 1)
                self.swaps[source]["partner_frame"] = flit.cpn
                self.swaps[source]["partner_page"] = None if word >> PAGE_W else word
            else:
                del self.swaps[source]
        elif sub == CANCEL:
            del self.swaps[bank]
        elif sub == TBL_RELEASE:
            assert bank not in self.swaps or not self.swaps[bank].get("live"), "release after the lock"
        elif sub == TBL_COMMIT and bank in self.swaps:
            # Commits go out only once both frames are locked and drained
            swap = self.swaps[bank]
            assert self.locked[bank], f"cycle {self.cycle}: commit from bank {bank} before its lock"
            assert self.locked[swap["partner"]], f"cycle {self.cycle}: commit before the partner lock"
            assert self.drained(bank), f"cycle {self.cycle}: commit from bank {bank} before its drain"
            assert self.drained(swap["partner"]), f"cycle {self.cycle}: commit before the partner drained"
        elif sub == FINISH and flit.txn in self.swaps and self.swaps[flit.txn].get("live"):
            self.finish(flit.txn)
        elif sub == LOCK:
            self.swaps[bank]["live"] = True
        dst = self.ep_bank(flit.dst)
        assert dst is not None, f"MIG flit to a non-bank endpoint {flit.dst:#x}"
        # Each source reaches a destination through one ejection port and in order
        port = (bank + dst) & 1
        self.ring[(dst, port)].append((self.cycle + 3 + abs(bank - dst), flit.value))

    def finish(self, source):
        swap = self.swaps.pop(source)
        partner = swap["partner"]
        page_in = swap.get("partner_page")
        self.model.swap(swap["frame"], swap["page"], swap["partner_frame"], page_in)
        if swap["pin"]:
            self.model.pinned.add(swap["page"])
            self.model.fwd[swap["page"]] = swap["partner_frame"]
        self.expected_migrations[source] += 1
        if partner != source:
            self.expected_migrations[partner] += 1
        # Both new mappings went to every agent before the lines moved
        sent = self.maps[source]
        want = set()
        if swap["page"] is not None:
            want |= {(self.agent_ep(c), swap["page"], swap["partner_frame"]) for c in range(self.clusters)}
        if page_in is not None:
            want |= {(self.agent_ep(c), page_in, swap["frame"]) for c in range(self.clusters)}
        assert set(sent) == want and len(sent) == len(want), f"map broadcast {sent} expected {want}"
        self.finished.append(dict(swap, source=source))

    def drive_ring(self):
        dut = self.dut
        valid = 0
        flits = 0
        while self.agent_q and self.agent_q[0][0] <= self.cycle:
            _, update = self.agent_q.popleft()
            ack = Flit.build(self.data_w, 1, update.src, update.dst, OP_MAP_ACK, update.core, update.txn,
                             update.addr, update.cpn, 0)
            self.ring[(self.ep_bank(update.src), 0)].append((self.cycle + 2, ack))
            self.acks_due[self.ep_bank(update.src)].append(self.cycle + 2)
        for bank in range(self.nb):
            for port in range(2):
                queue = self.ring[(bank, port)]
                if queue and queue[0][0] <= self.cycle:
                    _, value = queue.popleft()
                    index = bank * 2 + port
                    valid |= 1 << index
                    flits |= value << (index * self.df_w)
        dut.s_ring_valid.value = valid
        dut.s_ring_flit.value = flits

    def drive_xf(self):
        dut = self.dut
        valid = int(dut.xf_cmd_valid.value)
        ready = 0
        done_valid = done_ok = vector = count = 0
        for bank in range(self.nb):
            due = self.xf_done.get(bank)
            if due and due[0] <= self.cycle:
                _, ok, vec, cnt = due
                done_valid |= 1 << bank
                done_ok |= ok << bank
                vector |= vec << (64 * bank)
                count |= cnt << (5 * bank)
                del self.xf_done[bank]
                del self.xf_busy[bank]
            if valid >> bank & 1 and bank not in self.xf_busy and self.rng.random() < 0.7:
                ready |= 1 << bank
                op = (int(dut.xf_cmd_op.value) >> (3 * bank)) & 7
                frame = (int(dut.xf_cmd_frame.value) >> (CPN_W * bank)) & ((1 << CPN_W) - 1)
                # The mover hands a parked request to the partner when it is for
                # page_out, so the two pages of a command must differ
                page_out = (int(dut.xf_cmd_page_out.value) >> (PAGE_W * bank)) & PAGE_MASK
                page_in = (int(dut.xf_cmd_page_in.value) >> (PAGE_W * bank)) & PAGE_MASK
                assert page_out != page_in, \
                    f"bank {bank}: line mover command {op} with page {page_out:#x} both leaving and arriving"
                self.xf_log[bank].append((op, frame))
                if op == XF_STREAM:
                    self.stream_empty[bank].append((frame, (int(dut.xf_cmd_empty.value) >> (2 * bank)) & 3))
                ok = 1
                # A failed scan cancels the swap; a stream with a bad line
                # still finishes it, because the tables are committed by then
                if op in (XF_SCAN, XF_STREAM) and self.rng.random() < self.xf_fail:
                    ok = 0
                if op == XF_LOCK:
                    self.locked[bank] += 1
                if op == XF_UNLOCK and bank in self.swaps and self.swaps[bank].get("live"):
                    self.check_broadcast_before_unlock(bank)
                if op in (XF_UNLOCK, XF_ABORT):
                    self.locked[bank] = 0
                    self.drained_at.pop(bank, None)
                self.xf_busy[bank] = op
                delay = self.stream_delay.get(bank, 0) if op == XF_STREAM else 0
                # XF_LOCK ends after the settle, and the drain is reported
                # on its own, lock_delay cycles or more later
                if op == XF_LOCK:
                    self.drained_at[bank] = self.cycle + self.lock_delay.get(bank, 0) + self.rng.randint(2, 12)
                self.xf_times[bank].append((self.cycle, op))
                self.xf_done[bank] = (self.cycle + delay + self.rng.randint(2, 12), ok,
                                      self.rng.getrandbits(LINES), self.rng.randint(0, 3))
        dut.xf_cmd_ready.value = ready
        dut.xf_done_valid.value = done_valid
        dut.xf_done_ok.value = done_ok
        dut.xf_done_vector.value = vector
        dut.xf_done_count.value = count
        dut.xf_drained.value = sum(1 << bank for bank in range(self.nb) if self.drained(bank))

    def drained(self, bank):
        return bank in self.drained_at and self.cycle >= self.drained_at[bank]

    def check_broadcast_before_unlock(self, source):
        """The stream may overlap the broadcast, but the frames unlock only after every agent acked."""
        swap = self.swaps[source]
        pages = (swap["page"] is not None) + (swap.get("partner_page") is not None)
        sent = len(self.maps[source])
        assert sent == pages * self.clusters, \
            f"cycle {self.cycle}: bank {source} unlocks after {sent} of {pages * self.clusters} map updates"
        assert not any(update.src == self.bank_ep(source) for _, update in self.agent_q) \
            and all(due < self.cycle for due in self.acks_due[source]), \
            f"cycle {self.cycle}: bank {source} unlocks before every map update was acked"
        self.acks_due[source] = []

    def pick_frame(self, bank):
        if bank in self.next_frame:
            return self.next_frame[bank]
        pool = self.frame_pool.setdefault(bank, [])
        if len(pool) < 12:
            low = self.rng.getrandbits(10) << self.bank_w | bank
            pool.append(low | (1 << PAGE_W if self.rng.random() < 0.4 else 0))
        return self.rng.choice(pool)

    def drive_fc(self):
        dut = self.dut
        valid = int(dut.fc_valid.value)
        rsp = ok = frames = 0
        for bank in range(self.nb):
            due = self.fc_pending.get(bank)
            if due is not None and due[0] <= self.cycle:
                rsp |= 1 << bank
                ok |= due[1] << bank
                frames |= due[2] << (CPN_W * bank)
                del self.fc_pending[bank]
            elif due is None and valid >> bank & 1:
                self.fc_pending[bank] = (self.cycle + self.rng.randint(2, 5),
                                         int(self.rng.random() >= self.fc_fail), self.pick_frame(bank))
        dut.fc_ready.value = (1 << self.nb) - 1
        dut.fc_rsp_valid.value = rsp
        dut.fc_rsp_ok.value = ok
        dut.fc_rsp_frame.value = frames

    def entry_of(self, bank, frame):
        if (bank, frame) not in self.entries:
            self.entries[(bank, frame)] = self.rng.getrandbits(self.heat_w - 1) | 1
        return self.entries[(bank, frame)]

    def due_answers(self, pending, width):
        """Valid bits and packed values of the per-bank answers due this cycle, taken from pending."""
        valid = values = 0
        for bank in range(self.nb):
            due = pending.get(bank)
            if due is not None and due[0] <= self.cycle:
                valid |= 1 << bank
                values |= due[1] << (width * bank)
                del pending[bank]
        return valid, values

    def drive_hx(self):
        dut = self.dut
        rsp, entries = self.due_answers(self.hx_pending, self.heat_w)
        rd = int(dut.hx_rd_valid.value)
        wr = int(dut.hx_wr_valid.value)
        pin = int(dut.hx_pin_valid.value)
        for bank in range(self.nb):
            assert (rd >> bank & 1) + (wr >> bank & 1) + (pin >> bank & 1) <= 1, \
                f"bank {bank}: two counter commands in one cycle"
            if rd >> bank & 1:
                assert bank not in self.hx_pending, "second counter read in flight"
                frame = (int(dut.hx_rd_frame.value) >> (CPN_W * bank)) & ((1 << CPN_W) - 1)
                entry = self.entry_of(bank, frame)
                self.read_entries[entry] = (bank, frame)
                del self.entries[(bank, frame)]
                self.hx_pending[bank] = (self.cycle + 2, entry)
            if pin >> bank & 1:
                frame = (int(dut.hx_pin_frame.value) >> (CPN_W * bank)) & ((1 << CPN_W) - 1)
                if int(dut.hx_pin_value.value) >> bank & 1:
                    self.pinned_frames.add((bank, frame))
                else:
                    self.pinned_frames.discard((bank, frame))
            if wr >> bank & 1:
                frame = (int(dut.hx_wr_frame.value) >> (CPN_W * bank)) & ((1 << CPN_W) - 1)
                entry = (int(dut.hx_wr_entry.value) >> (self.heat_w * bank)) & ((1 << self.heat_w) - 1)
                assert entry in self.read_entries, f"bank {bank} wrote a counter entry nobody read"
                self.entries[(bank, frame)] = entry
        dut.hx_rd_rsp_valid.value = rsp
        dut.hx_rd_rsp_entry.value = entries

    def drive_pq(self):
        """Pin queries of the remap units, answered by the counter units two cycles later."""
        dut = self.dut
        rsp, pinned = self.due_answers(self.pq_pending, REMAP_WAYS)
        valid = int(dut.pq_valid.value)
        frames = int(dut.pq_frames.value)
        for bank in range(self.nb):
            if valid >> bank & 1:
                assert bank not in self.pq_pending, f"bank {bank}: second pin query in flight"
                mask = 0
                for way in range(REMAP_WAYS):
                    frame = (frames >> ((bank * REMAP_WAYS + way) * CPN_W)) & ((1 << CPN_W) - 1)
                    if (bank, frame) in self.pinned_frames:
                        mask |= 1 << way
                self.pq_pending[bank] = (self.cycle + 2, mask)
                self.pin_queries.append((bank, mask))
        dut.pq_rsp_valid.value = rsp
        dut.pq_rsp_pinned.value = pinned

    def drive_mv(self):
        dut = self.dut
        ready = int(dut.mv_ready.value)
        valid = frames = dests = 0
        for bank in range(self.nb):
            if bank in self.mv_request and ready >> bank & 1 and int(dut.mv_valid.value) >> bank & 1:
                del self.mv_request[bank]
            if bank in self.mv_request:
                frame, dest = self.mv_request[bank]
                valid |= 1 << bank
                frames |= frame << (CPN_W * bank)
                dests |= dest << (self.bank_w * bank)
        dut.mv_valid.value = valid
        dut.mv_frame.value = frames
        dut.mv_dest.value = dests

    async def cycles(self, count):
        for _ in range(count):
            await self.step()

    async def pin(self, page, bank, unpin=0, limit=3000):
        dut = self.dut
        home = self.home(page)
        dut.s_pin_page.value = page
        dut.s_pin_bank.value = bank
        dut.s_pin_unpin.value = unpin
        dut.s_pin_valid.value = 1 << home
        await self.step()
        dut.s_pin_valid.value = 0
        start = len(self.pin_done)
        for _ in range(limit):
            if len(self.pin_done) > start:
                return self.pin_done[-1]
            await self.step()
        raise AssertionError(f"pin of {page:#x} to bank {bank} did not finish")

    async def query(self, page):
        dut = self.dut
        dut.s_query_page.value = page
        dut.s_query_valid.value = 1 << self.home(page)
        await self.step()
        dut.s_query_valid.value = 0
        start = len(self.query_answers)
        for _ in range(200):
            if len(self.query_answers) > start:
                return self.query_answers[-1]
            await self.step()
        raise AssertionError("query unanswered")

    async def occupant(self, frame):
        dut = self.dut
        bank = frame & (self.nb - 1)
        dut.inv_cpn.value = frame
        dut.inv_valid.value = 1 << bank
        await self.step()
        dut.inv_valid.value = 0
        start = len(self.inv_answers)
        for _ in range(50):
            if len(self.inv_answers) > start:
                return self.inv_answers[-1][1]
            await self.step()
        raise AssertionError("inverse read unanswered")

    async def quiesce(self, limit=5000):
        for _ in range(limit):
            if (not self.mv_request and not int(self.dut.running.value) and not self.xf_busy
                    and not any(self.ring.values()) and not self.agent_q):
                await self.cycles(20)
                if not int(self.dut.running.value):
                    return
            await self.step()
        states = []
        for bank in range(self.nb):
            mig = self.dut.g_bank[bank].u_mig
            states.append((bank, int(mig.u_source.state_reg.value), int(mig.u_dest.state_reg.value),
                           int(mig.u_holder.state_reg.value), int(mig.tbl_owner_reg.value)))
        raise AssertionError(f"swaps did not settle: {states} ring {dict(self.ring)} xf {self.xf_busy} {list(self.history)}")

    async def check_tables(self, pages, frames):
        for page in pages:
            bank, cpn, pin, err = await self.query(page)
            assert bank == self.home(page) and not err
            assert cpn == self.model.frame_of(page), \
                f"page {page:#x}: engine maps to {cpn:#x}, model {self.model.frame_of(page):#x}"
            assert pin == int(page in self.model.pinned), f"page {page:#x}: pin {pin}"
        for frame in frames:
            got = await self.occupant(frame)
            want = self.model.occupant(frame)
            assert got == want, f"frame {frame:#x}: occupant {got} model {want}"
        for bank in range(self.nb):
            assert self.migration_events[bank] == self.expected_migrations[bank], \
                f"bank {bank}: {self.migration_events[bank]} migrations, model {self.expected_migrations[bank]}"


@cocotb.test()
async def pins(dut):
    """Pin a page to another bank, pin in place, refuse a pin elsewhere, unpin."""
    bench = Bench(dut, 21)
    await bench.start()
    nb = bench.nb
    page = 0x1230 | 1
    target = 2
    bank, ok, cause = await bench.pin(page, target)
    assert ok and cause == 0, (bank, ok, cause)
    assert bank == 1, "pin reported by the wrong bank"
    assert len(bench.finished) == 1
    frame = bench.model.frame_of(page)
    assert frame & (nb - 1) == target, f"page now in frame {frame:#x}"
    await bench.quiesce()
    await bench.check_tables([page, bench.finished[0].get("partner_page") or page], [frame, page])
    assert bench.entries.get((target, frame)) is not None, "counter entry did not move"

    # pinned elsewhere: refused, page stays
    bank, ok, cause = await bench.pin(page, 3)
    assert not ok and cause == CAUSE_PINNED
    # pin in place: no swap
    done = len(bench.finished)
    bank, ok, cause = await bench.pin(page, target)
    assert ok and len(bench.finished) == done
    # unpin keeps the frame
    bank, ok, cause = await bench.pin(page, 0, unpin=1)
    assert ok
    bench.model.pinned.discard(page)
    await bench.check_tables([page], [frame])

    # a page pinned in its own frame stays there and reads pinned
    other = 0x4440 | 3
    bank, ok, cause = await bench.pin(other, 3)
    assert ok and bank == 3 and len(bench.finished) == done
    bench.model.pinned.add(other)
    bench.model.fwd[other] = other
    await bench.check_tables([other], [other])
    bank, ok, cause = await bench.pin(other, 0, unpin=1)
    assert ok
    bench.model.pinned.discard(other)
    bench.model.fwd.pop(other)
    await bench.check_tables([other], [other])

    # page back home by a pin to its home bank, a one-bank swap when the home
    # frame is chosen... any frame of bank 1 will do
    bank, ok, cause = await bench.pin(page, 1)
    assert ok
    bench.model.pinned.discard(page)
    bank, ok, cause = await bench.pin(page, 1, unpin=1)
    assert ok
    await bench.quiesce()
    touched = {page} | {s.get("partner_page") for s in bench.finished if s.get("partner_page") is not None}
    frames = {s["frame"] for s in bench.finished} | {s["partner_frame"] for s in bench.finished}
    await bench.check_tables(sorted(touched), sorted(frames))
    assert sum(bench.cancel_events.values()) == 0


@cocotb.test()
async def pin_of_page_leaving_for_empty_frame(dut):
    """A pin is asked for a page while the page's own bank swaps it into an empty phantom frame. The
    home looks the page up before the swap commits, so the pin reaches a frame the page has left
    empty. It must fail with cause 1, as for a page that moved, and not with the parity cause."""
    bench = Bench(dut, 26)
    await bench.start()
    page = 0x3570 | 1
    phantom = (1 << PAGE_W) | 0x2460 | 2
    bench.next_frame[2] = phantom
    bench.mv_request[1] = (page, 2)
    bank, ok, cause = await bench.pin(page, 3)
    await bench.quiesce()
    assert [(s["page"], s["partner_frame"], s.get("partner_page")) for s in bench.finished] == \
        [(page, phantom, None)], f"the swap into the empty frame did not run alone: {bench.finished}"
    assert bank == 1 and not ok and cause == CAUSE_BUSY, \
        f"pin of a page that left for an empty frame: bank {bank} ok {ok} cause {cause}"
    assert await bench.occupant(page) is None
    await bench.check_tables([page], [page, phantom])


@cocotb.test()
async def random_moves(dut):
    """Placement requests at every bank, with refusals, quarantined scans, ring backpressure and one-bank swaps."""
    bench = Bench(dut, 22)
    await bench.start()
    nb = bench.nb
    bench.xf_fail = 0.1
    bench.fc_fail = 0.1
    bench.ring_ready_rate = 0.7
    pages = set()
    frames = set()
    for _ in range(4000):
        for bank in range(nb):
            if bank not in bench.mv_request and bench.rng.random() < 0.02:
                frame = bench.pick_frame(bank)
                bench.mv_request[bank] = (frame, bench.rng.randrange(nb))
                frames.add(frame)
        await bench.step()
    await bench.quiesce()
    for swap in bench.finished:
        if swap["page"] is not None:
            pages.add(swap["page"])
        frames.update((swap["frame"], swap["partner_frame"]))
        if swap.get("partner_page") is not None:
            pages.add(swap["partner_page"])
    assert len(bench.finished) > 20, f"only {len(bench.finished)} swaps"
    assert sum(bench.cancel_events.values()) > 5
    assert any(s["partner"] == s["source"] for s in bench.finished), "no one-bank swap ran"
    dut._log.info("swaps %d cancels %d", len(bench.finished), sum(bench.cancel_events.values()))
    await bench.check_tables(sorted(pages), sorted(frames))
    for bank, log in bench.xf_log.items():
        for (op, _), (next_op, _) in zip(log, log[1:]):
            follows = {XF_SCAN: {XF_RESERVE, XF_ABORT, XF_SCAN}, XF_RESERVE: {XF_LOCK, XF_ABORT, XF_SCAN},
                       XF_LOCK: {XF_STREAM}, XF_STREAM: {XF_UNLOCK}, XF_UNLOCK: {XF_SCAN},
                       XF_ABORT: {XF_SCAN}}
            assert next_op in follows[op], f"bank {bank}: line mover command {next_op} after {op}"


@cocotb.test()
async def partner_stream_outlasts_unlock(dut):
    """The partner's line mover is still streaming when the initiator's MIG_UNLOCK arrives, as when the
    partner installs the last lines after its own have left. The partner must unlock once its stream is
    done, and the pin must finish."""
    bench = Bench(dut, 25)
    await bench.start()
    page = 0x2460 | 1
    target = 2
    bench.stream_delay[target] = 300
    unlock_seen = []
    original = bench.on_flit

    def watch(bank, flit):
        if flit.op == OP_MIG and flit.sub == UNLOCK and bench.ep_bank(flit.dst) == target:
            unlock_seen.append(bench.xf_busy.get(target))
        original(bank, flit)

    bench.on_flit = watch
    bank, ok, cause = await bench.pin(page, target, limit=2000)
    assert ok and cause == 0, (bank, ok, cause)
    assert unlock_seen == [XF_STREAM], f"MIG_UNLOCK did not reach the partner during its stream: {unlock_seen}"
    ops = [op for op, _ in bench.xf_log[target]]
    assert ops[-2:] == [XF_STREAM, XF_UNLOCK], f"partner line mover commands {ops}"
    await bench.quiesce()
    frame = bench.model.frame_of(page)
    assert frame & (bench.nb - 1) == target, f"page now in frame {frame:#x}"
    await bench.check_tables([page, bench.finished[0].get("partner_page") or page],
                             [frame, page])


@cocotb.test()
async def stream_starts_at_lock(dut):
    """Both frames take long to drain, the partner's longer. Each line mover
    must start its stream once its own lock has settled, without waiting for
    either drain or for MIG_STREAM. The partner sends MIG_LOCKED only after
    its drain, and the commits wait for both drains."""
    bench = Bench(dut, 27)
    await bench.start()
    page = 0x3570 | 1
    source = bench.home(page)
    target = 2
    drain = 200
    source_drain = 120
    bench.lock_delay[target] = drain
    bench.lock_delay[source] = source_drain
    seen = defaultdict(list)
    original = bench.on_flit

    def watch(bank, flit):
        if flit.op == OP_MIG and flit.sub in (LOCKED, TBL_COMMIT, STREAM):
            seen[flit.sub].append(bench.cycle)
        original(bank, flit)

    bench.on_flit = watch
    bank, ok, cause = await bench.pin(page, target, limit=3000)
    assert ok and cause == 0, (bank, ok, cause)
    await bench.quiesce()

    def issued(bank, op):
        times = [cycle for cycle, logged in bench.xf_times[bank] if logged == op]
        assert times, f"bank {bank}: no line mover command {op}"
        return times[-1]

    source_lock, source_stream = issued(source, XF_LOCK), issued(source, XF_STREAM)
    target_lock, target_stream = issued(target, XF_LOCK), issued(target, XF_STREAM)
    assert source_stream - source_lock < source_drain, (source_lock, source_stream)
    assert target_stream - target_lock < drain, (target_lock, target_stream)
    assert target_stream < min(seen[STREAM]), \
        f"partner stream at {target_stream} waited for MIG_STREAM at {min(seen[STREAM])}"
    assert seen[LOCKED] and seen[TBL_COMMIT] and seen[STREAM], dict(seen)
    assert min(seen[LOCKED]) >= target_lock + drain, f"MIG_LOCKED before the partner drained: {dict(seen)}"
    assert min(seen[TBL_COMMIT]) > min(seen[LOCKED]), f"commits before the partner locked: {dict(seen)}"
    assert min(seen[TBL_COMMIT]) >= source_lock + source_drain, f"commits before the initiator drained: {dict(seen)}"
    frame = bench.model.frame_of(page)
    assert frame & (bench.nb - 1) == target, f"page now in frame {frame:#x}"


@cocotb.test()
async def reset_mid_swap(dut):
    """A clk reset in the middle of swaps empties the tables, and swaps and pins run again after it."""
    bench = Bench(dut, 23)
    await bench.start()
    nb = bench.nb
    for bank in range(nb):
        bench.mv_request[bank] = (bench.pick_frame(bank), (bank + 1) % nb)
    for _ in range(400):
        await bench.step()
        if int(dut.running.value) and bench.locked and any(bench.locked.values()):
            break
    assert int(dut.running.value), "no swap was running at the reset"
    started = list(bench.finished)
    dut.rst_n.value = 0
    await bench.step()
    await bench.step()
    dut.rst_n.value = 1
    # The testbench's ring, line movers and counters lose their state too
    bench.ring.clear()
    bench.agent_q.clear()
    bench.acks_due.clear()
    bench.xf_busy.clear()
    bench.xf_done.clear()
    bench.fc_pending.clear()
    bench.hx_pending.clear()
    bench.mv_request.clear()
    bench.locked.clear()
    bench.drained_at.clear()
    bench.swaps.clear()
    bench.model = TableModel()
    while int(dut.init_done.value) != (1 << nb) - 1:
        await bench.step()
    assert not int(dut.running.value)
    touched = ({s["page"] for s in started} | {s.get("partner_page") for s in started}) - {None}
    frames = {s["frame"] for s in started} | {s["partner_frame"] for s in started}
    for page in sorted(touched):
        _, cpn, pin, err = await bench.query(page)
        assert cpn == page and not pin and not err, f"page {page:#x} kept frame {cpn:#x} across the reset"
    for frame in sorted(frames):
        assert await bench.occupant(frame) == bench.model.occupant(frame)
    bench.migration_events.clear()
    bench.expected_migrations.clear()
    bench.finished.clear()
    page = 0x5550 | 2
    bank, ok, cause = await bench.pin(page, 0)
    assert ok, (bank, ok, cause)
    await bench.quiesce()
    await bench.check_tables([page], [bench.model.frame_of(page)])


@cocotb.test()
async def homing_swap(dut):
    """Moving nine pages of one forward set out of their home fills the set: the ninth swap is refused
    with a victim, and the home bank later sends the victim page back to its own frame."""
    bench = Bench(dut, 24)
    await bench.start()
    nb = bench.nb
    home = 1
    set_bits = (128 // 8 - 1).bit_length()
    index = 5
    pages = [(k << (bench.bank_w + set_bits)) | (index << bench.bank_w) | home for k in range(1, 10)]
    homing = []
    original = bench.on_flit

    def watch(bank, flit):
        if flit.op == OP_MIG and flit.sub == FRAME_REQ and flit.aux >> 12 & 1:
            homing.append((bank, flit.cpn, flit.addr >> 6))
        original(bank, flit)

    bench.on_flit = watch
    # Partner frames hold their own pages, which come to the home in exchange
    bench.frame_pool = {b: sorted({(bench.rng.getrandbits(12) << bench.bank_w) | b for _ in range(40)})
                        for b in range(nb)}
    for page in pages:
        bench.mv_request[home] = (page, 2 + (page >> 8) % 2)
        await bench.quiesce()
    assert sum(bench.cancel_events.values()) >= 1, "the ninth swap was not refused"
    await bench.cycles(600)
    await bench.quiesce()
    assert homing, "no homing swap ran"
    assert homing[0][0] == home, "the homing swap did not start at the page's home"
    moved = [s["page"] for s in bench.finished if s["page"] is not None]
    frames = {s["frame"] for s in bench.finished} | {s["partner_frame"] for s in bench.finished}
    await bench.check_tables(sorted(set(pages) | set(moved)), sorted(frames))
    back = [p for p in pages if bench.model.frame_of(p) == p]
    assert back, "no page of the full set is back in its own frame"


@cocotb.test()
async def empty_frames(dut):
    """A page that swaps into an empty phantom frame leaves its non-phantom frame empty: the frame
    reads as having no occupant, a later swap fills it, and its empty entry, named as an inverse or
    forward victim, is homed by a swap that brings the frame's own page back."""
    bench = Bench(dut, 25)
    await bench.start()
    nb = bench.nb
    set_bits = (128 // 8 - 1).bit_length()
    shift = bench.bank_w + set_bits
    phantom = 1 << PAGE_W

    def frame(bank, index, tag, is_phantom=False):
        return (phantom if is_phantom else 0) | (tag << shift) | (index << bench.bank_w) | bank

    homing = []
    original = bench.on_flit

    def watch(bank, flit):
        if flit.op == OP_MIG and flit.sub == FRAME_REQ and flit.aux >> FIXED_BIT & 1:
            homing.append((bank, flit.cpn, flit.aux >> EMPTY_BIT & 1, flit.payload & ((1 << CPN_W) - 1)))
        original(bank, flit)

    bench.on_flit = watch

    async def move(source_frame, dest, dest_frame):
        bench.next_frame[dest] = dest_frame
        bench.mv_request[source_frame & (nb - 1)] = (source_frame, dest)
        await bench.quiesce()
        del bench.next_frame[dest]

    # Frame F of bank 1 gives its page to an empty phantom frame of bank 2
    vacated = frame(1, 3, 0x21)
    target = frame(2, 3, 0x21, is_phantom=True)
    await move(vacated, 2, target)
    assert len(bench.finished) == 1 and bench.finished[0]["partner_page"] is None
    # the empty frame is marked to its line mover, and the leaving page's frame is not
    assert bench.stream_empty[2][-1] == (target, 0b01), \
        f"stream of the empty frame at bank 2: {bench.stream_empty[2]}"
    assert bench.stream_empty[1][-1] == (vacated, 0b10), f"stream at bank 1: {bench.stream_empty[1]}"
    assert await bench.occupant(vacated) is None, "the vacated frame still reads as holding its page"
    await bench.check_tables([vacated], [vacated, target])

    # A page from bank 3 then takes the empty frame, and its own frame is left empty
    arriving = frame(3, 6, 0x15)
    await move(arriving, 1, vacated)
    assert bench.finished[-1]["partner_page"] is None, "an empty frame was answered with an occupant"
    await bench.check_tables([vacated, arriving], [vacated, arriving, target])
    assert await bench.occupant(vacated) == arriving and await bench.occupant(arriving) is None

    # Page 0 into an empty phantom frame, and a page into the frame it left
    await move(0, 1, frame(1, 2, 0x11, is_phantom=True))
    await move(frame(2, 0, 0x9), 0, 0)
    await bench.check_tables([0, frame(2, 0, 0x9)], [0, frame(1, 2, 0x11, is_phantom=True)])

    # Inverse victim: an empty entry in way 0 of set 9 of bank 1, then seven
    # pages of bank 0 moving into phantom frames of that set fill it
    index = 9
    empty = frame(1, index, 0x33)
    await move(empty, 2, frame(2, 5, 0x33, is_phantom=True))
    visitors = [frame(0, k, 0x40 + k) for k in range(8)]
    slots = [frame(1, index, 0x50 + k, is_phantom=True) for k in range(8)]
    for visitor, slot in zip(visitors[:7], slots[:7]):
        await move(visitor, 1, slot)
    done = len(bench.finished)
    cancels = sum(bench.cancel_events.values())
    await move(visitors[7], 1, slots[7])
    await bench.cycles(300)
    await bench.quiesce()
    assert sum(bench.cancel_events.values()) > cancels, "the ninth inverse entry was not refused"
    assert any(h[0] == 1 and h[2] and h[3] == frame(2, 5, 0x33, is_phantom=True) for h in homing), \
        f"no homing swap of the empty frame ran: {homing}"
    assert bench.model.frame_of(empty) == empty and await bench.occupant(empty) == empty
    await move(visitors[7], 1, slots[7])
    assert bench.model.frame_of(visitors[7]) == slots[7], "the set has no room after the homing swap"

    # Forward victim: pages of set 12 of bank 1 leave for phantom frames, so
    # both the forward set and the inverse set fill; the ninth is refused and
    # the first page goes home into its empty frame
    index = 12
    pages = [frame(1, index, 0x60 + k) for k in range(9)]
    away = [frame(2 + (k & 1), k, 0x70 + k, is_phantom=True) for k in range(9)]
    for page, slot in zip(pages[:8], away[:8]):
        await move(page, slot & (nb - 1), slot)
    cancels = sum(bench.cancel_events.values())
    await move(pages[8], away[8] & (nb - 1), away[8])
    await bench.cycles(300)
    await bench.quiesce()
    assert sum(bench.cancel_events.values()) > cancels, "the ninth forward entry was not refused"
    assert any(h[0] == 1 and h[2] and h[3] == away[0] for h in homing), \
        f"no forward homing swap into the empty frame ran: {homing}"
    assert bench.model.frame_of(pages[0]) == pages[0]

    touched = {p for s in bench.finished for p in (s["page"], s.get("partner_page")) if p is not None}
    frames = {s["frame"] for s in bench.finished} | {s["partner_frame"] for s in bench.finished}
    await bench.check_tables(sorted(touched), sorted(frames))


@cocotb.test()
async def homing_skips_remote_pin(dut):
    """The first page moved out of a full forward set leaves its own frame to a page homed at
    another bank, which is then pinned there. When the set fills, the victim choice skips the
    page whose homing swap would move the pinned one, and another page of the set comes home
    without a cancelled attempt."""
    bench = Bench(dut, 29)
    await bench.start()
    nb = bench.nb
    home = 1
    set_bits = (128 // 8 - 1).bit_length()
    index = 5
    pages = [(k << (bench.bank_w + set_bits)) | (index << bench.bank_w) | home for k in range(1, 10)]
    bench.frame_pool = {b: sorted({(bench.rng.getrandbits(12) << bench.bank_w) | b for _ in range(40)})
                        for b in range(nb)}

    # The first page leaves for bank 2, whose page takes its frame and is pinned there
    bench.mv_request[home] = (pages[0], 2)
    await bench.quiesce()
    guest = bench.finished[-1].get("partner_page")
    assert guest is not None and bench.home(guest) == 2, f"partner page {guest}"
    assert bench.model.frame_of(guest) == pages[0], "the partner page did not take the first page's frame"
    _, ok, cause = await bench.pin(guest, home)
    assert ok and cause == 0, f"pin in place failed with cause {cause}"
    bench.model.pinned.add(guest)
    assert (home, pages[0]) in bench.pinned_frames, "the pin did not reach the counter unit"

    cancelled = []
    original = bench.on_flit

    def watch(bank, flit):
        if flit.op == OP_MIG and flit.sub == CANCEL and bank in bench.swaps:
            cancelled.append(dict(bench.swaps[bank]))
        original(bank, flit)

    bench.on_flit = watch
    for page in pages[1:]:
        bench.mv_request[home] = (page, 2 + (page >> 8) % 2)
        await bench.quiesce()
    await bench.cycles(600)
    await bench.quiesce()
    assert any(not swap["fixed"] and swap["page"] == pages[-1] for swap in cancelled), \
        f"the ninth swap was not refused: {cancelled}"
    homing = [swap for swap in cancelled if swap["fixed"]]
    assert not homing, f"homing swaps cancelled: {homing}"
    assert any(mask for bank, mask in bench.pin_queries if bank == home), "no victim choice saw the pin"
    assert bench.model.frame_of(guest) == pages[0], "the pinned page left its frame"
    back = [p for p in pages[1:] if bench.model.frame_of(p) == p]
    assert back, "no page of the full set is back in its own frame"
    moved = [s["page"] for s in bench.finished if s["page"] is not None]
    frames = {s["frame"] for s in bench.finished} | {s["partner_frame"] for s in bench.finished}
    await bench.check_tables(sorted(set(pages) | set(moved)), sorted(frames))
