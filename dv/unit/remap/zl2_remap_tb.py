"""cocotb testbench for zl2_remap."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

PAGE_W = 32
CPN_W = 33
WAYS = 8
RESERVATIONS = 4
RESERVE, COMMIT, RELEASE, LOOKUP = 0, 1, 2, 3
NO_OCCUPANT = 1 << PAGE_W
CAUSE_REMAP_PARITY = 2
WATCHDOG_CYCLES = 100000
# A table change is answered within 14 cycles of being taken: up to eight
# cycles waiting for the RAMs, the cycle that holds the lookups, the read, the
# decision, the write and the answer
TABLE_BOUND = 14
# A reservation that must name a victim also asks the counter table, which
# the testbench answers two cycles after the handshake: three cycles more
PIN_QUERY_CYCLES = 3


class RemapModel:
    """Both tables as 8-way sets, reservations and corrupted sets, following the specification."""

    def __init__(self, num_banks, entries, bank_id):
        self.bank_w = max(1, (num_banks - 1).bit_length())
        self.sets = entries // WAYS
        self.set_w = max(1, (self.sets - 1).bit_length())
        self.bank_id = bank_id
        # Frames of this bank whose occupants the counter table shows pinned.
        # It is not cleared by a reset of the tables, as the counter table's
        # pins would be set again by the same pins.
        self.pinned_frames = set()
        self.reset()

    def reset(self):
        # way slot: (tag, value, pin) or None
        self.tables = {False: [[None] * WAYS for _ in range(self.sets)],
                       True: [[None] * WAYS for _ in range(self.sets)]}
        self.corrupt = set()
        self.reservations = []

    def index(self, key):
        return (key >> self.bank_w) & (self.sets - 1)

    def tag(self, key):
        return key >> (self.bank_w + self.set_w)

    def key_of(self, tag, index):
        return (tag << (self.bank_w + self.set_w)) | (index << self.bank_w) | self.bank_id

    def find(self, inverse, key):
        row = self.tables[inverse][self.index(key)]
        for way, slot in enumerate(row):
            if slot is not None and slot[0] == self.tag(key):
                return way, slot
        return None, None

    def error(self, inverse, key):
        return (inverse, self.index(key)) in self.corrupt

    def forward(self, page):
        """(cpn, pin) of page, identity when absent."""
        way, slot = self.find(False, page)
        if slot is None:
            return page, 0
        return slot[1], slot[2]

    def inverse(self, cpn):
        """(occupant, no_occupant) of frame cpn. An entry naming a non-phantom
        frame's own page marks the frame empty."""
        way, slot = self.find(True, cpn)
        if slot is not None:
            if not cpn >> PAGE_W and slot[1] == cpn:
                return None, 1
            return slot[1], 0
        if cpn >> PAGE_W:
            return None, 1
        return cpn & ((1 << PAGE_W) - 1), 0

    def table_value(self, inverse, key):
        """Value of a table lookup (operation 3): no occupant has the top bit set."""
        if not inverse:
            return self.forward(key)[0]
        occupant, none = self.inverse(key)
        return NO_OCCUPANT if none else occupant

    def lookup(self, page, cpn, use_fwd):
        error = self.error(True, cpn) or (use_fwd and self.error(False, page))
        occupant, none = self.inverse(cpn)
        stale = error or none or occupant != page
        fwd_cpn, pin = self.forward(page) if use_fwd else (None, None)
        return dict(error=int(error), occupant=occupant, none=none, stale=int(stale),
                    fwd_cpn=fwd_cpn, pin=pin, empty=int(none and not error and not cpn >> PAGE_W))

    def is_removal(self, inverse, key, value, pin=0):
        if inverse:
            if key >> PAGE_W:
                return bool(value >> PAGE_W)
            return value == key
        return value == key and not pin

    def stored(self, inverse, key, value):
        """No occupant of a non-phantom frame is kept as the frame's own page."""
        if inverse and not key >> PAGE_W and value >> PAGE_W:
            return key
        return value

    def reserved_ways(self, inverse, index):
        return {r["way"] for r in self.reservations
                if r["inverse"] == inverse and r["way"] is not None and self.index(r["key"]) == index}

    def held(self, inverse, key):
        for r in self.reservations:
            if r["inverse"] == inverse and r["key"] == key:
                return r
        return None

    def own_page_pinned(self, tag, index):
        """A non-phantom frame whose own page is pinned elsewhere, as its home's
        forward table shows. A forward set with a parity error shows nothing."""
        frame = self.key_of(tag, index)
        if frame >> PAGE_W or (False, index) in self.corrupt:
            return False
        _, slot = self.find(False, frame)
        return slot is not None and bool(slot[2])

    def reserve(self, inverse, key, value, pin):
        """Returns (ok, victim_key, victim_value) and records the reservation."""
        refuse = (0, key, 0)
        index = self.index(key)
        if self.error(inverse, key) or self.held(inverse, key) or len(self.reservations) >= RESERVATIONS:
            return refuse
        row = self.tables[inverse][index]
        reserved = self.reserved_ways(inverse, index)
        removal = self.is_removal(inverse, key, value, pin)
        way, slot = self.find(inverse, key)
        if slot is not None:
            if way in reserved or (not inverse and slot[2] and not pin and value != slot[1]):
                return refuse
            chosen = way
        elif removal:
            chosen = None
        else:
            free = [w for w in range(WAYS) if row[w] is None and w not in reserved]
            if not free:
                victims = [w for w in range(WAYS)
                           if row[w] is not None and w not in reserved and not row[w][2]
                           and not (inverse and self.own_page_pinned(row[w][0], index))
                           and not (inverse and self.key_of(row[w][0], index) >> PAGE_W)
                           and self.key_of(row[w][0], index) not in self.pinned_frames]
                if not victims:
                    return refuse
                victim = victims[0]
                victim_key = self.key_of(row[victim][0], index)
                victim_value = row[victim][1]
                if inverse and not victim_key >> PAGE_W and victim_value == victim_key:
                    victim_value = NO_OCCUPANT
                return 0, victim_key, victim_value
            chosen = free[0]
        self.reservations.append(dict(inverse=inverse, key=key, value=self.stored(inverse, key, value),
                                      pin=pin, way=chosen, removal=removal))
        return 1, None, None

    def commit(self, inverse, key):
        r = self.held(inverse, key)
        if r is None:
            return 0
        self.reservations.remove(r)
        if r["way"] is None:
            return 1
        if self.error(inverse, key):
            return 0
        row = self.tables[inverse][self.index(key)]
        row[r["way"]] = None if r["removal"] else (self.tag(key), r["value"], r["pin"] if not inverse else 0)
        return 1

    def release(self, inverse, key):
        r = self.held(inverse, key)
        if r is None:
            return 0
        self.reservations.remove(r)
        return 1


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_banks = int(dut.NUM_BANKS.value)
        self.entries = int(dut.REMAP_ENTRIES.value)
        self.bank_id = int(os.environ["ZL2_BANK_ID"])
        self.model = RemapModel(self.num_banks, self.entries, self.bank_id)
        m = self.model
        self.fwd_tag_w = PAGE_W - m.bank_w - m.set_w
        self.inv_tag_w = CPN_W - m.bank_w - m.set_w
        self.hot_sets = self.rng.sample(range(m.sets), 2)
        self.fwd_tags = {s: [self.rng.getrandbits(self.fwd_tag_w) for _ in range(12)] for s in self.hot_sets}
        self.inv_tags = {s: [self.rng.getrandbits(self.inv_tag_w) for _ in range(12)] for s in self.hot_sets}
        # Half the hot frames are the own frames of hot pages, so that pinned
        # pages steer the inverse victim choice
        for s in self.hot_sets:
            self.inv_tags[s][:6] = self.fwd_tags[s][:6]
        # Two hot frames and the own frame of one hot page hold pinned pages
        for s in self.hot_sets:
            m.pinned_frames |= {m.key_of(self.inv_tags[s][7], s), m.key_of(self.inv_tags[s][8], s),
                                m.key_of(self.fwd_tags[s][9], s)}
        self.last_pin_query = None
        self.cycle = 0
        self.lookups = deque()
        self.fwd_expect = deque()
        self.inv_expect = deque()
        self.tbl_expect = None
        self.busy = None
        self.err_events = []
        self.stats = dict(lookups=0, errors=0, refused=0, victims=0, ok=0, stale=0, empty=0, holds=0,
                          pin_queries=0)

    # keys
    def page(self, avoid=None):
        if self.rng.random() < 0.8:
            index = self.rng.choice(self.hot_sets)
            tag = self.rng.choice(self.fwd_tags[index])
        else:
            index = self.rng.randrange(self.model.sets)
            tag = self.rng.getrandbits(self.fwd_tag_w)
        key = self.model.key_of(tag, index)
        if avoid is not None and avoid == (False, index):
            return None
        return key

    def frame(self, avoid=None):
        if self.rng.random() < 0.8:
            index = self.rng.choice(self.hot_sets)
            tag = self.rng.choice(self.inv_tags[index])
        else:
            index = self.rng.randrange(self.model.sets)
            tag = self.rng.getrandbits(self.inv_tag_w)
        key = self.model.key_of(tag, index)
        if avoid is not None and avoid == (True, index):
            return None
        return key

    async def start(self):
        # The checker's swap-only assertions stay off unless a test drives swaps alone
        self.dut.u_remap_checker.swaps_only.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        cocotb.start_soon(self.counter_table())
        await self.reset()

    async def counter_table(self):
        """The counter table's side of the pin query: ready at once, answered two cycles after
        the handshake with the candidates found in the model's pinned frames."""
        dut = self.dut
        dut.pq_ready.value = 1
        dut.pq_rsp_valid.value = 0
        dut.pq_rsp_pinned.value = 0
        due = None
        while True:
            await FallingEdge(dut.clk)
            dut.pq_rsp_valid.value = 0
            if not int(dut.rst_n.value):
                due = None
            if due is not None:
                due[0] -= 1
                if due[0] == 0:
                    dut.pq_rsp_valid.value = 1
                    dut.pq_rsp_pinned.value = due[1]
                    due = None
            if int(dut.pq_valid.value) and int(dut.rst_n.value):
                assert due is None, f"cycle {self.cycle}: a second pin query before the answer"
                frames = int(dut.pq_frames.value)
                mask = 0
                for way in range(WAYS):
                    if (frames >> (way * CPN_W)) & ((1 << CPN_W) - 1) in self.model.pinned_frames:
                        mask |= 1 << way
                due = [2, mask]
                self.last_pin_query = self.cycle
                self.stats["pin_queries"] += 1

    def idle(self):
        dut = self.dut
        for name in ("lk_valid", "fwd_valid", "inv_valid", "tbl_valid"):
            getattr(dut, name).value = 0
        dut.lk_page.value = 0
        dut.lk_cpn.value = 0
        dut.lk_fwd.value = 0
        dut.fwd_page.value = 0
        dut.inv_cpn.value = 0
        dut.tbl_op.value = 0
        dut.tbl_inverse.value = 0
        dut.tbl_key.value = 0
        dut.tbl_value.value = 0
        dut.tbl_pin.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.lookups.clear()
        self.fwd_expect.clear()
        self.inv_expect.clear()
        self.tbl_expect = None
        self.busy = None
        waited = 0
        while True:
            await Timer(1, unit="ns")
            for name in ("fwd_ready", "inv_ready", "tbl_ready"):
                assert int(getattr(dut, name).value) == int(dut.init_done.value), f"{name} during init"
            if int(dut.init_done.value):
                break
            await FallingEdge(dut.clk)
            waited += 1
            assert waited <= self.model.sets + 2, "init sweep too long"
        assert waited >= self.model.sets - 1, f"init sweep took {waited} cycles"

    def corrupt(self, inverse):
        """Flip one bit of one row of a table, outside the set a table change is using."""
        index = self.rng.choice(self.hot_sets + [self.rng.randrange(self.model.sets)])
        if self.busy is not None and self.busy[1] == index:
            return
        ram = self.dut.u_inv_ram if inverse else self.dut.u_fwd_ram
        word = ram.mem[index]
        value = int(word.value)
        value ^= 1 << self.rng.randrange(len(word))
        word.value = value
        self.model.corrupt.add((inverse, index))

    def check_lookup(self, expected):
        dut = self.dut
        got_error = int(dut.lk_rsp_error.value)
        assert got_error == expected["error"], f"cycle {self.cycle}: lk error {got_error} {expected}"
        self.stats["lookups"] += 1
        if got_error:
            self.stats["errors"] += 1
            assert int(dut.lk_rsp_stale.value) == 1
            return
        assert int(dut.lk_rsp_no_occupant.value) == expected["none"], f"cycle {self.cycle}: {expected}"
        if not expected["none"]:
            assert int(dut.lk_rsp_occupant.value) == expected["occupant"], f"cycle {self.cycle}: {expected}"
        assert int(dut.lk_rsp_stale.value) == expected["stale"], f"cycle {self.cycle}: {expected}"
        self.stats["stale"] += expected["stale"]
        self.stats["empty"] += expected["empty"]
        if expected["fwd_cpn"] is not None:
            assert int(dut.lk_rsp_fwd_cpn.value) == expected["fwd_cpn"], f"cycle {self.cycle}: {expected}"
            assert int(dut.lk_rsp_fwd_pin.value) == expected["pin"], f"cycle {self.cycle}: {expected}"

    def check_outputs(self):
        """At the falling edge, compare every response that is out now."""
        dut = self.dut
        expected = self.lookups.popleft() if self.lookups and self.lookups[0][0] == self.cycle else None
        assert int(dut.lk_rsp_valid.value) == (expected is not None), f"cycle {self.cycle}: lk_rsp_valid"
        if expected is not None:
            self.check_lookup(expected[1])

        if int(dut.fwd_rsp_valid.value):
            assert self.fwd_expect, f"cycle {self.cycle}: unexpected fwd response"
            (page, error, cpn), due = self.fwd_expect.popleft()
            assert self.cycle >= due
            assert int(dut.fwd_rsp_error.value) == int(error)
            if not error:
                assert int(dut.fwd_rsp_cpn.value) == cpn, f"cycle {self.cycle}: fwd {page:#x}"
        if int(dut.inv_rsp_valid.value):
            assert self.inv_expect, f"cycle {self.cycle}: unexpected inv response"
            (cpn, error, occupant, none), due = self.inv_expect.popleft()
            assert self.cycle >= due
            assert int(dut.inv_rsp_error.value) == int(error)
            if not error:
                assert int(dut.inv_rsp_no_occupant.value) == none
                if not none:
                    assert int(dut.inv_rsp_page.value) == occupant, f"cycle {self.cycle}: inv {cpn:#x}"

        if int(dut.tbl_rsp_valid.value):
            assert self.tbl_expect is not None, f"cycle {self.cycle}: unexpected table response"
            op, inverse, key, value, pin = self.tbl_expect
            if op == LOOKUP:
                ok = int(not self.model.error(inverse, key))
                if ok:
                    got = int(dut.tbl_rsp_victim_value.value)
                    want = self.model.table_value(inverse, key)
                    assert got == want, f"cycle {self.cycle}: lookup {key:#x} gave {got:#x}, model {want:#x}"
                victim_key = victim_value = None
            elif op == RESERVE:
                ok, victim_key, victim_value = self.model.reserve(inverse, key, value, pin)
            elif op == COMMIT:
                ok, victim_key, victim_value = self.model.commit(inverse, key), None, None
            else:
                ok, victim_key, victim_value = self.model.release(inverse, key), None, None
            got_ok = int(dut.tbl_rsp_ok.value)
            assert got_ok == ok, f"cycle {self.cycle}: table op {self.tbl_expect} ok {got_ok}"
            if op == RESERVE and not ok:
                self.stats["refused"] += 1
                assert int(dut.tbl_rsp_victim_key.value) == victim_key, \
                    f"cycle {self.cycle}: victim key {int(dut.tbl_rsp_victim_key.value):#x} expected {victim_key:#x}"
                if victim_key != key:
                    self.stats["victims"] += 1
                    assert int(dut.tbl_rsp_victim_value.value) == victim_value
            self.stats["ok"] += ok
            self.tbl_expect = None
            self.busy = None
        else:
            queried = self.last_pin_query is not None and self.last_pin_query >= self.tbl_expect_cycle \
                if self.tbl_expect is not None else False
            bound = TABLE_BOUND + (PIN_QUERY_CYCLES if queried else 0)
            assert self.tbl_expect is None or self.cycle <= bound + self.tbl_expect_cycle, \
                f"cycle {self.cycle}: table change taken at {self.tbl_expect_cycle} not answered"
        if int(dut.lk_hold.value):
            self.stats["holds"] += 1

        if int(dut.m_err_valid.value):
            assert int(dut.m_err_cause.value) == CAUSE_REMAP_PARITY
            self.err_events.append(int(dut.m_err_addr.value) >> 6)

    def random_table_op(self):
        rng = self.rng
        model = self.model
        held = model.reservations
        inverse = rng.random() < 0.5
        roll = rng.random()
        if held and roll < 0.4:
            r = rng.choice(held)
            return (COMMIT if rng.random() < 0.8 else RELEASE, r["inverse"], r["key"], 0, 0)
        if roll < 0.44:
            key = self.frame() if inverse else self.page()
            return (rng.choice([COMMIT, RELEASE]), inverse, key, 0, 0)
        if roll < 0.52:
            key = self.frame() if inverse else self.page()
            return (LOOKUP, inverse, key, 0, 0)
        key = self.frame() if inverse else self.page()
        if rng.random() < 0.08:
            value = (1 << PAGE_W) if inverse else key
            if inverse and not key >> PAGE_W and rng.random() < 0.5:
                value = key & ((1 << PAGE_W) - 1)
        elif inverse:
            value = rng.getrandbits(PAGE_W)
        else:
            value = rng.getrandbits(CPN_W)
        pin = int(not inverse and rng.random() < 0.25)
        return (RESERVE, inverse, key, value, pin)

    async def run_random(self, cycles, lk_rate=0.5, port_rate=0.4, table_rate=0.5, resets=(), corrupt_rate=0.0):
        dut = self.dut
        rng = self.rng
        fwd_req = None
        inv_req = None
        tbl_req = None
        step = 0
        while step < cycles or fwd_req is not None or inv_req is not None or tbl_req is not None:
            draining = step >= cycles
            step += 1
            if step in resets:
                fwd_req = inv_req = tbl_req = None
                await self.reset(rng.randrange(1, 5))
                # an access in the first cycle after the sweep
                page = self.page()
                cpn = self.frame()
                dut.lk_valid.value = 1
                dut.lk_page.value = page
                dut.lk_cpn.value = cpn
                dut.lk_fwd.value = 1
                await RisingEdge(dut.clk)
                self.lookups.append((self.cycle + 2, self.model.lookup(page, cpn, True)))
                await FallingEdge(dut.clk)
                self.cycle += 1
                self.check_outputs()

            if draining:
                lk_rate = port_rate = table_rate = corrupt_rate = 0.0

            if corrupt_rate and rng.random() < corrupt_rate:
                self.corrupt(rng.random() < 0.5)

            # pipeline lookup
            lk = None
            if rng.random() < lk_rate and not int(dut.lk_hold.value):
                use_fwd = rng.random() < 0.5
                page = self.page(self.busy) if use_fwd else None
                cpn = self.frame(self.busy)
                if use_fwd and page is None:
                    cpn = None
                if cpn is not None:
                    if not use_fwd:
                        occupant, none = self.model.inverse(cpn)
                        page = occupant if occupant is not None and rng.random() < 0.6 \
                            else rng.getrandbits(PAGE_W)
                    lk = (page, cpn, use_fwd)
            dut.lk_valid.value = int(lk is not None)
            if lk is not None:
                dut.lk_page.value = lk[0]
                dut.lk_cpn.value = lk[1]
                dut.lk_fwd.value = int(lk[2])

            # fwd and inv ports hold their request until taken
            if fwd_req is None and rng.random() < port_rate:
                fwd_req = self.page(self.busy)
            if inv_req is None and rng.random() < port_rate:
                inv_req = self.frame(self.busy)
            dut.fwd_valid.value = int(fwd_req is not None)
            if fwd_req is not None:
                dut.fwd_page.value = fwd_req
            dut.inv_valid.value = int(inv_req is not None)
            if inv_req is not None:
                dut.inv_cpn.value = inv_req

            # table changes
            # A change is only started when no waiting port request uses its set,
            # and from then on nothing else is sent to that set until it is answered.
            if tbl_req is None and self.tbl_expect is None and rng.random() < table_rate:
                candidate = self.random_table_op()
                busy = (candidate[1], self.model.index(candidate[2]))
                waiting = []
                if fwd_req is not None:
                    waiting.append((False, self.model.index(fwd_req)))
                if inv_req is not None:
                    waiting.append((True, self.model.index(inv_req)))
                if busy not in waiting:
                    tbl_req = candidate
                    self.busy = busy
            dut.tbl_valid.value = int(tbl_req is not None)
            if tbl_req is not None:
                op, inverse, key, value, pin = tbl_req
                dut.tbl_op.value = op
                dut.tbl_inverse.value = int(inverse)
                dut.tbl_key.value = key
                dut.tbl_value.value = value
                dut.tbl_pin.value = pin

            await Timer(1, unit="ns")
            fwd_taken = fwd_req is not None and int(dut.fwd_ready.value)
            inv_taken = inv_req is not None and int(dut.inv_ready.value)
            tbl_taken = tbl_req is not None and int(dut.tbl_ready.value)
            if int(dut.lk_hold.value):
                assert not int(dut.fwd_ready.value) and not int(dut.inv_ready.value), \
                    "a port is ready while a waiting table change holds the lookups"
            if lk is not None:
                assert not int(dut.fwd_ready.value) or not lk[2], "fwd port ready while the lookup uses the table"
                assert not int(dut.inv_ready.value), "inv port ready while the lookup uses the table"

            await RisingEdge(dut.clk)
            if lk is not None:
                self.lookups.append((self.cycle + 2, self.model.lookup(*lk)))
            if fwd_taken:
                answer = (fwd_req, self.model.error(False, fwd_req), self.model.forward(fwd_req)[0])
                self.fwd_expect.append((answer, self.cycle + 2))
                fwd_req = None
            if inv_taken:
                answer = (inv_req, self.model.error(True, inv_req)) + self.model.inverse(inv_req)
                self.inv_expect.append((answer, self.cycle + 2))
                inv_req = None
            if tbl_taken:
                self.tbl_expect = tbl_req
                self.tbl_expect_cycle = self.cycle
                tbl_req = None
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, "watchdog"
            self.check_outputs()

        self.idle()
        for _ in range(50):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.check_outputs()
        assert not self.lookups and not self.fwd_expect and not self.inv_expect
        assert self.tbl_expect is None

    async def table_op(self, op, inverse, key, value=0, pin=0):
        """Issue one table change with no other traffic and return the DUT's answer."""
        dut = self.dut
        dut.tbl_valid.value = 1
        dut.tbl_op.value = op
        dut.tbl_inverse.value = int(inverse)
        dut.tbl_key.value = key
        dut.tbl_value.value = value
        dut.tbl_pin.value = pin
        while True:
            await Timer(1, unit="ns")
            taken = int(dut.tbl_ready.value)
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1
            if taken:
                break
        dut.tbl_valid.value = 0
        self.tbl_expect = (op, inverse, key, value, pin)
        self.tbl_expect_cycle = self.cycle
        for _ in range(40):
            answer = (int(dut.tbl_rsp_ok.value), int(dut.tbl_rsp_victim_key.value),
                      int(dut.tbl_rsp_victim_value.value))
            valid = int(dut.tbl_rsp_valid.value)
            self.check_outputs()
            if valid:
                return answer
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            self.cycle += 1
        raise AssertionError("no table answer")

    async def lookup(self, page, cpn, use_fwd=True):
        dut = self.dut
        dut.lk_valid.value = 1
        dut.lk_page.value = page
        dut.lk_cpn.value = cpn
        dut.lk_fwd.value = int(use_fwd)
        await RisingEdge(dut.clk)
        self.lookups.append((self.cycle + 2, self.model.lookup(page, cpn, use_fwd)))
        await FallingEdge(dut.clk)
        dut.lk_valid.value = 0
        self.cycle += 1
        self.check_outputs()
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.cycle += 1
        response = dict(error=int(dut.lk_rsp_error.value), stale=int(dut.lk_rsp_stale.value),
                        occupant=int(dut.lk_rsp_occupant.value), fwd_cpn=int(dut.lk_rsp_fwd_cpn.value),
                        none=int(dut.lk_rsp_no_occupant.value))
        self.check_outputs()
        return response

    async def insert(self, inverse, key, value, pin=0):
        ok, _, _ = await self.table_op(RESERVE, inverse, key, value, pin)
        assert ok, f"reserve {key:#x}"
        ok, _, _ = await self.table_op(COMMIT, inverse, key)
        assert ok, f"commit {key:#x}"


def parameters_text(bench):
    return f"NUM_BANKS {bench.num_banks} REMAP_ENTRIES {bench.entries} BANK_ID {bench.bank_id}"


@cocotb.test()
async def random_traffic(dut):
    """Every kind of lookup against random table changes, with resets in mid-traffic."""
    bench = Bench(dut, 21)
    await bench.start()
    await bench.run_random(8000, resets=(3000, 5000))
    s = bench.stats
    dut._log.info("%s: %s", parameters_text(bench), s)
    for inverse in (False, True):
        dut._log.info("fill %s", [sum(x is not None for x in bench.model.tables[inverse][i]) for i in bench.hot_sets])
    assert s["lookups"] > 1500 and s["errors"] == 0
    assert s["ok"] > 50 and s["refused"] > 5 and s["victims"] > 0 and s["stale"] > 100
    assert s["pin_queries"] > 0, "no refusal asked the counter table for pins"
    assert s["empty"] > 0, "no lookup met an empty non-phantom frame"


@cocotb.test()
async def parity_quarantine(dut):
    """Parity flips quarantine their set; every later access to it carries the error flag."""
    bench = Bench(dut, 22)
    await bench.start()
    model = bench.model
    index = bench.hot_sets[0]
    page = model.key_of(bench.fwd_tags[index][0], index)
    frame = model.key_of(bench.inv_tags[index][0] & ~(1 << (bench.inv_tag_w - 1)), index)
    await bench.insert(False, page, frame | (1 << PAGE_W))
    await bench.insert(True, frame, page ^ 0x5)
    response = await bench.lookup(page, frame)
    assert response["error"] == 0 and response["stale"] == 1

    # forward set
    word = dut.u_fwd_ram.mem[index]
    flip = 1 << bench.rng.randrange(len(word))
    word.value = int(word.value) ^ flip
    model.corrupt.add((False, index))
    events = len(bench.err_events)
    response = await bench.lookup(page, frame)
    assert response["error"] == 1
    for _ in range(4):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.cycle += 1
        bench.check_outputs()
    assert bench.err_events[events:] == [page], f"events {bench.err_events}"

    # the same set stays quarantined, and no second event is raised
    response = await bench.lookup(page, frame)
    assert response["error"] == 1
    response = await bench.lookup(page ^ (1 << (model.bank_w + model.set_w)), frame, use_fwd=True)
    assert response["error"] == 1
    response = await bench.lookup(page, frame, use_fwd=False)
    assert response["error"] == 0
    ok, _, _ = await bench.table_op(RESERVE, False, page, frame)
    assert ok == 0
    for _ in range(4):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.cycle += 1
        bench.check_outputs()
    assert len(bench.err_events) == events + 1

    # the quarantine outlives the bad bit
    word.value = int(word.value) ^ flip
    response = await bench.lookup(page, frame)
    assert response["error"] == 1

    # inverse set
    word = dut.u_inv_ram.mem[index]
    word.value = int(word.value) ^ (1 << bench.rng.randrange(len(word)))
    model.corrupt.add((True, index))
    response = await bench.lookup(page, frame, use_fwd=False)
    assert response["error"] == 1 and response["stale"] == 1

    # a clk reset clears the quarantine and the sweep clears the tables
    await bench.reset()
    response = await bench.lookup(page, frame)
    assert response["error"] == 0 and response["fwd_cpn"] == page
    await bench.run_random(1500, corrupt_rate=0.01)
    assert bench.stats["errors"] > 10
    assert bench.err_events


@cocotb.test()
async def pin_and_full_set(dut):
    """A full set refuses a new entry and names the lowest unpinned, unreserved way."""
    bench = Bench(dut, 23)
    await bench.start()
    model = bench.model
    index = bench.hot_sets[0]
    tags = bench.rng.sample(range(1 << 12), WAYS + 2)
    pages = [model.key_of(t, index) for t in tags]
    for way, page in enumerate(pages[:WAYS]):
        await bench.insert(False, page, page | (1 << PAGE_W) | (way << 8), pin=int(way < 3))

    # full set: the victim is way 3, the lowest unpinned
    ok, victim_key, victim_value = await bench.table_op(RESERVE, False, pages[WAYS], 7)
    assert ok == 0 and victim_key == pages[3] and victim_value == pages[3] | (1 << PAGE_W) | (3 << 8)

    # a reservation on way 3 moves the victim to way 4
    ok, _, _ = await bench.table_op(RESERVE, False, pages[3], pages[3])
    assert ok == 1
    ok, victim_key, _ = await bench.table_op(RESERVE, False, pages[WAYS], 7)
    assert ok == 0 and victim_key == pages[4]

    # a pinned mapping is neither replaced nor removed without the pin
    ok, _, _ = await bench.table_op(RESERVE, False, pages[0], pages[0])
    assert ok == 0
    ok, _, _ = await bench.table_op(RESERVE, False, pages[1], 9, pin=1)
    assert ok == 1
    ok, _, _ = await bench.table_op(RELEASE, False, pages[1])
    assert ok == 1

    # committing the removal frees way 3, which the new entry then takes
    ok, _, _ = await bench.table_op(COMMIT, False, pages[3])
    assert ok == 1
    frame = model.key_of(1, index)
    response = await bench.lookup(pages[3], frame)
    assert response["fwd_cpn"] == pages[3]
    await bench.insert(False, pages[WAYS], 11, pin=1)
    response = await bench.lookup(pages[WAYS], frame)
    assert response["fwd_cpn"] == 11

    # every way pinned: refused with no victim, shown by the key itself
    for page in pages[4:WAYS]:
        await bench.insert(False, page, page ^ (1 << PAGE_W), pin=1)
    assert not model.reservations
    ok, victim_key, _ = await bench.table_op(RESERVE, False, pages[WAYS + 1], 5)
    assert ok == 0 and victim_key == pages[WAYS + 1]
    assert bench.stats["refused"] >= 4


@cocotb.test()
async def empty_frame(dut):
    """A non-phantom frame left without an occupant keeps an entry naming its own page: every
    lookup reports it empty and stale, the entry takes a way, and it can be named as a victim."""
    bench = Bench(dut, 24)
    await bench.start()
    model = bench.model
    index = bench.hot_sets[0]
    tags = bench.rng.sample(range(1, 1 << 12), WAYS + 2)
    frames = [model.key_of(t, index) for t in tags]
    # in another set, so that the frame's entry takes way 0 of its own
    phantom = model.key_of(tags[0] | (1 << (bench.inv_tag_w - 1)), bench.hot_sets[1])
    frame = frames[0]
    own_page = frame

    # The frame's page leaves for an empty phantom frame: no occupant
    await bench.insert(True, phantom, own_page)
    await bench.insert(True, frame, NO_OCCUPANT)
    response = await bench.lookup(own_page, frame, use_fwd=False)
    assert response["none"] == 1 and response["stale"] == 1 and response["error"] == 0, response
    response = await bench.lookup(own_page, phantom, use_fwd=False)
    assert response["none"] == 0 and response["stale"] == 0, response
    ok, _, value = await bench.table_op(LOOKUP, True, frame)
    assert ok == 1 and value == NO_OCCUPANT, f"lookup of the empty frame gave {value:#x}"
    ok, _, value = await bench.table_op(LOOKUP, True, phantom)
    assert ok == 1 and value == own_page
    dut.inv_valid.value = 1
    dut.inv_cpn.value = frame
    await RisingEdge(dut.clk)
    bench.inv_expect.append(((frame, False, None, 1), bench.cycle + 2))
    await FallingEdge(dut.clk)
    dut.inv_valid.value = 0
    bench.cycle += 1
    bench.check_outputs()
    for _ in range(3):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.cycle += 1
        bench.check_outputs()
    assert not bench.inv_expect

    # A phantom frame that loses its page has no entry left
    await bench.insert(True, phantom, NO_OCCUPANT)
    assert model.find(True, phantom)[1] is None
    ok, _, value = await bench.table_op(LOOKUP, True, phantom)
    assert ok == 1 and value == NO_OCCUPANT

    # The empty entry holds a way: seven more entries fill the set, and an
    # eighth insertion is refused with the empty entry (way 0) as its victim
    for other in frames[1:WAYS]:
        await bench.insert(True, other, other ^ 0x40)
    ok, victim_key, victim_value = await bench.table_op(RESERVE, True, frames[WAYS], 0x1234)
    assert ok == 0 and victim_key == frame and victim_value == NO_OCCUPANT, \
        f"victim {victim_key:#x} {victim_value:#x}"

    # Emptying a frame of a full set needs a way too
    ok, victim_key, _ = await bench.table_op(RESERVE, True, frames[WAYS + 1], NO_OCCUPANT)
    assert ok == 0 and victim_key == frame

    # The page coming home removes the entry and frees the way
    await bench.insert(True, frame, own_page)
    assert model.find(True, frame)[1] is None
    response = await bench.lookup(own_page, frame, use_fwd=False)
    assert response["none"] == 0 and response["stale"] == 0, response
    await bench.insert(True, frames[WAYS], NO_OCCUPANT)
    response = await bench.lookup(frames[WAYS], frames[WAYS], use_fwd=False)
    assert response["none"] == 1 and response["stale"] == 1, response

    # Another page arriving in an empty frame replaces its entry in place
    await bench.insert(True, frames[WAYS], 0x777)
    response = await bench.lookup(0x777, frames[WAYS], use_fwd=False)
    assert response["none"] == 0 and response["stale"] == 0, response
    await bench.run_random(1500)


@cocotb.test()
async def homing_victims_skip_pinned_pages(dut):
    """An inverse victim whose own page is pinned elsewhere is not named, an empty entry
    included, because its homing swap would be refused. A forward row with a parity error
    shows no pins, and every frame may be named again."""
    bench = Bench(dut, 25)
    await bench.start()
    model = bench.model
    index = bench.hot_sets[0]
    tags = bench.rng.sample(range(1, 1 << 12), WAYS + 1)
    frames = [model.key_of(t, index) for t in tags]

    # Pages of frames 0 and 1 pinned in other banks, frame 1 left empty
    await bench.insert(False, frames[0], frames[0] ^ 1, pin=1)
    await bench.insert(False, frames[1], frames[1] ^ 1, pin=1)
    await bench.insert(True, frames[0], frames[0] ^ 0x40)
    await bench.insert(True, frames[1], NO_OCCUPANT)
    for frame in frames[2:WAYS]:
        await bench.insert(True, frame, frame ^ 0x40)

    ok, victim_key, victim_value = await bench.table_op(RESERVE, True, frames[WAYS], 0x1234)
    assert ok == 0 and victim_key == frames[2] and victim_value == frames[2] ^ 0x40, \
        f"victim {victim_key:#x} {victim_value:#x}"

    # Unpinning the empty frame's page makes it the victim again
    await bench.insert(False, frames[1], frames[1] ^ 1, pin=0)
    ok, victim_key, victim_value = await bench.table_op(RESERVE, True, frames[WAYS], 0x1234)
    assert ok == 0 and victim_key == frames[1] and victim_value == NO_OCCUPANT, \
        f"victim {victim_key:#x} {victim_value:#x}"

    # A phantom frame has no own page, so its pin state plays no part
    assert not model.own_page_pinned(frames[0] >> (model.bank_w + model.set_w) | 1 << (bench.inv_tag_w - 1), index)

    # A bad forward row hides the pin of frame 0's page
    word = dut.u_fwd_ram.mem[index]
    word.value = int(word.value) ^ (1 << bench.rng.randrange(len(word)))
    model.corrupt.add((False, index))
    ok, victim_key, _ = await bench.table_op(RESERVE, True, frames[WAYS], 0x1234)
    assert ok == 0 and victim_key == frames[0], f"victim {victim_key:#x}"


@cocotb.test()
async def swaps_keep_tables_symmetric(dut):
    """Swaps of this bank's frames between pages homed here, each reserved, then committed or
    released, with both ports read between swaps. The checker's symmetry assertions run."""
    bench = Bench(dut, 26)
    await bench.start()
    dut.u_remap_checker.swaps_only.value = 1
    model = bench.model
    rng = bench.rng
    top = 1 << (bench.inv_tag_w - 1)
    tags = rng.sample(range(1, 1 << 12), 10)
    pages = [model.key_of(t, s) for s in bench.hot_sets for t in tags]
    frames = pages + [model.key_of(t | top, s) for s in bench.hot_sets for t in tags[:3]]
    where = {page: page for page in pages}

    def occupant(frame):
        for page, at in where.items():
            if at == frame:
                return page
        return None

    async def read_pair(page, frame):
        dut.fwd_valid.value = 1
        dut.fwd_page.value = page
        dut.inv_valid.value = 1
        dut.inv_cpn.value = frame
        await RisingEdge(dut.clk)
        bench.fwd_expect.append(((page, False, model.forward(page)[0]), bench.cycle + 2))
        occupant_now, none = model.inverse(frame)
        bench.inv_expect.append(((frame, False, occupant_now, none), bench.cycle + 2))
        await FallingEdge(dut.clk)
        dut.fwd_valid.value = 0
        dut.inv_valid.value = 0
        bench.cycle += 1
        bench.check_outputs()
        for _ in range(2):
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            bench.cycle += 1
            bench.check_outputs()
        assert (where[page] == frame) == (occupant(frame) == page)
        assert model.forward(page)[0] == where[page]
        assert model.inverse(frame) == ((occupant(frame), 0) if occupant(frame) is not None
                                        else (None, 1))

    counts = dict(swaps=0, homing=0, released=0, empty=0)
    for _ in range(300):
        frame_a, frame_b = rng.sample(frames, 2)
        page_x, page_y = occupant(frame_a), occupant(frame_b)
        if page_x is None and page_y is None:
            continue
        changes = [(True, frame_a, NO_OCCUPANT if page_y is None else page_y),
                   (True, frame_b, NO_OCCUPANT if page_x is None else page_x)]
        if page_x is not None:
            changes.append((False, page_x, frame_b))
        if page_y is not None:
            changes.append((False, page_y, frame_a))
        rng.shuffle(changes)
        held = []
        for inverse, key, value in changes:
            ok, _, _ = await bench.table_op(RESERVE, inverse, key, value)
            if not ok:
                break
            held.append((inverse, key))
        if len(held) < len(changes) or rng.random() < 0.1:
            for inverse, key in held:
                ok, _, _ = await bench.table_op(RELEASE, inverse, key)
                assert ok
            counts["released"] += 1
        else:
            rng.shuffle(held)
            for inverse, key in held:
                ok, _, _ = await bench.table_op(COMMIT, inverse, key)
                assert ok, f"commit {key:#x}"
            if page_x is not None:
                where[page_x] = frame_b
            if page_y is not None:
                where[page_y] = frame_a
            counts["swaps"] += 1
            counts["homing"] += frame_b == page_x or frame_a == page_y
            counts["empty"] += (page_y is None and not frame_a >> PAGE_W
                                or page_x is None and not frame_b >> PAGE_W)
        for _ in range(3):
            page = rng.choice(pages)
            frame = where[page] if rng.random() < 0.5 else rng.choice(frames)
            await read_pair(page, frame)
    dut._log.info("%s: %s", parameters_text(bench), counts)
    assert counts["swaps"] > 50 and counts["homing"] > 5 and counts["released"] > 5
    assert counts["empty"] > 0


@cocotb.test()
async def phantom_frames_never_victims(dut):
    """An inverse entry of a phantom frame has no own page to bring home, so a full set names
    the first entry of a non-phantom frame, and a set of phantom frames names none."""
    bench = Bench(dut, 26)
    await bench.start()
    model = bench.model
    index = bench.hot_sets[1]
    tags = bench.rng.sample(range(1, 1 << 12), 2 * WAYS + 1)
    phantom = 1 << (bench.inv_tag_w - 1)
    frames = [model.key_of(t | (phantom if way < 3 else 0), index) for way, t in enumerate(tags[:WAYS])]
    for frame in frames:
        await bench.insert(True, frame, (frame ^ 0x40) & ((1 << PAGE_W) - 1))
    newcomer = model.key_of(tags[WAYS], index)
    ok, victim_key, victim_value = await bench.table_op(RESERVE, True, newcomer, 0x1234)
    assert ok == 0 and victim_key == frames[3] and victim_value == (frames[3] ^ 0x40), \
        f"victim {victim_key:#x} {victim_value:#x}, expected frame {frames[3]:#x}"

    # Only phantom frames left in the set
    for frame in frames[3:]:
        ok, _, _ = await bench.table_op(RESERVE, True, frame, frame & ((1 << PAGE_W) - 1))
        assert ok, f"removal of {frame:#x} refused"
        ok, _, _ = await bench.table_op(COMMIT, True, frame)
        assert ok, f"commit of the removal of {frame:#x}"
    for tag in tags[WAYS + 1:2 * WAYS - 2]:
        frame = model.key_of(tag | phantom, index)
        await bench.insert(True, frame, frame & 0xFFFF)
    ok, victim_key, _ = await bench.table_op(RESERVE, True, newcomer, 0x1234)
    assert ok == 0 and victim_key == newcomer, f"a set of phantom frames named victim {victim_key:#x}"


@cocotb.test()
async def table_change_under_lookups(dut):
    """Lookups in every cycle and busy ports: every table change still gets the RAMs within the
    bound, by holding the lookups for a cycle."""
    bench = Bench(dut, 27)
    await bench.start()
    await bench.run_random(3000, lk_rate=1.0, port_rate=0.9, table_rate=0.8)
    s = bench.stats
    dut._log.info("%s: %s", parameters_text(bench), s)
    assert s["holds"] > 20 and s["ok"] > 20, s


@cocotb.test()
async def homing_victims_skip_remote_pins(dut):
    """A victim whose homing swap would move a page pinned at another bank is not named: the
    occupant of inverse victim F to X, or of frame Q for forward victim Q to P, as this bank's
    counter table shows it. Only a reservation that must name a victim asks the counter table."""
    bench = Bench(dut, 28)
    await bench.start()
    model = bench.model
    index = bench.hot_sets[0]
    tags = bench.rng.sample(range(1, 1 << 12), 2 * WAYS + 2)

    # Inverse set: the occupants of frames 0 and 1 are pinned at their homes
    frames = [model.key_of(t, index) for t in tags[:WAYS + 1]]
    queries = bench.stats["pin_queries"]
    for frame in frames[:WAYS]:
        await bench.insert(True, frame, frame ^ 0x40)
    assert bench.stats["pin_queries"] == queries, "a reservation with a free way asked for pins"
    model.pinned_frames |= {frames[0], frames[1]}
    ok, victim_key, victim_value = await bench.table_op(RESERVE, True, frames[WAYS], 0x1234)
    assert ok == 0 and victim_key == frames[2] and victim_value == frames[2] ^ 0x40, \
        f"inverse victim {victim_key:#x} {victim_value:#x}, expected frame {frames[2]:#x}"
    assert bench.stats["pin_queries"] == queries + 1, "the refusal did not ask for pins"

    # Forward set: frame Q of page 0 holds a pinned page
    pages = [model.key_of(t, index) for t in tags[WAYS + 1:]]
    for page in pages[:WAYS]:
        await bench.insert(False, page, page ^ 0x40)
    model.pinned_frames.add(pages[0])
    ok, victim_key, victim_value = await bench.table_op(RESERVE, False, pages[WAYS], 0x1234)
    assert ok == 0 and victim_key == pages[1] and victim_value == pages[1] ^ 0x40, \
        f"forward victim {victim_key:#x} {victim_value:#x}, expected page {pages[1]:#x}"

    # Every frame pinned: the refusal names no victim
    model.pinned_frames |= set(pages[:WAYS])
    ok, victim_key, _ = await bench.table_op(RESERVE, False, pages[WAYS], 0x1234)
    assert ok == 0 and victim_key == pages[WAYS], f"a set of pinned frames named victim {victim_key:#x}"
