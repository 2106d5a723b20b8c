"""cocotb testbench for zl2_place against the placement model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from place_model import PlaceModel

CPN_W = 33


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.num_banks = int(dut.NUM_BANKS.value)
        self.bank_id = int(dut.BANK_ID.value)
        self.model = PlaceModel(self.num_banks, self.bank_id)
        self.load_w = len(dut.load) // self.num_banks
        self.load_max = (1 << self.load_w) - 1
        self.loads = [0] * self.num_banks
        self.moves = []
        self.cancels = 0
        self.clear()

    def clear(self):
        self.look = None
        self.pending = None
        self.cancel = False

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.drive_idle()
        self.set_loads([0] * self.num_banks)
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
        self.dut.rst_n.value = 1
        self.clear()

    def check(self):
        dut = self.dut
        assert int(dut.cancel_valid.value) == int(self.cancel), "cancel_valid"
        assert int(dut.mv_valid.value) == int(self.pending is not None), \
            f"mv_valid, expected {self.pending}"
        if self.pending is not None:
            got = (int(dut.mv_frame.value), int(dut.mv_dest.value))
            assert got == self.pending, f"move {got} expected {self.pending}"

    async def step(self, trigger=None, ready=0, loads=None):
        """trigger: (shared, frame, cluster, sharers)."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check()
        self.drive_idle()
        if loads is not None:
            self.set_loads(loads)
        if trigger is not None:
            shared, frame, cluster, sharers = trigger
            dut.trig_valid.value = 1
            dut.trig_shared.value = shared
            dut.trig_frame.value = frame
            dut.trig_cluster.value = cluster
            dut.trig_sharers.value = sharers
        dut.mv_ready.value = ready

        # Decide on last cycle's trigger with this cycle's loads
        look, pending = self.look, self.pending
        self.cancel = False
        if look is not None:
            kind, dest = self.model.decide(look[0], look[2], look[3], self.loads)
            if kind == "cancel":
                self.cancel = True
                self.cancels += 1
            else:
                self.pending = (look[1], dest)
                self.moves.append(self.pending)
        elif pending is not None and ready:
            self.pending = None
        self.look = trigger if (trigger is not None and look is None and pending is None) else None

    async def settle(self, cycles=3):
        for _ in range(cycles):
            await self.step(ready=1)

    async def place(self, trigger):
        """Run one trigger to its answer; returns ('cancel', None) or ('move', dest)."""
        moves, cancels = len(self.moves), self.cancels
        await self.step(trigger)
        await self.step()
        await self.settle()
        if self.cancels > cancels:
            return "cancel", None
        assert len(self.moves) == moves + 1
        return "move", self.moves[-1][1]


def frame_of(rng, bank_id, bank_w):
    return (rng.getrandbits(CPN_W - bank_w) << bank_w) | bank_id


@cocotb.test()
async def solo_least_loaded(dut):
    """A solo page goes to the less loaded local bank of the requester, the even bank on a tie."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(1)
    bank_w = max(1, (tb.num_banks - 1).bit_length())
    for cluster in range(tb.num_banks // 2):
        if cluster == tb.bank_id // 2:
            continue
        for even, odd, expected in ((5, 3, 2 * cluster + 1), (3, 5, 2 * cluster),
                                    (4, 4, 2 * cluster)):
            loads = [rng.randrange(tb.load_max + 1) for _ in range(tb.num_banks)]
            loads[2 * cluster], loads[2 * cluster + 1] = even, odd
            tb.set_loads(loads)
            kind, dest = await tb.place((0, frame_of(rng, tb.bank_id, bank_w), cluster, 1 << cluster))
            assert kind == "move" and dest == expected


@cocotb.test()
async def shared_candidates(dut):
    """Every sharer vector: cancelled when the bank is a candidate, else the least loaded candidate."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(2)
    bank_w = max(1, (tb.num_banks - 1).bit_length())
    clusters = tb.num_banks // 2
    cancelled = moved = 0
    for sharers in range(1, 1 << clusters):
        candidates = tb.model.table[sharers]
        trials = [[7] * tb.num_banks] + [rng.sample(range(tb.load_max + 1), tb.num_banks) for _ in range(2)]
        for loads in trials:
            tb.set_loads(loads)
            kind, dest = await tb.place((1, frame_of(rng, tb.bank_id, bank_w), 0, sharers))
            if tb.bank_id in candidates:
                assert kind == "cancel"
                cancelled += 1
            else:
                assert kind == "move" and dest in candidates
                assert loads[dest] == min(loads[b] for b in candidates)
                moved += 1
    assert cancelled and (moved or tb.num_banks == 4)


@cocotb.test()
async def proximity_examples(dut):
    """Worked examples of the proximity table in the full build."""
    tb = Bench(dut)
    await tb.start()
    if tb.num_banks != 16:
        return
    # M0 C0 C1 C2 C3 M1 C4 C5 C6 C7: sharers C0 and C7 are best served from C0 or C7 (sum 2)
    assert tb.model.table[0b10000001] == [0, 1, 14, 15]
    # C1 and C4 are four stops apart, so banks 2 to 9 tie at 4 and the lower ones win
    assert tb.model.table[0b00010010] == [2, 3, 4, 5]
    tb.set_loads([9] * 16)
    kind, dest = await tb.place((1, 16 | tb.bank_id, 0, 0b10000001))
    assert (kind, dest) == (("cancel", None) if tb.bank_id in (0, 1, 14, 15) else ("move", 0))


@cocotb.test()
async def backpressure_and_drops(dut):
    """The request holds until taken, and triggers that arrive meanwhile are dropped."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(3)
    bank_w = max(1, (tb.num_banks - 1).bit_length())
    cluster = (tb.bank_id // 2 + 1) % (tb.num_banks // 2)
    tb.set_loads([1] * tb.num_banks)
    await tb.step((0, frame_of(rng, tb.bank_id, bank_w), cluster, 1 << cluster))
    for _ in range(20):
        await tb.step((0, frame_of(rng, tb.bank_id, bank_w), cluster, 1 << cluster), ready=0)
    assert len(tb.moves) == 1
    await tb.settle()
    assert int(tb.dut.mv_valid.value) == 0


@cocotb.test()
async def random_triggers(dut):
    """Random triggers, loads and backpressure on fixed seeds, with reset mid-stream."""
    tb = Bench(dut)
    await tb.start()
    bank_w = max(1, (tb.num_banks - 1).bit_length())
    clusters = tb.num_banks // 2
    for seed in (4, 5, 6):
        rng = random.Random(seed)
        for phase in range(2):
            for _ in range(1500):
                loads = None
                if rng.random() < 0.2:
                    loads = [rng.randrange(1 << tb.load_w) for _ in range(tb.num_banks)]
                trigger = None
                if rng.random() < 0.4:
                    cluster = rng.choice([c for c in range(clusters) if c != tb.bank_id // 2])
                    shared = rng.getrandbits(1)
                    sharers = (rng.randrange(1, 1 << clusters) | (1 << cluster)) if shared \
                        else 1 << cluster
                    trigger = (shared, frame_of(rng, tb.bank_id, bank_w), cluster, sharers)
                await tb.step(trigger, ready=int(rng.random() < 0.5), loads=loads)
            await tb.reset(cycles=1 + phase)
    assert tb.moves and tb.cancels
