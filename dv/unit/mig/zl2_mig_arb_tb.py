"""cocotb testbench for zl2_mig_arb against a model of the permit rules."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

MAX_SWAPS = 4
RATE_MAX = 0xFFFF


def cluster_stop(cluster, clusters):
    """Ring order M0, first half of the clusters, M1, the rest."""
    return cluster + 1 if cluster < clusters // 2 else cluster + 2


def path(source, target, stops):
    """Directed links of the shorter way from source to target, clockwise on a tie."""
    links = set()
    cw = (target - source) % stops
    if cw == 0:
        return links
    if cw <= stops - cw:
        for hop in range(cw):
            links.add(("cw", (source + hop) % stops))
    else:
        for hop in range(stops - cw):
            links.add(("ccw", (source - hop) % stops))
    return links


class PermitModel:
    """Permits held, rate cap and link use, decided one request per clock edge."""

    def __init__(self, num_banks):
        self.num_banks = num_banks
        self.clusters = num_banks // 2
        self.stops = self.clusters + 2
        self.active = {}
        self.since = RATE_MAX

    def links(self, first, second):
        a = cluster_stop(first // 2, self.clusters)
        b = cluster_stop(second // 2, self.clusters)
        return path(a, b, self.stops) | path(b, a, self.stops)

    def busy(self):
        banks = set()
        for initiator, (partner, _) in self.active.items():
            banks.update((initiator, partner))
        return banks

    def decide(self, bank, partner, forced, enable, cap, claims=()):
        busy = self.busy()
        used = set()
        for _, links in self.active.values():
            used |= links
        if bank in busy or partner in busy or len(self.active) >= MAX_SWAPS:
            return False
        # A bank claimed by a waiting pin goes to no other bank's swap, and a slot is kept for it
        others = set(claims) - {bank}
        if partner in others or (others and len(self.active) >= MAX_SWAPS - 1):
            return False
        if self.links(bank, partner) & used:
            return False
        if not forced and not (enable and self.since >= cap):
            return False
        return True

    def edge(self, decision, releases):
        """Apply one clock edge: the decision (bank, partner, granted) and the releases."""
        for bank in releases:
            self.active.pop(bank, None)
        granted = decision is not None and decision[2]
        if granted:
            bank, partner, _ = decision
            self.active[bank] = (partner, self.links(bank, partner))
            self.since = 1
        else:
            self.since = min(self.since + 1, RATE_MAX)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_banks = int(dut.NUM_BANKS.value)
        self.bank_w = max(1, (self.num_banks - 1).bit_length())
        self.load_w = len(dut.s_load) // self.num_banks
        self.model = PermitModel(self.num_banks)
        self.req = {}
        self.held = {}
        self.claims = set()
        self.release_now = set()
        self.enable = 0
        self.cap = 256
        self.loads = 0
        self.prev_inputs = None
        self.cycle = 0
        self.answers = []
        self.grants = 0
        self.refusals = 0
        self.max_wait = 0

    def drive(self):
        dut = self.dut
        valid = forced = partner = 0
        for bank, (p, f, _) in self.req.items():
            valid |= 1 << bank
            forced |= f << bank
            partner |= p << (bank * self.bank_w)
        release = 0
        for bank in self.release_now:
            release |= 1 << bank
        dut.s_req_valid.value = valid
        dut.s_req_forced.value = forced
        dut.s_req_partner.value = partner
        dut.s_release.value = release
        claim = 0
        for bank in self.claims:
            claim |= 1 << bank
        dut.s_claim.value = claim
        dut.cfg_ctrl.value = 0xE | self.enable
        dut.cfg_rate_cap.value = self.cap
        dut.s_load.value = self.loads
        self.prev_inputs = (dict(self.req), set(self.release_now), self.enable, self.cap, self.loads,
                            set(self.claims))

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        self.drive()
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.drive()

    async def step(self):
        """One clock: check the answers of the edge against the model, then drive the next inputs."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.cycle += 1
        reqs, releases, enable, cap, loads, claims = self.prev_inputs
        assert int(dut.m_load.value) == loads, f"cycle {self.cycle}: load broadcast differs"
        running = int(dut.running.value)
        assert running == int(bool(self.model.active)), \
            f"cycle {self.cycle}: running {running}, model holds {sorted(self.model.active)}"
        valid = int(dut.m_rsp_valid.value)
        ok = int(dut.m_rsp_ok.value)
        assert ok & ~valid == 0, f"cycle {self.cycle}: ok without valid {ok:x} {valid:x}"
        assert valid & (valid - 1) == 0, f"cycle {self.cycle}: two answers in one cycle {valid:x}"
        decision = None
        if valid:
            bank = valid.bit_length() - 1
            assert bank in reqs, f"cycle {self.cycle}: answer to bank {bank}, which did not ask"
            partner, forced, since = reqs[bank]
            expect = self.model.decide(bank, partner, forced, enable, cap, claims)
            got = bool(ok)
            assert got == expect, (f"cycle {self.cycle}: bank {bank} partner {partner} forced {forced} "
                                   f"enable {enable} cap {cap} since {self.model.since} claims {claims} "
                                   f"active {self.model.active}: got {got}, model {expect}")
            decision = (bank, partner, got)
            self.answers.append((self.cycle, bank, partner, forced, got))
            self.max_wait = max(self.max_wait, self.cycle - since)
            del self.req[bank]
            if got:
                self.grants += 1
                self.held[bank] = self.rng.randint(5, 120)
            else:
                self.refusals += 1
        self.model.edge(decision, releases)
        for bank, since in ((b, r[2]) for b, r in self.req.items()):
            assert self.cycle - since <= self.num_banks + 2, f"cycle {self.cycle}: bank {bank} unanswered"
        self.release_now = set()

    def request(self, bank, partner, forced):
        assert bank not in self.req and bank not in self.held
        self.req[bank] = (partner, forced, self.cycle)

    def release(self, bank):
        del self.held[bank]
        self.release_now.add(bank)

    async def cycles(self, count, rate=0.0, forced_rate=0.2, cfg_rate=0.0, claim_rate=0.0):
        for _ in range(count):
            # At most one claim at a time, as the register block runs one pin command at a time
            if claim_rate and self.rng.random() < claim_rate:
                self.claims = set() if self.claims else {self.rng.randrange(self.num_banks)}
            if rate:
                for bank in range(self.num_banks):
                    if bank in self.req or bank in self.held or self.rng.random() > rate:
                        continue
                    partner = self.rng.randrange(self.num_banks)
                    self.request(bank, partner, int(self.rng.random() < forced_rate))
            for bank in list(self.held):
                self.held[bank] -= 1
                if self.held[bank] <= 0:
                    self.release(bank)
            if cfg_rate and self.rng.random() < cfg_rate:
                self.enable = self.rng.randint(0, 1)
                self.cap = self.rng.choice([0, 1, 5, 40, 256])
            if self.rng.random() < 0.05:
                self.loads = self.rng.getrandbits(self.load_w * self.num_banks)
            self.drive()
            await self.step()

    async def drain(self):
        while self.req:
            self.drive()
            await self.step()
        for bank in list(self.held):
            self.release(bank)
        self.drive()
        await self.step()
        self.drive()
        await self.step()


@cocotb.test()
async def random_permits(dut):
    """Random requests, forced and not, releases, and enable and rate cap changes under running swaps."""
    bench = Bench(dut, 11)
    await bench.start()
    bench.enable = 1
    bench.cap = 20
    await bench.cycles(3000, rate=0.05, cfg_rate=0.01, claim_rate=0.01)
    bench.claims = set()
    await bench.drain()
    assert bench.grants > 50 and bench.refusals > 50, (bench.grants, bench.refusals)
    dut._log.info("grants %d refusals %d longest wait %d", bench.grants, bench.refusals, bench.max_wait)


@cocotb.test()
async def shared_links(dut):
    """Swaps C0-C2 and C1-C3 share ring links; disjoint pairs run four at once."""
    bench = Bench(dut, 12)
    await bench.start()
    bench.enable = 1
    bench.cap = 0
    n = bench.num_banks
    if n < 8:
        pairs = [(0, 2), (1, 3)]
    else:
        pairs = [(0, 4), (1, 5), (2, 6), (3, 7)]
    for bank, partner in pairs:
        bench.request(bank, partner, 0)
    while bench.req:
        bench.drive()
        await bench.step()
    granted = [a for a in bench.answers if a[4]]
    assert len(granted) == 1, f"pairs over one path: {bench.answers}"
    for bank in list(bench.held):
        bench.release(bank)
    bench.drive()
    await bench.step()
    bench.answers.clear()
    # Neighbouring clusters with the tie rule: every pair below uses its own links
    if n == 16:
        disjoint = [(0, 2), (4, 6), (8, 10), (12, 14), (1, 3)]
        for bank, partner in disjoint:
            bench.request(bank, partner, 0)
        while bench.req:
            bench.drive()
            await bench.step()
        got = {(a[1], a[2]): a[4] for a in bench.answers}
        assert all(got[p] for p in disjoint[:4]), f"disjoint pairs refused: {bench.answers}"
        assert not got[disjoint[4]], "a fifth swap ran"
    await bench.drain()


@cocotb.test()
async def rate_cap_and_enable(dut):
    """The rate cap and the enable hold back unforced starts only, and a change leaves running swaps alone."""
    bench = Bench(dut, 13)
    await bench.start()
    bench.enable = 1
    bench.cap = 60
    last = bench.num_banks - 1
    bench.request(0, 0, 0)
    await bench.cycles(3)
    assert bench.answers[-1][4], "first start refused"
    bench.held[0] = 10 ** 6
    bench.request(last, last, 0)
    await bench.cycles(3)
    assert not bench.answers[-1][4], "start inside the rate cap granted"
    bench.request(last, last, 1)
    await bench.cycles(3)
    assert bench.answers[-1][4], "forced start held back by the rate cap"
    bench.held[last] = 10 ** 6
    bench.enable = 0
    await bench.cycles(80)
    assert int(dut.running.value) == 1, "disable stopped a running swap"
    bench.release(last)
    await bench.cycles(2)
    bench.request(last, last, 0)
    await bench.cycles(3)
    assert not bench.answers[-1][4], "unforced start granted while disabled"
    bench.request(last, last, 1)
    await bench.cycles(3)
    assert bench.answers[-1][4], "forced start held back by the enable"
    bench.release(last)
    bench.enable = 1
    bench.cap = 0
    await bench.cycles(2)
    bench.request(last, last, 0)
    await bench.cycles(3)
    assert bench.answers[-1][4], "cap of zero held back a start"
    await bench.drain()


@cocotb.test()
async def claimed_bank(dut):
    """A bank claimed by a waiting unpin keeps asking for a one-bank permit while every other bank keeps
    asking for swaps with it: after the swap that held it ends, no other swap takes it, and its own
    permit follows within one round of the picker. A slot is kept for it when the chip is full."""
    bench = Bench(dut, 14)
    await bench.start()
    bench.enable = 1
    bench.cap = 0
    n = bench.num_banks
    target = 1
    rounds = []
    for round_index in range(6):
        # A swap of another bank with the target is running when the claim begins
        holder = (target + 1 + round_index) % n
        holder = holder if holder != target else (holder + 1) % n
        bench.request(holder, target, 0)
        while holder not in bench.held:
            bench.drive()
            await bench.step()
        bench.held[holder] = 10 ** 6
        bench.claims = {target}
        claimed = bench.cycle
        granted_at = None
        end = claimed + 40 + 20 * round_index
        while granted_at is None:
            if bench.cycle == end:
                bench.release(holder)
            for bank in range(n):
                if bank == target:
                    if bank not in bench.req and bank not in bench.held:
                        bench.request(bank, bank, 1)
                elif bank not in bench.req and bank not in bench.held:
                    bench.request(bank, target, int(bench.rng.random() < 0.5))
            bench.drive()
            await bench.step()
            for cycle, bank, partner, _, got in bench.answers:
                if got and cycle > claimed and target in (bank, partner):
                    assert bank == target, f"cycle {cycle}: bank {bank} granted a swap with claimed bank {target}"
                    granted_at = cycle
            bench.answers.clear()
            assert bench.cycle <= end + n + 3, f"claimed bank {target} not granted {n + 3} cycles after its holder ended"
        rounds.append(granted_at - end)
        bench.claims = set()
        await bench.drain()

    # Four swaps on the chip: the claim keeps the slot that the first release frees
    if n == 16:
        pairs = [(0, 2), (4, 6), (8, 10), (12, 14)]
        for bank, partner in pairs:
            bench.request(bank, partner, 1)
        while bench.req:
            bench.drive()
            await bench.step()
        assert len(bench.held) == 4, f"four disjoint swaps expected: {bench.answers}"
        bench.claims = {5}
        bench.request(5, 5, 1)
        bench.release(0)
        bench.drive()
        await bench.step()
        bench.request(1, 3, 1)
        bench.answers.clear()
        while 5 not in bench.held:
            if 5 not in bench.req:
                bench.request(5, 5, 1)
            if 1 not in bench.req and 1 not in bench.held:
                bench.request(1, 3, 1)
            bench.drive()
            await bench.step()
        assert 1 not in bench.held, f"bank 1 took the slot kept for claimed bank 5: {bench.answers}"
        bench.claims = set()
        await bench.drain()
    dut._log.info("claimed bank granted %s cycles after its holder ended", rounds)
