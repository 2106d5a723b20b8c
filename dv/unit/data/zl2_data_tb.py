"""cocotb testbench for zl2_data."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

WAYS = 16
WAY_W = 4
LINE_BITS = 512
WORD_BITS = 64
CODE_BITS = 72
WORDS = LINE_BITS // WORD_BITS
SCRUB_SLOTS = 2
SUBBANKS = 4
READ_LATENCY = 3
WATCHDOG_CYCLES = 200000


class DataModel:
    """Cycle model of the data array: line values, injected bit flips, the scrub
    queue and the ECC events.

    An access reaches the RAM one cycle after it is presented, and a read is
    answered in the cycle after that.
    """

    def __init__(self):
        self.data = {}
        self.flips = {}
        self.scrub = []
        self.issued_read = None
        self.issued_le_read = None
        self.issued_writes = []
        self.issued_wr_lines = ()
        self.stage = None
        self.le_stage = None
        self.responses = []
        self.le_responses = []

    def reset(self):
        # Accesses already registered in front of the RAM still complete
        self.apply_writes()
        self.scrub = []
        self.issued_read = None
        self.issued_le_read = None
        self.issued_wr_lines = ()
        self.stage = None
        self.le_stage = None
        self.responses = []
        self.le_responses = []

    def read_result(self, line):
        counts = [0] * WORDS
        for bit in self.flips.get(line, set()):
            counts[bit // CODE_BITS] += 1
        uncorrectable = any(c >= 2 for c in counts)
        corrected = any(c == 1 for c in counts) and not uncorrectable
        return self.data[line], corrected, uncorrectable

    def apply_writes(self):
        for line, value in self.issued_writes:
            self.data[line] = value
            self.flips[line] = set()
        self.issued_writes = []

    def events(self):
        """ECC event outputs in the current cycle: demand corrected and
        uncorrectable, then lane E's, which leaves an already poisoned line out."""
        demand = self.responses[-1] if self.responses else None
        lane = self.le_responses[-1] if self.le_responses else None
        return (bool(demand and demand[2]), bool(demand and demand[3]),
                bool(lane and lane[2]), bool(lane and lane[3] and not lane[4]))

    def clock(self, rd, wr, scrub_enable, le_rd=None, le_wr=None, le_poisoned=False):
        """Advance one rising edge. rd and le_rd are lines or None, wr and le_wr
        (line, value) or None."""
        wr_lines = tuple(w[0] for w in (wr, le_wr) if w is not None)
        busy_subs = {sub_of(line) for line in (rd, le_rd) if line is not None}
        busy_subs |= {sub_of(line) for line in wr_lines}

        # answers from the reads at the RAM one cycle ago; a corrected demand
        # line is offered to the scrub queue unless it was written since
        response = None
        offer = None
        if self.stage is not None:
            line, value, corrected, uncorrectable = self.stage
            response = (line, value, corrected, uncorrectable)
            written = line in wr_lines or line in self.issued_wr_lines
            if corrected and scrub_enable and not written:
                offer = (line, value)
        self.responses.append(response)
        self.le_responses.append(self.le_stage)

        # accesses presented last cycle reach the RAM
        self.stage = None
        if self.issued_read is not None:
            self.stage = (self.issued_read,) + self.read_result(self.issued_read)
        self.le_stage = None
        if self.issued_le_read is not None:
            line, poisoned = self.issued_le_read
            self.le_stage = (line,) + self.read_result(line) + (poisoned,)
        self.apply_writes()

        # scrub issue and cancel
        survivors = []
        for index, (line, value) in enumerate(self.scrub):
            if line in wr_lines:
                continue
            if index == 0 and sub_of(line) not in busy_subs:
                self.issued_writes.append((line, value))
                continue
            survivors.append((line, value))
        self.scrub = survivors
        if offer is not None and len(self.scrub) < SCRUB_SLOTS:
            self.scrub.append(offer)

        for write in (wr, le_wr):
            if write is not None:
                self.issued_writes.append(write)
        self.issued_read = rd
        self.issued_le_read = (le_rd, le_poisoned) if le_rd is not None else None
        self.issued_wr_lines = wr_lines

    def scrub_pending(self):
        return len(self.scrub) > 0


def sub_of(line):
    return (line >> WAY_W) & (SUBBANKS - 1)


def ram_index(line):
    set_index = line >> WAY_W
    return (set_index // SUBBANKS) * WAYS + (line & (WAYS - 1))


def ram_word(dut, line):
    return dut.g_sub[sub_of(line)].u_ram.mem[ram_index(line)]


def flip_bits(dut, line, bits):
    handle = ram_word(dut, line)
    value = int(handle.value)
    for bit in bits:
        value ^= 1 << bit
    handle.value = value


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = DataModel()
        self.sets = 1 << len(dut.rd_set)
        self.lines = self.sets * WAYS
        self.cycle = 0
        self.checked = 0
        self.corrected_seen = 0
        self.uncorrectable_seen = 0
        self.le_checked = 0
        self.events = [0, 0]

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.idle()
        await self.reset()

    def idle(self):
        for port in ("rd", "wr", "le_rd", "le_wr"):
            getattr(self.dut, f"{port}_valid").value = 0
            getattr(self.dut, f"{port}_set").value = 0
            getattr(self.dut, f"{port}_way").value = 0
        self.dut.wr_data.value = 0
        self.dut.le_wr_data.value = 0
        self.dut.le_rd_poisoned.value = 0
        self.dut.scrub_enable.value = 0

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        self.idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.model.reset()
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def check_outputs(self):
        """Called at the falling edge: compare the registered outputs with the model."""
        dut = self.dut
        expected = self.model.responses[-1] if self.model.responses else None
        valid = int(dut.rd_rsp_valid.value)
        assert valid == (expected is not None), f"cycle {self.cycle}: rd_rsp_valid {valid}"
        if expected is not None:
            line, value, corrected, uncorrectable = expected
            got_corrected = int(dut.rd_rsp_corrected.value)
            got_uncorrectable = int(dut.rd_rsp_uncorrectable.value)
            assert got_uncorrectable == int(uncorrectable), \
                f"cycle {self.cycle}: line {line:#x} uncorrectable {got_uncorrectable}"
            assert got_corrected == int(corrected), \
                f"cycle {self.cycle}: line {line:#x} corrected {got_corrected}"
            if not uncorrectable:
                got = int(dut.rd_rsp_data.value)
                assert got == value, f"cycle {self.cycle}: line {line:#x} data {got:#x} expected {value:#x}"
            self.checked += 1
            self.corrected_seen += int(corrected)
            self.uncorrectable_seen += int(uncorrectable)
        lane = self.model.le_responses[-1] if self.model.le_responses else None
        valid = int(dut.le_rd_rsp_valid.value)
        assert valid == (lane is not None), f"cycle {self.cycle}: le_rd_rsp_valid {valid}"
        if lane is not None:
            line, value, corrected, uncorrectable, _ = lane
            assert int(dut.le_rd_rsp_uncorrectable.value) == int(uncorrectable), \
                f"cycle {self.cycle}: lane E line {line:#x} uncorrectable"
            assert int(dut.le_rd_rsp_corrected.value) == int(corrected), \
                f"cycle {self.cycle}: lane E line {line:#x} corrected"
            if not uncorrectable:
                got = int(dut.le_rd_rsp_data.value)
                assert got == value, f"cycle {self.cycle}: lane E line {line:#x} data {got:#x} expected {value:#x}"
            self.le_checked += 1
        events = self.model.events()
        for index, name in enumerate(("m_ecc_corrected", "m_ecc_uncorrectable",
                                      "m_le_ecc_corrected", "m_le_ecc_uncorrectable")):
            got = int(getattr(dut, name).value)
            assert got == int(events[index]), f"cycle {self.cycle}: {name} {got}"
            self.events[index % 2] += got
        assert int(dut.scrub_pending.value) == int(self.model.scrub_pending()), \
            f"cycle {self.cycle}: scrub_pending"

    async def step(self, rd=None, wr=None, scrub_enable=1, le_rd=None, le_wr=None, le_poisoned=False):
        """Drive one cycle (inputs set at the falling edge) and advance the model."""
        dut = self.dut
        for port, line in (("rd", rd), ("le_rd", le_rd), ("wr", wr and wr[0]), ("le_wr", le_wr and le_wr[0])):
            getattr(dut, f"{port}_valid").value = int(line is not None)
            if line is not None:
                getattr(dut, f"{port}_set").value = line >> WAY_W
                getattr(dut, f"{port}_way").value = line & (WAYS - 1)
        if wr is not None:
            dut.wr_data.value = wr[1]
        if le_wr is not None:
            dut.le_wr_data.value = le_wr[1]
        dut.le_rd_poisoned.value = int(le_poisoned)
        dut.scrub_enable.value = scrub_enable
        await RisingEdge(dut.clk)
        self.model.clock(rd, wr, scrub_enable, le_rd, le_wr, le_poisoned)
        await FallingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, "watchdog"
        self.check_outputs()

    def random_line(self, sub=None):
        while True:
            line = self.rng.randrange(self.lines)
            if sub is None or sub_of(line) == sub:
                return line

    def random_value(self):
        return self.rng.getrandbits(LINE_BITS)

    async def read(self, line, scrub_enable=1):
        """Read line and return (corrected, uncorrectable) once its response is out."""
        await self.step(rd=line, scrub_enable=scrub_enable)
        for _ in range(READ_LATENCY - 1):
            await self.step(scrub_enable=scrub_enable)
        assert int(self.dut.rd_rsp_valid.value) == 1
        return int(self.dut.rd_rsp_corrected.value), int(self.dut.rd_rsp_uncorrectable.value)

    async def fill(self, lines):
        for line in lines:
            await self.step(wr=(line, self.random_value()))
        # the last write reaches the RAM one cycle later
        await self.step()

    def inject(self, line, count):
        """Flip count bits in one random code word of line, in the RAM and in the model."""
        word = self.rng.randrange(WORDS)
        bits = self.rng.sample(range(word * CODE_BITS, (word + 1) * CODE_BITS), count)
        flip_bits(self.dut, line, bits)
        self.model.flips.setdefault(line, set()).update(bits)

    def inject_random(self, line, count):
        """Flip count bits anywhere in line, at most two per code word in total."""
        flips = self.model.flips.setdefault(line, set())
        words = [w for w in range(WORDS)
                 if sum(1 for b in flips if b // CODE_BITS == w) + count <= 2]
        if not words:
            return
        word = self.rng.choice(words)
        free = [b for b in range(word * CODE_BITS, (word + 1) * CODE_BITS) if b not in flips]
        bits = self.rng.sample(free, count)
        flip_bits(self.dut, line, bits)
        flips.update(bits)


@cocotb.test()
async def random_traffic(dut):
    """Random reads and writes, with bit flips, scrub and resets, against the model."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = bench.rng
    pool = [bench.random_line() for _ in range(48)]
    pool = sorted(set(pool))
    await bench.fill(pool)
    scrub_enable = 1
    resets = 0

    for cycle in range(12000):
        if cycle % 1500 == 1499:
            scrub_enable = rng.randrange(4) != 0

        if cycle in (4000, 9000):
            await bench.reset(rng.randrange(1, 4))
            resets += 1
            await bench.step(rd=rng.choice(pool), scrub_enable=scrub_enable)
            continue

        if rng.random() < 0.03:
            bench.inject_random(rng.choice(pool), 1 if rng.random() < 0.8 else 2)

        rd = rng.choice(pool) if rng.random() < 0.6 else None
        wr = None
        if rng.random() < 0.3:
            candidates = [line for line in pool if rd is None or sub_of(line) != sub_of(rd)]
            wr = (rng.choice(candidates), bench.random_value())
        await bench.step(rd=rd, wr=wr, scrub_enable=scrub_enable)

    for _ in range(4):
        await bench.step()
    assert resets == 2
    assert bench.checked > 5000
    assert bench.corrected_seen > 20
    assert bench.uncorrectable_seen > 5
    dut._log.info("checked %d reads, %d corrected, %d uncorrectable",
                  bench.checked, bench.corrected_seen, bench.uncorrectable_seen)


@cocotb.test()
async def single_bit_scrub(dut):
    """A single flip is corrected, counted and scrubbed, so a second read is clean."""
    bench = Bench(dut, 12)
    await bench.start()
    lines = [bench.random_line(sub=h) for h in (0, 1, 2, 3)]
    lines = list(dict.fromkeys(lines))
    await bench.fill(lines)

    for line in lines:
        bench.inject(line, 1)
        assert await bench.read(line) == (1, 0)
        assert int(dut.m_ecc_corrected.value) == 1
        assert int(dut.scrub_pending.value) == 1
        await bench.step()
        assert int(dut.scrub_pending.value) == 0
        assert await bench.read(line) == (0, 0)

    # scrub disabled: the flip stays
    line = lines[0]
    bench.inject(line, 1)
    for _ in range(2):
        assert await bench.read(line, scrub_enable=0) == (1, 0)
        await bench.step(scrub_enable=0)
        assert int(dut.scrub_pending.value) == 0


@cocotb.test()
async def scrub_queue_limits(dut):
    """Two scrubs are queued and a third is dropped; a write cancels a queued scrub."""
    bench = Bench(dut, 13)
    await bench.start()
    even = []
    while len(even) < 4:
        line = bench.random_line(sub=0)
        if line not in even:
            even.append(line)
    odd = bench.random_line(sub=1)
    await bench.fill(even + [odd])

    for line in even[:3]:
        bench.inject(line, 1)

    # keep sub-bank 0 busy so nothing drains
    for line in even[:3]:
        await bench.step(rd=line)
    for _ in range(4):
        await bench.step(rd=even[3])
    assert int(dut.scrub_pending.value) == 1
    assert len(bench.model.scrub) == 2

    # cancel the second queued scrub by a write, then let the first drain
    new_value = bench.random_value()
    await bench.step(wr=(even[1], new_value))
    await bench.step()
    await bench.step()
    assert int(dut.scrub_pending.value) == 0

    assert await bench.read(even[0], scrub_enable=0) == (0, 0)
    assert await bench.read(even[1], scrub_enable=0) == (0, 0)
    assert await bench.read(even[2], scrub_enable=0) == (1, 0), "the third scrub was dropped"

    # a write one or two cycles after the read of a corrected line blocks its scrub
    for delay in (1, 2):
        bench.inject(odd, 1)
        await bench.step(rd=odd)
        for cycle in range(1, READ_LATENCY):
            await bench.step(wr=(odd, bench.random_value()) if cycle == delay else None)
        assert int(dut.rd_rsp_corrected.value) == 1
        await bench.step()
        assert int(dut.scrub_pending.value) == 0
        assert await bench.read(odd) == (0, 0)


@cocotb.test()
async def double_bit_flag(dut):
    """Two flips in one word are flagged, not corrected and not scrubbed."""
    bench = Bench(dut, 14)
    await bench.start()
    line = bench.random_line()
    await bench.fill([line])
    bench.inject(line, 2)
    for _ in range(2):
        assert await bench.read(line) == (0, 1)
        assert int(dut.m_ecc_uncorrectable.value) == 1
        await bench.step()
        assert int(dut.scrub_pending.value) == 0
    await bench.step(wr=(line, bench.random_value()))
    assert await bench.read(line) == (0, 0)


@cocotb.test()
async def two_subbanks_one_cycle(dut):
    """A read and a write to different sub-banks in one cycle, back to back."""
    bench = Bench(dut, 15)
    await bench.start()
    pool = list(dict.fromkeys(bench.random_line() for _ in range(32)))
    await bench.fill(pool)
    rng = bench.rng
    for _ in range(2000):
        rd = rng.choice(pool)
        other = [line for line in pool if sub_of(line) != sub_of(rd)]
        wr_line = rng.choice(other)
        await bench.step(rd=rd, wr=(wr_line, bench.random_value()))
    for _ in range(READ_LATENCY):
        await bench.step()
    assert bench.checked >= 2000


@cocotb.test()
async def same_subbank_conflict_assertion(dut):
    """The checker flags a read and a write to the same sub-bank."""
    bench = Bench(dut, 16)
    await bench.start()
    checker = dut.u_data_checker
    checker.same_sub_expected.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    before = int(checker.same_sub_violations.value)
    line = bench.random_line(sub=0)
    other = bench.random_line(sub=0)
    dut.rd_valid.value = 1
    dut.rd_set.value = line >> WAY_W
    dut.rd_way.value = line & (WAYS - 1)
    dut.wr_valid.value = 1
    dut.wr_set.value = other >> WAY_W
    dut.wr_way.value = other & (WAYS - 1)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    bench.idle()
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    after = int(checker.same_sub_violations.value)
    checker.same_sub_expected.value = 0
    assert after == before + 1, f"violations {before} -> {after}"


@cocotb.test()
async def both_lanes_random(dut):
    """Both lanes read and write in every cycle on four different sub-banks,
    with flips, scrub, poisoned lane-E reads and a reset, against the model."""
    bench = Bench(dut, 17)
    await bench.start()
    rng = bench.rng
    pool = sorted(set(bench.random_line() for _ in range(64)))
    await bench.fill(pool)
    resets = 0

    for cycle in range(10000):
        if cycle == 5000:
            await bench.reset(2)
            resets += 1
            await bench.step(rd=rng.choice(pool), le_rd=None)
            continue
        if rng.random() < 0.04:
            bench.inject_random(rng.choice(pool), 1 if rng.random() < 0.7 else 2)

        subs = list(range(SUBBANKS))
        rng.shuffle(subs)
        picks = {}
        for port, sub in zip(("rd", "wr", "le_rd", "le_wr"), subs):
            if rng.random() < 0.8:
                choices = [line for line in pool if sub_of(line) == sub]
                if choices:
                    picks[port] = rng.choice(choices)
        wr = (picks["wr"], bench.random_value()) if "wr" in picks else None
        le_wr = (picks["le_wr"], bench.random_value()) if "le_wr" in picks else None
        await bench.step(rd=picks.get("rd"), wr=wr, le_rd=picks.get("le_rd"), le_wr=le_wr,
                         le_poisoned=rng.random() < 0.3)

    for _ in range(8):
        await bench.step()
    assert resets == 1
    assert bench.checked > 5000 and bench.le_checked > 5000
    assert bench.events[0] > 20 and bench.events[1] > 5
    dut._log.info("checked %d demand and %d lane-E reads, %d and %d ECC events",
                  bench.checked, bench.le_checked, bench.events[0], bench.events[1])


@cocotb.test()
async def lane_e_poisoned_not_counted(dut):
    """An uncorrectable lane-E read of a line marked poisoned is answered with
    the flag but not counted; the same read unmarked is counted once."""
    bench = Bench(dut, 18)
    await bench.start()
    line = bench.random_line(sub=2)
    await bench.fill([line])
    bench.inject(line, 2)
    for poisoned, counted in ((True, 0), (False, 1)):
        before = bench.events[1]
        await bench.step(le_rd=line, le_poisoned=poisoned)
        for _ in range(READ_LATENCY - 1):
            await bench.step()
        assert int(dut.le_rd_rsp_uncorrectable.value) == 1
        for _ in range(4):
            await bench.step()
        assert bench.events[1] - before == counted, f"poisoned {poisoned}"
