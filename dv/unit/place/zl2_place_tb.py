"""cocotb testbench for the placement units of every bank on one proximity table."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from place_model import PlaceModel

# Cycles from a trigger to its answer: a solo page needs no table, a shared
# page waits for the table's arbiter, one lookup per cycle
SOLO_LATENCY = 2
SHARED_LATENCY = 6
# A dropped trigger counts as a cancellation in the next cycle, or up to two
# cycles later when it meets the cancellation of the held trigger
DROP_LATENCY = 3


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Flight:
    def __init__(self, trigger, cycle, loads):
        self.shared, self.frame, self.cluster, self.sharers = trigger
        self.cycle = cycle
        self.loads_seen = [list(loads)]
        self.answer_at = None


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.banks = len(dut.trig_valid)
        self.clusters = self.banks // 2
        self.cpn_w = len(dut.trig_frame) // self.banks
        self.cluster_w = len(dut.trig_cluster) // self.banks
        self.bank_w = len(dut.mv_dest) // self.banks
        self.load_w = len(dut.load) // self.banks
        self.load_max = (1 << self.load_w) - 1
        self.models = [PlaceModel(self.banks, bank) for bank in range(self.banks)]
        self.loads = [0] * self.banks
        self.cycle = 0
        self.moves = []
        self.cancels = []
        self.dropped = 0
        self.drops_counted = 0
        self.drops_lost = 0
        self.latencies = []
        self.clear()

    def clear(self):
        self.flight = [None] * self.banks
        self.request = [None] * self.banks
        self.busy_until = [0] * self.banks
        self.owed = [[] for _ in range(self.banks)]
        self.prox_last = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.drive_idle()
        self.set_loads([0] * self.banks)
        await self.reset()

    def drive_idle(self):
        for name in ("trig_valid", "trig_shared", "trig_frame", "trig_cluster", "trig_sharers",
                     "mv_ready"):
            getattr(self.dut, name).value = 0

    def set_loads(self, loads):
        self.loads = list(loads)
        value = 0
        for bank, load in enumerate(loads):
            value |= load << (bank * self.load_w)
        self.dut.load.value = value

    async def reset(self, cycles=2):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.dut.rst_n.value = 1
        self.drops_lost += sum(len(owed) for owed in self.owed)
        self.clear()

    def idle(self, bank):
        return self.flight[bank] is None and self.request[bank] is None \
            and self.busy_until[bank] <= self.cycle

    def all_idle(self):
        return all(self.idle(bank) and not self.owed[bank] for bank in range(self.banks))

    def frame_of(self, rng, bank):
        return (rng.getrandbits(self.cpn_w - self.bank_w) << self.bank_w) | bank

    def check(self):
        dut = self.dut
        cancel = int(dut.cancel_valid.value)
        valid = int(dut.mv_valid.value)
        frames = int(dut.mv_frame.value)
        dests = int(dut.mv_dest.value)
        prox = int(dut.prox_req_valid.value)
        for bank in range(self.banks):
            flight = self.flight[bank]
            model = self.models[bank]
            # The table answer ends the lookup, and a cancellation follows a cycle later
            if flight is not None and flight.shared and (self.prox_last >> bank) & 1 \
                    and not (prox >> bank) & 1:
                flight.answer_at = self.cycle + 1
            if (cancel >> bank) & 1:
                if flight is not None and flight.answer_at == self.cycle \
                        and bank in model.table[flight.sharers]:
                    self.answered(bank, flight)
                    self.cancels.append(bank)
                    self.flight[bank] = None
                    self.busy_until[bank] = self.cycle + 1
                else:
                    assert self.owed[bank], f"bank {bank}: cancel without a trigger"
                    self.owed[bank].pop(0)
                    self.drops_counted += 1
            if self.owed[bank]:
                assert self.cycle - self.owed[bank][0] < DROP_LATENCY, \
                    f"bank {bank}: trigger dropped in cycle {self.owed[bank][0]} not counted"
            if (valid >> bank) & 1:
                got = (field(frames, bank, self.cpn_w), field(dests, bank, self.bank_w))
                if self.request[bank] is None:
                    assert flight is not None, f"bank {bank}: request without a trigger"
                    allowed = {model.decide(flight.shared, flight.cluster, flight.sharers, loads)
                               for loads in flight.loads_seen}
                    assert ("move", got[1]) in allowed, \
                        f"bank {bank}: move to {got[1]}, expected one of {allowed}"
                    assert got[0] == flight.frame, f"bank {bank}: frame {got[0]:#x}"
                    self.answered(bank, flight)
                    self.moves.append((bank, got))
                    self.request[bank] = got
                    self.flight[bank] = None
                else:
                    assert got == self.request[bank], f"bank {bank}: request changed while held"
            else:
                assert self.request[bank] is None, f"bank {bank}: request dropped before mv_ready"
            if flight is not None and self.flight[bank] is flight:
                limit = SOLO_LATENCY if not flight.shared else SHARED_LATENCY + self.banks - 1
                assert self.cycle - flight.cycle < limit, f"bank {bank}: no answer after {limit} cycles"
        self.prox_last = prox

    def answered(self, bank, flight):
        latency = self.cycle - flight.cycle
        if flight.shared:
            assert SHARED_LATENCY <= latency <= SHARED_LATENCY + self.banks - 1, \
                f"bank {bank}: shared answer after {latency} cycles"
        else:
            assert latency == SOLO_LATENCY, f"bank {bank}: solo answer after {latency} cycles"
        self.latencies.append((bank, flight.shared, latency))

    async def step(self, triggers=None, ready=0, loads=None):
        """triggers: {bank: (shared, frame, cluster, sharers)}; ready: mv_ready bit per bank."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.check()
        self.drive_idle()
        if loads is not None:
            self.set_loads(loads)
        for bank in range(self.banks):
            if self.request[bank] is not None and (ready >> bank) & 1:
                self.request[bank] = None
                self.busy_until[bank] = self.cycle + 1
        dut.mv_ready.value = ready
        valid = shared = frame = cluster = sharers = 0
        for bank, trigger in (triggers or {}).items():
            valid |= 1 << bank
            shared |= trigger[0] << bank
            frame |= trigger[1] << (bank * self.cpn_w)
            cluster |= trigger[2] << (bank * self.cluster_w)
            sharers |= trigger[3] << (bank * self.clusters)
            if self.idle(bank):
                self.flight[bank] = Flight(trigger, self.cycle, self.loads)
            else:
                self.dropped += 1
                self.owed[bank].append(self.cycle)
        dut.trig_valid.value = valid
        dut.trig_shared.value = shared
        dut.trig_frame.value = frame
        dut.trig_cluster.value = cluster
        dut.trig_sharers.value = sharers
        for flight in self.flight:
            if flight is not None and flight.loads_seen[-1] != self.loads:
                flight.loads_seen.append(list(self.loads))

    async def settle(self, rng=None, limit=200):
        """Run until every bank is idle, mv_ready high or random per cycle."""
        for _ in range(limit):
            await self.step(ready=rng.getrandbits(self.banks) if rng else (1 << self.banks) - 1)
            if self.all_idle():
                return
        raise AssertionError("placement did not go idle")

    async def place(self, bank, trigger):
        """Run one trigger to its answer; returns ('cancel', None) or ('move', dest)."""
        moves, cancels = len(self.moves), len(self.cancels)
        await self.step({bank: trigger})
        await self.settle()
        if len(self.cancels) > cancels:
            return "cancel", None
        assert len(self.moves) == moves + 1
        return "move", self.moves[-1][1][1]


def remote_cluster(rng, bench, bank):
    return rng.choice([c for c in range(bench.clusters) if c != bank // 2])


@cocotb.test()
async def solo_least_loaded(dut):
    """A solo page goes to the less loaded local bank of the requester, the even bank on a tie."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(1)
    for bank in rng.sample(range(tb.banks), min(4, tb.banks)):
        for cluster in range(tb.clusters):
            if cluster == bank // 2:
                continue
            for even, odd, expected in ((5, 3, 2 * cluster + 1), (3, 5, 2 * cluster),
                                        (4, 4, 2 * cluster)):
                loads = [rng.randrange(tb.load_max + 1) for _ in range(tb.banks)]
                loads[2 * cluster], loads[2 * cluster + 1] = even, odd
                tb.set_loads(loads)
                kind, dest = await tb.place(bank, (0, tb.frame_of(rng, bank), cluster, 1 << cluster))
                assert kind == "move" and dest == expected


@cocotb.test()
async def shared_candidates(dut):
    """Every sharer vector at two banks: cancelled when the bank is a candidate, else the least loaded."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(2)
    cancelled = moved = 0
    for bank in (1, tb.banks - 2):
        candidates_of = tb.models[bank].table
        for sharers in range(1, 1 << tb.clusters):
            candidates = candidates_of[sharers]
            trials = [[7] * tb.banks, rng.sample(range(tb.load_max + 1), tb.banks)]
            for loads in trials:
                tb.set_loads(loads)
                kind, dest = await tb.place(bank, (1, tb.frame_of(rng, bank), 0, sharers))
                if bank in candidates:
                    assert kind == "cancel"
                    cancelled += 1
                else:
                    assert kind == "move" and dest in candidates
                    assert loads[dest] == min(loads[b] for b in candidates)
                    moved += 1
    assert cancelled and (moved or tb.banks == 4)


@cocotb.test()
async def proximity_examples(dut):
    """Worked examples of the proximity table in the full build."""
    tb = Bench(dut)
    await tb.start()
    if tb.banks != 16:
        return
    model = tb.models[0]
    # M0 C0 C1 C2 C3 M1 C4 C5 C6 C7: sharers C0 and C7 are best served from C0 or C7 (sum 2)
    assert model.table[0b10000001] == [0, 1, 14, 15]
    # C1 and C4 are four stops apart, so banks 2 to 9 tie at 4 and the lower ones win
    assert model.table[0b00010010] == [2, 3, 4, 5]
    tb.set_loads([9] * 16)
    for bank in (5, 14):
        kind, dest = await tb.place(bank, (1, 16 | bank, 0, 0b10000001))
        assert (kind, dest) == (("cancel", None) if bank in (0, 1, 14, 15) else ("move", 0))


@cocotb.test()
async def shared_lookup_contention(dut):
    """Every bank asks the table in the same cycle: one lookup per cycle, every bank answered."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(3)
    for round_ in range(4):
        tb.set_loads([rng.randrange(tb.load_max + 1) for _ in range(tb.banks)])
        tb.latencies.clear()
        triggers = {}
        for bank in range(tb.banks):
            cluster = remote_cluster(rng, tb, bank)
            sharers = rng.randrange(1, 1 << tb.clusters) | (1 << cluster)
            triggers[bank] = (1, tb.frame_of(rng, bank), cluster, sharers)
        await tb.step(triggers)
        await tb.settle(rng if round_ % 2 else None, limit=400)
        latencies = sorted(latency for _, shared, latency in tb.latencies if shared)
        assert latencies == list(range(SHARED_LATENCY, SHARED_LATENCY + tb.banks)), latencies


@cocotb.test()
async def backpressure_and_drops(dut):
    """The request holds until taken, and triggers that arrive meanwhile are dropped."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(4)
    tb.set_loads([1] * tb.banks)
    for bank, shared in ((0, 0), (tb.banks - 1, 1)):
        cluster = remote_cluster(rng, tb, bank)
        sharers = 1 << cluster
        if shared:
            # A sharer vector that moves the page, none at four banks
            far = [v for v in range(1, 1 << tb.clusters) if bank not in tb.models[bank].table[v]]
            shared = int(bool(far))
            sharers = far[0] if far else sharers
        moves, dropped = len(tb.moves), tb.dropped
        await tb.step({bank: (shared, tb.frame_of(rng, bank), cluster, sharers)})
        for _ in range(30):
            await tb.step({bank: (shared, tb.frame_of(rng, bank), cluster, sharers)}, ready=0)
        assert tb.dropped == dropped + 30
        assert len(tb.moves) + len(tb.cancels) > moves
        await tb.settle()
        assert tb.drops_counted == tb.dropped
    assert int(tb.dut.mv_valid.value) == 0


@cocotb.test()
async def random_triggers(dut):
    """Random triggers on every bank, loads and backpressure on fixed seeds, with reset mid-stream."""
    tb = Bench(dut)
    await tb.start()
    for seed in (5, 6, 7):
        rng = random.Random(seed)
        for phase in range(2):
            for _ in range(1500):
                loads = None
                if rng.random() < 0.2:
                    loads = [rng.randrange(tb.load_max + 1) for _ in range(tb.banks)]
                triggers = {}
                for bank in range(tb.banks):
                    if rng.random() < 0.1:
                        cluster = remote_cluster(rng, tb, bank)
                        shared = rng.getrandbits(1)
                        sharers = (rng.randrange(1, 1 << tb.clusters) | (1 << cluster)) if shared \
                            else 1 << cluster
                        triggers[bank] = (shared, tb.frame_of(rng, bank), cluster, sharers)
                await tb.step(triggers, ready=rng.getrandbits(tb.banks), loads=loads)
            await tb.reset(cycles=1 + phase)
    # Each drop is counted within DROP_LATENCY cycles, except those the resets cut short
    assert tb.drops_counted + tb.drops_lost == tb.dropped, (tb.drops_counted, tb.drops_lost, tb.dropped)
    assert tb.moves and tb.cancels and tb.dropped
