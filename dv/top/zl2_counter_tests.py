"""Top-level cocotb tests of the bank counters and the interrupt causes, counted from the traffic driven."""

import os

import cocotb

from bench import Bench
from maint import (DOUBLE_FLIP, SINGLE_FLIP, Slots, clear_error_log, expect_error_log, expect_irq, flip_data,
                   flip_tag, line_place, settle)
from model import WRITEBACK
from model import registers as regs
from zl2_top_tests import page_in_bank

SEED = int(os.environ.get("ZL2_SEED", "1"))
BASE_PAGE = 0x3C5A0000

CTRL_SOLO = 1 << 1
CTRL_SHARER = 1 << 2
CTRL_SCRUB = 1 << 3

COUNTER_NAMES = {regs.BANK_LOCAL_HITS: "BANK_LOCAL_HITS", regs.BANK_REMOTE_HITS: "BANK_REMOTE_HITS",
                 regs.BANK_MISSES: "BANK_MISSES", regs.BANK_MIGRATIONS: "BANK_MIGRATIONS",
                 regs.BANK_CANCELS: "BANK_CANCELS", regs.BANK_ECC_CORRECTED: "BANK_ECC_CORRECTED",
                 regs.BANK_ECC_UNCORRECTABLE: "BANK_ECC_UNCORRECTABLE", regs.BANK_PARITY: "BANK_PARITY"}


async def new_bench(dut, seed, ctrl=CTRL_SCRUB, **options):
    settings = {"capacity": 16, "hints": 0.0}
    settings.update(options)
    bench = Bench(dut, seed, **settings)
    await bench.start()
    bench.model.trace = []
    await bench.reg_write(regs.CTRL, ctrl)
    return bench


async def read_counters(bench):
    """Every counter of every bank, as {(bank, offset): value}."""
    values = {}
    for bank in range(bench.geometry.num_banks):
        for offset in regs.BANK_COUNTERS:
            values[(bank, offset)] = await bench.reg_read(regs.bank_register(bank, offset))
    return values


class CounterModel:
    """Counts the model expects, from requests seen to complete one at a time."""

    def __init__(self, bench):
        self.bench = bench
        self.expected = {}

    def add(self, bank, offset, count=1):
        self.expected[(bank, offset)] = self.expected.get((bank, offset), 0) + count

    def request(self, request):
        """A request that completed with no other request of its line in flight."""
        if request is None or request.op == WRITEBACK:
            return
        bank = self.bench.model.pages.live_bank(request.line << 6)
        if request.miss:
            self.add(bank, regs.BANK_MISSES)
        elif self.bench.geometry.is_local(request.core, bank):
            self.add(bank, regs.BANK_LOCAL_HITS)
        else:
            self.add(bank, regs.BANK_REMOTE_HITS)

    async def compare(self, before, what, offsets=regs.BANK_COUNTERS):
        after = await read_counters(self.bench)
        wrong = []
        for (bank, offset), value in sorted(after.items()):
            if offset not in offsets:
                continue
            delta = (value - before[(bank, offset)]) & 0xFFFFFFFF
            want = self.expected.get((bank, offset), 0)
            if delta != want:
                wrong.append(f"bank {bank} {COUNTER_NAMES[offset]} +{delta}, expected +{want}")
        if wrong:
            self.bench.fail(f"{what}: " + "; ".join(wrong))
        return after


async def run_serial(bench, counts, operations, addresses):
    """One operation at a time from random cores, so that every request is a hit or a miss alone."""
    rng = bench.rng
    cores = len(bench.cores)
    for _ in range(operations):
        core_index = rng.randrange(cores)
        core = bench.cores[core_index]
        address = rng.choice(addresses)
        line = address >> 6
        choice = rng.random()
        if choice < 0.25 and core.state(line) != "I":
            kind = "evict"
        elif choice < 0.6:
            kind = "store"
        else:
            kind = "load"
        access = await bench.access(core_index, kind, address)
        counts.request(access.request)


@cocotb.test()
async def test_hit_miss_counts(dut):
    """BANK_LOCAL_HITS, BANK_REMOTE_HITS and BANK_MISSES against requests run one at a time."""
    bench = await new_bench(dut, SEED, ctrl=CTRL_SCRUB)
    geometry = bench.geometry
    addresses = []
    for bank in range(geometry.num_banks):
        for index in range(3):
            page = page_in_bank(bench, bank, 900 + index * geometry.page_sets)
            addresses.extend(page << 12 | line << 6 for line in (2, 17, 33))
    for address in addresses:
        bench.memories[(address >> 12) & 1].write(address, bench.rng.randbytes(64))
    counts = CounterModel(bench)
    before = await read_counters(bench)

    # Directed: a miss, a local and a remote hit, an upgrade grant, a read unique hit, a writeback
    address = page_in_bank(bench, 0, 950) << 12 | 9 << 6
    far_core = next(core for core in range(len(bench.cores)) if not geometry.is_local(core, 0))
    for core, kind in ((0, "load"), (0, "evict"), (0, "load"), (far_core, "load"), (0, "store"),
                       (far_core, "store"), (far_core, "evict"), (1, "load"), (1, "evict")):
        access = await bench.access(core, kind, address)
        counts.request(access.request)
    before = await counts.compare(before, "directed requests to one line")
    counts.expected.clear()

    await run_serial(bench, counts, 160, addresses)
    await bench.drain()
    await counts.compare(before, "160 random operations, one at a time")
    bench.finish("counter_hits")


@cocotb.test()
async def test_ecc_corrected(dut):
    """BANK_ECC_CORRECTED with and without scrub on correct; a corrected error raises nothing."""
    bench = await new_bench(dut, SEED + 1, ctrl=CTRL_SCRUB)
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    slots = Slots(bench, BASE_PAGE)
    counts = CounterModel(bench)

    # Single-bit error, scrub on correct: counted once, then the corrected copy is read
    for scrub in (True, False):
        await bench.reg_write(regs.CTRL, CTRL_SCRUB if scrub else 0)
        address = slots.line()
        await bench.access(0, "load", address)
        await bench.access(0, "evict", address)
        bank, set_index, _ = line_place(bench, address)
        before = await read_counters(bench)
        counts.expected.clear()
        await settle(bench)
        flip_data(bench, bank, set_index, SINGLE_FLIP)
        for core in (1, 2):
            access = await bench.access(core, "load", address)
            counts.request(access.request)
            await bench.access(core, "evict", address)
        counts.add(bank, regs.BANK_ECC_CORRECTED, 1 if scrub else 2)
        what = f"single-bit error on {address:#x} read twice with scrub on correct {'on' if scrub else 'off'}"
        await counts.compare(before, what)
        irq = await bench.reg_read(regs.IRQ_STATUS)
        info = await bench.reg_read(regs.ERR_INFO)
        if irq or info >> 31:
            bench.fail(f"{what}: IRQ_STATUS {irq:#x} ERR_INFO {info:#x}, a corrected error raises nothing")

    await bench.drain()
    bench.finish("counter_ecc_corrected")


@cocotb.test()
async def test_ecc_clean_line(dut):
    """A double-bit error on a clean line held in S: evicted with back-invalidation, read again from memory,
    counted once in BANK_ECC_UNCORRECTABLE."""
    bench = await new_bench(dut, SEED + 1, ctrl=CTRL_SCRUB)
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    slots = Slots(bench, BASE_PAGE + 0x100)
    counts = CounterModel(bench)
    address = slots.line()
    for core in (0, 3):
        await bench.access(core, "load", address)
    bank, set_index, _ = line_place(bench, address)
    before = await read_counters(bench)
    counts.expected.clear()
    await settle(bench)
    flip_data(bench, bank, set_index, DOUBLE_FLIP)
    mark = len(bench.model.trace)
    access = await bench.access(2, "load", address)
    what = f"double-bit error on clean line {address:#x}"
    if access.err:
        bench.fail(f"{what}: the read came back with m_rdat_err, the line should have been read again")
    reads = [event for event in bench.model.trace[mark:] if event[1] == "read" and event[2] == address >> 6]
    if len(reads) != 1:
        bench.fail(f"{what}: {len(reads)} AXI reads of the line, expected one refetch")
    for core in (0, 3):
        if bench.cores[core].state(address >> 6) != "I":
            bench.fail(f"{what}: core {core} still holds the line after the repair")
    counts.add(bank, regs.BANK_ECC_UNCORRECTABLE)
    await counts.compare(before, what, offsets=(regs.BANK_ECC_UNCORRECTABLE, regs.BANK_ECC_CORRECTED,
                                                regs.BANK_PARITY))
    await expect_irq(bench, [regs.IRQ_ECC], what)
    await expect_error_log(bench, regs.IRQ_ECC, bank, address, what)

    await bench.drain()
    bench.finish("counter_ecc_clean")


@cocotb.test()
async def test_ecc_dirty_line(dut):
    """A double-bit error on a dirty line poisons it: counted once, and every read carries the error flag."""
    bench = await new_bench(dut, SEED + 5, ctrl=CTRL_SCRUB)
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    slots = Slots(bench, BASE_PAGE + 0x200)
    counts = CounterModel(bench)
    address = slots.line()
    await bench.access(1, "store", address, bench.rng.randbytes(64))
    await bench.access(1, "evict", address)
    bank, set_index, _ = line_place(bench, address)
    before = await read_counters(bench)
    counts.expected.clear()
    await settle(bench)
    flip_data(bench, bank, set_index, DOUBLE_FLIP)
    bench.model.poison(address >> 6, len(DOUBLE_FLIP))
    what = f"double-bit error on dirty line {address:#x}"
    access = await bench.access(3, "load", address)
    if not access.err:
        bench.fail(f"{what}: the read came back without m_rdat_err")
    counts.add(bank, regs.BANK_ECC_UNCORRECTABLE)
    await counts.compare(before, what, offsets=(regs.BANK_ECC_UNCORRECTABLE, regs.BANK_ECC_CORRECTED,
                                                regs.BANK_PARITY, regs.BANK_MISSES))
    await expect_irq(bench, [regs.IRQ_ECC], what)
    await expect_error_log(bench, regs.IRQ_ECC, bank, address, what)
    access = await bench.access(0, "load", address)
    if not access.err:
        bench.fail(f"{what}: a second read of the poisoned line came back without m_rdat_err")
    await bench.drain()
    bench.finish("counter_ecc_dirty")


@cocotb.test()
async def test_irq_causes(dut):
    """IRQ_STATUS causes against IRQ_ENABLE, and ERR_INFO keeping the first error until it is cleared."""
    bench = await new_bench(dut, SEED + 2)
    await bench.reg_write(regs.IRQ_ENABLE, 0)
    slots = Slots(bench, BASE_PAGE + 0x1000)

    # First error: an AXI read error, with every cause masked
    read_error = slots.line()
    bench.memories[(read_error >> 12) & 1].armed_reads.add(read_error >> 6)
    access = await bench.access(1, "load", read_error)
    if not access.err:
        bench.fail(f"read of {read_error:#x} after an AXI SLVERR came back without m_rdat_err")
    await bench.clk_cycles(16)
    if int(bench.dut.irq.value):
        bench.fail("irq high with IRQ_ENABLE 0 after an AXI read error")

    # Second error: a double-bit error on a clean line, logged in IRQ_STATUS but not in ERR_INFO
    clean = slots.line()
    await bench.access(2, "load", clean)
    await bench.access(2, "evict", clean)
    bank, set_index, _ = line_place(bench, clean)
    await settle(bench)
    flip_data(bench, bank, set_index, DOUBLE_FLIP)
    await bench.access(0, "load", clean)
    status = await bench.reg_read(regs.IRQ_STATUS)
    want = 1 << regs.IRQ_AXI_READ | 1 << regs.IRQ_ECC
    if status != want:
        bench.fail(f"IRQ_STATUS {status:#x} after an AXI read error and an ECC error, expected {want:#x}")
    info = await bench.reg_read(regs.ERR_INFO)
    first = (1 << 31) | (regs.bridge_source(read_error) << 16) | regs.IRQ_AXI_READ
    if info & 0x801F000F != first:
        bench.fail(f"ERR_INFO {info:#010x} after two errors, expected the first one {first:#010x}")
    count = (info & regs.ERR_INFO_COUNT_MASK) >> regs.ERR_INFO_COUNT_SHIFT
    if not info & regs.ERR_INFO_MULTIPLE or count != 2:
        bench.fail(f"ERR_INFO {info:#010x} after two errors, expected MULTIPLE set and a count of 2")
    low = await bench.reg_read(regs.ERR_ADDR_LO)
    if low != read_error & 0xFFFFFFFF:
        bench.fail(f"ERR_ADDR_LO {low:#x} after two errors, expected the first error's {read_error:#x}")

    # Masking, one cause at a time
    for enable, expected in ((1 << regs.IRQ_ECC, 1), (1 << regs.IRQ_AXI_WRITE, 0), (1 << regs.IRQ_AXI_READ, 1),
                             (0x7F ^ (1 << regs.IRQ_ECC | 1 << regs.IRQ_AXI_READ), 0), (regs.IRQ_BITS, 1)):
        await bench.reg_write(regs.IRQ_ENABLE, enable)
        await bench.clk_cycles(8)
        if int(bench.dut.irq.value) != expected:
            bench.fail(f"irq {int(bench.dut.irq.value)} with IRQ_STATUS {want:#x} and IRQ_ENABLE {enable:#x}")
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_ECC)
    await bench.reg_write(regs.IRQ_STATUS, 1 << regs.IRQ_ECC)
    await bench.clk_cycles(8)
    if int(bench.dut.irq.value):
        bench.fail("irq high after the only enabled cause was cleared")
    status = await bench.reg_read(regs.IRQ_STATUS)
    if status != 1 << regs.IRQ_AXI_READ:
        bench.fail(f"IRQ_STATUS {status:#x} after clearing bit 0 alone, expected {1 << regs.IRQ_AXI_READ:#x}")
    info = await bench.reg_read(regs.ERR_INFO)
    if not info >> 31:
        bench.fail(f"ERR_INFO {info:#010x} lost its entry when IRQ_STATUS was cleared")
    await bench.reg_write(regs.IRQ_STATUS, regs.IRQ_BITS)
    await clear_error_log(bench)

    # After the clear, the next error is captured: a tag parity error, counted in BANK_PARITY
    parity = slots.line()
    await bench.access(3, "load", parity)
    await bench.access(3, "evict", parity)
    bank, set_index, frame = line_place(bench, parity)
    before = await bench.reg_read(regs.bank_register(bank, regs.BANK_PARITY))
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_TAG_PARITY)
    await settle(bench)
    flip_tag(bench, bank, set_index, frame)
    bench.model.poison(parity >> 6, 0)
    access = await bench.access(1, "load", parity)
    what = f"tag parity error in set {set_index:#x} of bank {bank}"
    if not access.err:
        bench.fail(f"{what}: a read of {parity:#x} came back without m_rdat_err")
    after = await bench.reg_read(regs.bank_register(bank, regs.BANK_PARITY))
    if after != before + 1:
        bench.fail(f"{what}: BANK_PARITY went from {before} to {after}, expected +1")
    status_bank = await bench.reg_read(regs.bank_register(bank, regs.BANK_STATUS))
    if not status_bank & 2:
        bench.fail(f"{what}: BANK_STATUS {status_bank:#x} shows no quarantined set")
    await expect_irq(bench, [regs.IRQ_TAG_PARITY], what)
    info = await bench.reg_read(regs.ERR_INFO)
    if info & 0x801F000F != (1 << 31) | (bank << 16) | regs.IRQ_TAG_PARITY:
        bench.fail(f"{what}: ERR_INFO {info:#010x}, expected bank {bank} cause {regs.IRQ_TAG_PARITY}")
    if info & (regs.ERR_INFO_MULTIPLE | regs.ERR_INFO_COUNT_MASK) != 1 << regs.ERR_INFO_COUNT_SHIFT:
        bench.fail(f"{what}: ERR_INFO {info:#010x}, expected one error and MULTIPLE clear after the clear")
    await clear_error_log(bench)

    # A failed pin (a page pinned in place, pinned again elsewhere) raises bit 6 under its enable
    page = page_in_bank(bench, 2, 700)
    await bench.pin_checked(page, 2, expect="done")
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_AXI_READ)
    status, _, _ = await bench.pin(page, 0)
    what = f"pin of page {page:#x}, pinned in bank 2, to bank 0"
    if not status & regs.PIN_FAILED or (status >> regs.PIN_CAUSE_SHIFT) & 0xF != regs.PIN_CAUSE_PINNED:
        bench.fail(f"{what}: PIN_STATUS {status:#x}, expected FAILED with cause 3")
    await bench.clk_cycles(8)
    if int(bench.dut.irq.value):
        bench.fail(f"{what}: irq high with bit 6 masked")
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_PIN_FAILED)
    await expect_irq(bench, [regs.IRQ_PIN_FAILED], what)
    await bench.clk_cycles(8)
    if int(bench.dut.irq.value):
        bench.fail(f"{what}: irq still high after bit 6 was cleared")
    await bench.drain()
    bench.finish("counter_irq")


@cocotb.test()
async def test_cancel_counts(dut):
    """BANK_CANCELS counts every sharer trigger that placement cancels, from the trigger rule.

    Only the sharer trigger is enabled. Cluster 1 reads the page first, then cluster 0, whose
    accesses are the only remote ones and so the only ones checked. At four banks every bank is a
    candidate, so every trigger is cancelled.
    """
    bench = await new_bench(dut, SEED + 3, ctrl=CTRL_SHARER | CTRL_SCRUB)
    geometry = bench.geometry
    t1, t2 = 63, 3
    await bench.reg_write(regs.THRESH, t2 << 8 | t1)
    home = next(bank for bank in range(geometry.num_banks) if bank // 2 == 1)
    page = page_in_bank(bench, home, 960 * geometry.page_sets)
    address = page << 12 | 11 << 6
    before = await read_counters(bench)

    # Counter entry of the page as the architecture defines it
    counts = [0] * geometry.num_clusters
    sharers = set()
    since = 0
    expected = 0
    readers = [2, 0, 2] + [0] * 12 + [1, 3, 0, 0]
    for core in readers:
        cluster = core // 2
        counts[cluster] = min(63, counts[cluster] + 1)
        if cluster not in sharers:
            sharers.add(cluster)
            since = 0
        else:
            since = min(255, since + 1)
        ordered = sorted(counts, reverse=True)
        if (not geometry.is_local(core, home) and len(sharers) > 1 and ordered[0] - ordered[1] < t1
                and since > t2):
            expected += 1
        await bench.access(core, "load", address)
        await bench.access(core, "evict", address)
        await bench.clk_cycles(24)
    after = await read_counters(bench)
    for bank in range(geometry.num_banks):
        delta = after[(bank, regs.BANK_CANCELS)] - before[(bank, regs.BANK_CANCELS)]
        want = expected if bank == home else 0
        if delta != want:
            bench.fail(f"BANK_CANCELS of bank {bank} rose by {delta}, expected {want} from the sharer trigger "
                       f"rule (T1 {t1}, T2 {t2}, readers {readers})")
        if after[(bank, regs.BANK_MIGRATIONS)] != before[(bank, regs.BANK_MIGRATIONS)]:
            bench.fail(f"BANK_MIGRATIONS of bank {bank} moved with migration disabled")
    bench.log.info("sharer triggers cancelled at bank %d: %d", home, expected)
    await bench.drain()
    bench.finish("counter_cancels")


@cocotb.test()
async def test_migration_counts(dut):
    """BANK_MIGRATIONS: a pin in place and an unpin count nothing, a pin that moves a page counts once
    at both banks."""
    bench = await new_bench(dut, SEED + 4, ctrl=CTRL_SCRUB)
    geometry = bench.geometry
    page = page_in_bank(bench, 1, 980 * geometry.page_sets)
    for line in (0, 7, 63):
        await bench.access(line % len(bench.cores), "store", page << 12 | line << 6, bench.rng.randbytes(64))
    before = await read_counters(bench)
    bench.log.info("cycle %d: pin of page %#x in place, then unpin", bench.cycle, page)
    await bench.pin_checked(page, 1, expect="done")
    await bench.pin_checked(page, 1, unpin=True, expect="done")
    after = await read_counters(bench)
    for bank in range(geometry.num_banks):
        if after[(bank, regs.BANK_MIGRATIONS)] != before[(bank, regs.BANK_MIGRATIONS)]:
            bench.fail(f"BANK_MIGRATIONS of bank {bank} moved for a pin in place and an unpin")
    target = 3
    bench.log.info("cycle %d: pin of page %#x to bank %d", bench.cycle, page, target)
    await bench.pin_checked(page, target, expect="done")
    bench.log.info("cycle %d: pin ended", bench.cycle)
    await bench.migration_idle()
    moved = await read_counters(bench)
    for bank in range(geometry.num_banks):
        delta = moved[(bank, regs.BANK_MIGRATIONS)] - after[(bank, regs.BANK_MIGRATIONS)]
        want = 1 if bank in (1, target) else 0
        if delta != want:
            bench.fail(f"BANK_MIGRATIONS of bank {bank} rose by {delta} for one pin from bank 1 to bank "
                       f"{target}, expected {want}")
    await bench.read_back([page << 12 | line << 6 for line in (0, 7, 63)], core_index=2)
    await bench.drain()
    bench.finish("counter_migrations")
