"""cocotb testbench for zl2_heat against the counter model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from heat_model import WAYS, Entry, Geometry, HeatModel

RESPONSE_CYCLES = 2
TRIGGER_CYCLES = 3
# Cycles a command or frame choice waits behind accesses before it takes the slot
WAIT_LIMIT = 8


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.geo = Geometry(int(dut.NUM_BANKS.value), int(dut.BANK_BYTES.value),
                            int(os.environ["ZL2_BANK_ID"]))
        dut.bank_id.value = self.geo.bank_id
        self.model = HeatModel(self.geo)
        self.queue = []
        self.expect = {}
        self.loads = {}
        self.cycle = 0
        self.fc_pending = False
        self.wait = 0
        self.dropped = 0
        self.triggers = []
        self.choices = []
        self.reads = []
        self.registered_acc = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.idle()
        await self.reset()

    def idle(self):
        dut = self.dut
        for name in ("acc_valid", "acc_cpn", "acc_core", "acc_hit", "fc_valid", "hx_rd_valid",
                     "hx_rd_frame", "hx_wr_valid", "hx_wr_frame", "hx_wr_entry", "hx_pin_valid",
                     "hx_pin_frame", "hx_pin_value", "pq_valid", "pq_frame", "pq_frames"):
            getattr(dut, name).value = 0

    def configure(self, ctrl=0x6, t1=8, t2=32):
        self.dut.cfg_ctrl.value = ctrl
        self.dut.cfg_thresh.value = (t2 << 8) | t1
        self.model.ctrl, self.model.t1, self.model.t2 = ctrl, t1, t2

    async def reset(self, cycles=3):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.idle()
        self.configure(self.model.ctrl, self.model.t1, self.model.t2)
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.configure(0x6, 8, 32)
        self.queue = []
        self.expect = {}
        self.loads = {}
        self.fc_pending = False
        self.wait = 0
        self.cycle = 0
        self.registered_acc = None

    def frame(self, page_set, tag):
        return self.geo.frame(page_set % self.geo.page_sets, tag)

    def remote_core(self, rng=random):
        own = self.geo.bank_id // 2
        return rng.choice([c for c in range(2 * self.geo.clusters) if c // 2 != own])

    def check_outputs(self):
        dut = self.dut
        want = self.expect.pop(self.cycle, {})
        trig = want.get("trig")
        assert int(dut.trig_valid.value) == (trig is not None), \
            f"cycle {self.cycle}: trig_valid, expected {trig}"
        if trig is not None:
            got = (int(dut.trig_shared.value), int(dut.trig_frame.value),
                   int(dut.trig_cluster.value), int(dut.trig_sharers.value))
            assert got == trig, f"cycle {self.cycle}: trigger {got} expected {trig}"
            self.triggers.append(trig)
        choice = want.get("fc")
        assert int(dut.fc_rsp_valid.value) == (choice is not None), f"cycle {self.cycle}: fc_rsp_valid"
        if choice is not None:
            ok, frame = choice
            assert int(dut.fc_rsp_ok.value) == ok, f"cycle {self.cycle}: fc_rsp_ok expected {ok}"
            if ok:
                got = int(dut.fc_rsp_frame.value)
                assert got == frame, f"cycle {self.cycle}: frame {got:#x} expected {frame:#x}"
            self.choices.append(choice)
        read = want.get("rd")
        assert int(dut.hx_rd_rsp_valid.value) == (read is not None), f"cycle {self.cycle}: hx_rd_rsp_valid"
        if read is not None:
            got = int(dut.hx_rd_rsp_entry.value)
            assert got == read, f"cycle {self.cycle}: entry {got:#x} expected {read:#x}"
            self.reads.append(read)
        if self.cycle in self.loads:
            assert int(dut.load.value) == self.loads.pop(self.cycle), f"cycle {self.cycle}: load"

    def later(self, cycles, key, value):
        self.expect.setdefault(self.cycle + cycles, {})[key] = value

    async def step(self, acc=None, cmd=None, fc=False):
        """One cycle: check what the last edges produced, drive this cycle's inputs, model the issue."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check_outputs()
        self.idle()
        if acc is not None:
            dut.acc_valid.value = 1
            dut.acc_cpn.value = acc[0]
            dut.acc_core.value = acc[1]
            dut.acc_hit.value = random.getrandbits(1)
        if cmd is not None:
            kind = cmd[0]
            if kind == "rd":
                dut.hx_rd_valid.value = 1
                dut.hx_rd_frame.value = cmd[1]
            elif kind == "wr":
                dut.hx_wr_valid.value = 1
                dut.hx_wr_frame.value = cmd[1]
                dut.hx_wr_entry.value = cmd[2]
            else:
                dut.hx_pin_valid.value = 1
                dut.hx_pin_frame.value = cmd[1]
                dut.hx_pin_value.value = cmd[2]
        self.fc_pending = self.fc_pending or fc
        dut.fc_valid.value = int(self.fc_pending)

        # Issue: access, then the oldest queued command, then a frame choice.
        # A command or choice that has waited WAIT_LIMIT cycles goes first and
        # the access of that cycle is dropped. An access issues in the cycle
        # after it is presented.
        acc, self.registered_acc = self.registered_acc, acc
        waiting = bool(self.queue) or self.fc_pending
        force = self.wait == WAIT_LIMIT
        if acc is not None and force:
            acc = None
            self.dropped += 1
        self.wait = self.wait + 1 if waiting and acc is not None else 0
        ready = acc is None and not self.queue
        await Timer(1, unit="ns")
        assert int(dut.fc_ready.value) == int(ready), f"cycle {self.cycle}: fc_ready"
        if acc is not None:
            trig = self.model.access(*acc)
            if trig is not None:
                self.later(TRIGGER_CYCLES, "trig", trig)
        elif self.queue:
            kind, *args = self.queue.pop(0)
            if kind == "rd":
                self.later(RESPONSE_CYCLES, "rd", self.model.read(args[0]))
            elif kind == "wr":
                self.model.write(*args)
            else:
                self.model.pin(*args)
        elif self.fc_pending:
            self.later(RESPONSE_CYCLES, "fc", self.model.choose())
            self.fc_pending = False
        if cmd is not None:
            self.queue.append(cmd)
        self.loads[self.cycle + RESPONSE_CYCLES] = self.model.load
        self.cycle += 1

    def corrupt(self, cpn, rng):
        """Flip one counter bit of the frame's stored entry on a quiet table."""
        page_set, tag, way = self.model.find(cpn)
        body_w = self.geo.entry_w - 2
        bit = way * body_w + self.geo.tag_w + rng.randrange(6 * self.geo.clusters)
        if self.geo.page_sets > 1:
            word = self.dut.u_array.g_ram.u_ram.mem[page_set]
        else:
            word = self.dut.u_array.g_row.row_reg
        word.value = int(word.value) ^ (1 << bit)
        self.model.corrupt(page_set, way)

    async def drain(self, cycles=6):
        while self.queue or self.fc_pending or self.registered_acc is not None:
            await self.step()
        for _ in range(cycles):
            await self.step()

    async def choose(self):
        """A frame choice on a quiet table; returns (ok, frame)."""
        count = len(self.choices)
        await self.step(fc=True)
        await self.drain()
        assert len(self.choices) == count + 1
        return self.choices[-1]


def fresh_tags(rng, count, geo):
    tags = set()
    while len(tags) < count:
        tags.add(rng.getrandbits(geo.tag_w - 1))
    return list(tags)


@cocotb.test()
async def phantom_frames(dut):
    """An empty table names phantom frames {1, zeros, way, page set, bank}, lowest set and way first."""
    tb = Bench(dut)
    await tb.start()
    geo = tb.geo
    ok, frame = await tb.choose()
    assert ok and frame == geo.phantom(0, 0)
    assert frame >> 32 == 1 and frame & ((1 << geo.bank_w) - 1) == geo.bank_id
    rng = random.Random(3)
    tags = fresh_tags(rng, 3, geo)
    for tag in tags:
        await tb.step(acc=(tb.frame(0, tag), tb.remote_core(rng)))
    await tb.drain()
    ok, frame = await tb.choose()
    assert ok and frame == geo.phantom(0, 3)
    # Fill set 0 so the phantom moves on to the next set
    for tag in fresh_tags(rng, WAYS, geo):
        await tb.step(acc=(tb.frame(0, tag | (1 << (geo.tag_w - 2))), tb.remote_core(rng)))
    await tb.drain()
    ok, frame = await tb.choose()
    if geo.page_sets > 1:
        assert ok and frame == geo.phantom(1, 0)


@cocotb.test()
async def pinned_phantom_frame_not_chosen(dut):
    """A pinned phantom frame keeps its own way, so the choice never names it once that way frees up."""
    tb = Bench(dut)
    await tb.start()
    geo = tb.geo
    rng = random.Random(4)
    ok, phantom = await tb.choose()
    assert ok and phantom == geo.phantom(0, 0)
    # Another frame takes way 0 while the swap into the phantom frame runs
    other = tb.frame(0, fresh_tags(rng, 1, geo)[0])
    await tb.step(acc=(other, tb.remote_core(rng)))
    await tb.step(cmd=("pin", phantom, 1))
    await tb.drain()
    # The other frame's page leaves and its entry is read out
    await tb.step(cmd=("rd", other))
    await tb.drain()
    ok, frame = await tb.choose()
    assert ok and frame != phantom


@cocotb.test()
async def lru_frame_choice(dut):
    """A full table gives the LRU entry of an LFSR-picked set other than the MRU set."""
    tb = Bench(dut)
    await tb.start()
    geo = tb.geo
    rng = random.Random(5)
    frames = [tb.frame(s, t) for s in range(geo.page_sets) for t in fresh_tags(rng, WAYS, geo)]
    for frame in frames:
        await tb.step(acc=(frame, tb.remote_core(rng)))
    await tb.drain()
    assert int(dut.load.value) == geo.page_sets * WAYS
    for _ in range(12):
        await tb.step(acc=(rng.choice(frames), tb.remote_core(rng)))
        ok, frame = await tb.choose()
        assert ok and frame in frames and not frame >> 32
        if geo.page_sets > 1:
            assert geo.split(frame)[0] != tb.model.mru


@cocotb.test()
async def pinned_entries(dut):
    """Pinned entries never trigger, are never replaced and are never chosen."""
    tb = Bench(dut)
    await tb.start()
    tb.configure(ctrl=0x6, t1=1, t2=0)
    geo = tb.geo
    rng = random.Random(7)
    frames = [tb.frame(s, t) for s in range(geo.page_sets) for t in fresh_tags(rng, WAYS, geo)]
    for frame in frames:
        await tb.step(cmd=("pin", frame, 1))
    await tb.drain()
    assert int(dut.load.value) == len(frames)
    # Pinned pages are accessed from far clusters and new pages find no way
    tb.triggers.clear()
    for _ in range(200):
        await tb.step(acc=(rng.choice(frames), tb.remote_core(rng)))
    for tag in fresh_tags(rng, 20, geo):
        await tb.step(acc=(tb.frame(rng.randrange(geo.page_sets), tag | (1 << (geo.tag_w - 2))),
                           tb.remote_core(rng)))
    await tb.drain()
    assert not tb.triggers
    assert int(dut.load.value) == len(frames)
    ok, frame = await tb.choose()
    assert not ok
    # Unpin one way of every set: only those can be chosen
    free = [frames[s * WAYS + 5] for s in range(geo.page_sets)]
    for frame in free:
        await tb.step(cmd=("pin", frame, 0))
    await tb.drain()
    for _ in range(8):
        ok, frame = await tb.choose()
        assert ok and frame in free


def solo_stream(tb, requester, other, count):
    """other touches the page once, then requester count times."""
    frame = tb.frame(1, 0x1234)
    return frame, [(frame, other)] + [(frame, requester)] * count


@cocotb.test()
async def solo_threshold(dut):
    """Solo mode fires from the access that brings the gap to T1, and not one access before."""
    tb = Bench(dut)
    await tb.start()
    geo = tb.geo
    if geo.clusters < 3:
        own = geo.bank_id // 2
        requester_cluster, other_cluster = 1 - own, own
    else:
        own = geo.bank_id // 2
        requester_cluster, other_cluster = [c for c in range(geo.clusters) if c != own][:2]
    t1 = 4
    for count, fires in ((t1, False), (t1 + 1, True), (t1 + 2, True)):
        await tb.reset()
        tb.configure(ctrl=0x2, t1=t1, t2=200)
        frame, stream = solo_stream(tb, 2 * requester_cluster, 2 * other_cluster, count)
        for acc in stream[:-1]:
            await tb.step(acc=acc)
        await tb.drain()
        tb.triggers.clear()
        await tb.step(acc=stream[-1])
        await tb.drain()
        # gap after the last access is count - 1
        assert bool(tb.triggers) == fires, f"gap {count - 1}, T1 {t1}"
        if fires:
            assert tb.triggers[-1] == (0, frame, requester_cluster,
                                       (1 << requester_cluster) | (1 << other_cluster))


@cocotb.test()
async def sharer_threshold(dut):
    """Sharer mode fires once the accesses since the last sharer joined exceed T2."""
    tb = Bench(dut)
    await tb.start()
    geo = tb.geo
    own = geo.bank_id // 2
    remote = [c for c in range(geo.clusters) if c != own]
    first, second = (remote[0], own) if len(remote) < 2 else remote[:2]
    t2 = 5
    for since, fires in ((t2 - 1, False), (t2, False), (t2 + 1, True)):
        await tb.reset()
        tb.configure(ctrl=0x4, t1=8, t2=t2)
        frame = tb.frame(0, 0x777)
        # The second sharer joins, then the clusters alternate
        await tb.step(acc=(frame, 2 * first))
        await tb.step(acc=(frame, 2 * second))
        order = [first, second] * 10
        for cluster in order[:since - 1]:
            await tb.step(acc=(frame, 2 * cluster + 1))
        await tb.drain()
        tb.triggers.clear()
        await tb.step(acc=(frame, 2 * first))
        await tb.drain()
        assert bool(tb.triggers) == fires, f"since {since}, T2 {t2}"
        if fires:
            assert tb.triggers[-1][0] == 1
    # The gap must stay below T1: one cluster pulling ahead ends sharer mode
    await tb.reset()
    tb.configure(ctrl=0x4, t1=3, t2=0)
    frame = tb.frame(0, 0x778)
    await tb.step(acc=(frame, 2 * first))
    await tb.step(acc=(frame, 2 * second))
    for gap, fires in ((1, True), (2, True), (3, False)):
        await tb.drain()
        tb.triggers.clear()
        await tb.step(acc=(frame, 2 * first))
        await tb.drain()
        shared = [t for t in tb.triggers if t[0] == 1]
        assert bool(shared) == fires, f"gap {gap}, T1 3"


@cocotb.test()
async def local_requests(dut):
    """Requests from the bank's own cluster never trigger."""
    tb = Bench(dut)
    await tb.start()
    tb.configure(ctrl=0x6, t1=1, t2=0)
    own = tb.geo.bank_id // 2
    rng = random.Random(11)
    for _ in range(300):
        await tb.step(acc=(tb.frame(rng.randrange(4), rng.randrange(64)), 2 * own + rng.getrandbits(1)))
    await tb.drain()
    assert not tb.triggers


@cocotb.test()
async def back_to_back(dut):
    """Updates of one entry every cycle and every other cycle, and allocations in one set."""
    tb = Bench(dut)
    await tb.start()
    tb.configure(ctrl=0x6, t1=2, t2=3)
    rng = random.Random(13)
    frame_a = tb.frame(2, 0x55)
    frame_b = tb.frame(2, 0x56)
    for _ in range(100):
        await tb.step(acc=(frame_a, rng.randrange(2 * tb.geo.clusters)))
    for index in range(100):
        await tb.step(acc=(frame_a if index % 2 else frame_b, rng.randrange(2 * tb.geo.clusters)))
    for index in range(40):
        await tb.step(acc=(tb.frame(3, 0x100 + index % 12), rng.randrange(2 * tb.geo.clusters)))
    # Every other cycle, with another set's access between
    for index in range(60):
        frame = (frame_a, tb.frame(1, 0x57), frame_b)[index % 3]
        await tb.step(acc=(frame, rng.randrange(2 * tb.geo.clusters)))
    await tb.drain()
    await tb.step(cmd=("rd", frame_a))
    await tb.drain()
    assert tb.reads[-1] & 1


@cocotb.test()
async def entry_move(dut):
    """An entry read out of one frame and written under another keeps its counters."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(17)
    source = tb.frame(1, 0x99)
    for _ in range(30):
        await tb.step(acc=(source, rng.randrange(2 * tb.geo.clusters)))
    await tb.drain()
    await tb.step(cmd=("rd", source))
    await tb.drain()
    entry = tb.reads[-1]
    assert entry & 1
    target = tb.frame(3, 0x4242)
    await tb.step(cmd=("wr", target, entry))
    await tb.step(cmd=("rd", source))
    await tb.step(cmd=("rd", target))
    await tb.drain()
    assert tb.reads[-2] == 0
    moved = Entry.unpack(tb.geo, tb.reads[-1], 0)
    assert moved.counts == Entry.unpack(tb.geo, entry, 0).counts


@cocotb.test()
async def parity_errors(dut):
    """A corrupted entry reads as no entry, restarts on an access and is never chosen."""
    tb = Bench(dut)
    await tb.start()
    geo = tb.geo
    rng = random.Random(19)
    frames = [tb.frame(0, t) for t in fresh_tags(rng, WAYS, geo)]
    for frame in frames:
        for _ in range(3):
            await tb.step(acc=(frame, rng.randrange(2 * geo.clusters)))
    await tb.drain()
    # Read out
    tb.corrupt(frames[0], rng)
    await tb.step(cmd=("rd", frames[0]))
    await tb.drain()
    assert tb.reads[-1] == 0
    # Restart on an access, then read out intact
    tb.corrupt(frames[1], rng)
    await tb.step(acc=(frames[1], 2 * (geo.bank_id // 2)))
    await tb.step(cmd=("rd", frames[1]))
    await tb.drain()
    restarted = Entry.unpack(geo, tb.reads[-1], 0)
    assert sum(restarted.counts) == 1
    # Corrupt every entry of set 0 so a choice there finds only bad entries
    await tb.step(acc=(frames[0], 0))
    await tb.step(acc=(frames[1], 0))
    await tb.drain()
    # One flip per cycle, because a write through the simulator interface
    # lands only at the end of the time step
    for frame in frames:
        tb.corrupt(frame, rng)
        await tb.step()
    for _ in range(6):
        await tb.choose()
    assert all(ok == 0 for ok, _ in tb.choices[-6:]) or geo.page_sets > 1


async def random_stream(tb, rng, cycles):
    geo = tb.geo
    tags = fresh_tags(rng, 24, geo)
    frames = [tb.frame(rng.randrange(geo.page_sets), rng.choice(tags)) for _ in range(60)]
    known = []
    for _ in range(cycles):
        acc = cmd = None
        fc = False
        if rng.random() < 0.7:
            acc = (rng.choice(frames), rng.randrange(2 * geo.clusters))
        roll = rng.random()
        if roll < 0.02:
            cmd = ("rd", rng.choice(frames))
        elif roll < 0.04 and known:
            cmd = ("wr", rng.choice(frames), rng.choice(known))
        elif roll < 0.05:
            cmd = ("pin", rng.choice(frames), int(rng.random() < 0.6))
        elif roll < 0.07:
            fc = True
        await tb.step(acc=acc, cmd=cmd, fc=fc)
        known = [r for r in tb.reads[-8:] if r & 1]


@cocotb.test()
async def random_streams(dut):
    """Random accesses, counter commands and frame choices on fixed seeds, reset mid-stream."""
    tb = Bench(dut)
    await tb.start()
    for seed in (1, 2, 3):
        rng = random.Random(seed)
        tb.configure(ctrl=rng.choice([0x2, 0x4, 0x6, 0xE]), t1=rng.randrange(1, 10),
                     t2=rng.randrange(0, 20))
        await random_stream(tb, rng, 1500)
        # Reset with traffic in flight, then the first cycle after it
        await tb.reset(cycles=1 + seed)
        await random_stream(tb, rng, 700)
        await tb.drain()
    assert tb.triggers and tb.choices and tb.reads


@cocotb.test()
async def commands_under_full_access_rate(dut):
    """With an access in every cycle, each command and frame choice is served within its bound."""
    tb = Bench(dut)
    await tb.start()
    geo = tb.geo
    rng = random.Random(23)
    frames = [tb.frame(rng.randrange(geo.page_sets), tag) for tag in fresh_tags(rng, 12, geo)]
    bound = WAIT_LIMIT + 1 + RESPONSE_CYCLES

    def access():
        return (rng.choice(frames), rng.randrange(2 * geo.clusters))

    for _ in range(40):
        await tb.step(acc=access())
    for round_ in range(12):
        reads, choices, dropped = len(tb.reads), len(tb.choices), tb.dropped
        kind = round_ % 4
        if kind == 0:
            await tb.step(acc=access(), cmd=("rd", rng.choice(frames)))
        elif kind == 1:
            await tb.step(acc=access(), cmd=("pin", rng.choice(frames), round_ % 3 == 1))
        elif kind == 2:
            await tb.step(acc=access(), fc=True)
        else:
            # Two commands queued: the second waits its own turn behind accesses
            await tb.step(acc=access(), cmd=("rd", rng.choice(frames)))
            await tb.step(acc=access(), cmd=("rd", rng.choice(frames)))
        for _ in range(2 * bound):
            await tb.step(acc=access())
        assert not tb.queue and not tb.fc_pending
        assert tb.dropped == dropped + (2 if kind == 3 else 1)
        if kind in (0, 3):
            assert len(tb.reads) == reads + (2 if kind == 3 else 1)
        if kind == 2:
            assert len(tb.choices) == choices + 1
    await tb.drain()
    assert tb.dropped == 15


@cocotb.test()
async def pin_query(dut):
    """A remap unit's pin query names the candidate frames that hold a pinned entry of their page
    set, and not a frame of another set with the same tag, an unpinned one or an absent one."""
    tb = Bench(dut)
    await tb.start()
    geo = tb.geo
    rng = random.Random(11)
    tags = fresh_tags(rng, 8, geo)
    here = [tb.frame(0, tag) for tag in tags]
    for frame in here[:3]:
        await tb.step(cmd=("pin", frame, 1))
    await tb.step(cmd=("pin", here[3], 1))
    await tb.step(cmd=("pin", here[3], 0))
    await tb.step(acc=(here[4], tb.remote_core(rng)))
    if geo.page_sets > 1:
        await tb.step(cmd=("pin", tb.frame(1, tags[5]), 1))
    await tb.drain()

    # Candidates: three pinned, one unpinned, one counted only, one pinned in
    # another set, two absent
    candidates = here
    await FallingEdge(dut.clk)
    dut.pq_valid.value = 1
    dut.pq_frame.value = here[0]
    dut.pq_frames.value = sum(frame << (i * 33) for i, frame in enumerate(candidates))
    for _ in range(20):
        await Timer(1, unit="ns")
        taken = int(dut.pq_ready.value)
        await FallingEdge(dut.clk)
        if taken:
            break
    else:
        raise AssertionError("pin query not taken on a quiet table")
    dut.pq_valid.value = 0
    for _ in range(10):
        if int(dut.pq_rsp_valid.value):
            break
        await FallingEdge(dut.clk)
    else:
        raise AssertionError("pin query not answered")
    pinned = int(dut.pq_rsp_pinned.value)
    assert pinned == 0b111, f"pinned candidates {pinned:#010b}, expected the first three"
