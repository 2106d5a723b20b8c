"""Top-level tests of swaps that meet other swaps, pins and resets, checked against the reference model."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from bench import Bench, bank_probe
from model import LINES_PER_PAGE
from model import registers as regs
from zl2_mig_tests import (QUIET, cause_of, check_pin_outcome, clk_reset_reading_pin_status, far_bank, finish,
                           flush_cores, is_done, line_address)
from zl2_top_tests import page_in_bank, record, scaled

SEED = int(os.environ.get("ZL2_SEED", "1"))

CTRL_SOLO = 0x3
CTRL_OFF = 0x2


class LockWatch:
    """Samples every bank's swap lock at each clk edge."""

    def __init__(self, bench):
        self.bench = bench
        self.handles = [bank_probe(bench, bank, "lock_valid") for bank in range(bench.geometry.num_banks)]
        self.locked = set()
        self.groups = []
        self.overlap = 0
        self.first_overlap = None
        self.running = True
        cocotb.start_soon(self._sample())

    async def _sample(self):
        edge = RisingEdge(self.bench.dut.clk)
        while self.running:
            await edge
            if not int(self.bench.dut.rst_n.value):
                self.locked = set()
                continue
            self.locked = {bank for bank, handle in enumerate(self.handles) if int(handle.value)}
            if self.groups and all(self.locked & group for group in self.groups):
                self.overlap += 1
                if self.first_overlap is None:
                    self.first_overlap = self.bench.cycle

    async def wait_locked(self, banks, limit):
        """Wait until every bank of banks holds a lock; give False after limit cycles."""
        start = self.bench.cycle
        while not set(banks) <= self.locked:
            if self.bench.cycle - start > limit:
                return False
            await RisingEdge(self.bench.dut.clk)
        return True

    async def wait_any_locked(self, banks, limit):
        """Wait until some bank of banks holds a lock, and give the locked ones (empty after limit cycles)."""
        start = self.bench.cycle
        while not set(banks) & self.locked:
            if self.bench.cycle - start > limit:
                return set()
            await RisingEdge(self.bench.dut.clk)
        return set(banks) & self.locked

    def stop(self):
        self.running = False


async def bank_counters(bench, offset):
    return [await bench.reg_read(regs.bank_register(bank, offset)) for bank in range(bench.geometry.num_banks)]


def cluster_banks(cluster):
    return [2 * cluster, 2 * cluster + 1]


def cluster_cores(cluster):
    return [2 * cluster, 2 * cluster + 1]


# Two swaps on disjoint links

@cocotb.test()
async def test_disjoint_swaps(dut):
    """Solo triggers pull pages from cluster 1's banks into cluster 0's and from the second-last
    cluster's banks into the last cluster's, so that two swaps on disjoint ring links hold their
    locks at the same time while the cores keep storing to the pages."""
    bench = Bench(dut, SEED, capacity=6)
    geometry = bench.geometry
    if geometry.num_clusters < 4:
        bench.fail(f"test_disjoint_swaps needs at least 8 banks, the model has {geometry.num_banks}")
    last = geometry.num_clusters - 1
    plan = [(0, 1), (last, last - 1)]
    groups = []
    addresses = []
    for puller, holder in plan:
        pages = [page_in_bank(bench, bank, 700 + k) for bank in cluster_banks(holder) for k in range(6)]
        lines = [line_address(page, line) for page in pages for line in (0, 13, 40, 63)]
        groups.append({"cores": cluster_cores(puller), "banks": set(cluster_banks(puller) + cluster_banks(holder)),
                       "pages": pages, "addresses": lines})
        addresses.extend(lines)
    pages = sorted(page for group in groups for page in group["pages"])
    await bench.start(memory_pages=pages)
    bench.model.pages.exact = False
    watch = LockWatch(bench)
    watch.groups = [group["banks"] for group in groups]
    before = await bank_counters(bench, regs.BANK_MIGRATIONS)
    await bench.reg_write(regs.THRESH, 0x0201)
    await bench.reg_write(regs.RATE_CAP, 1)
    await bench.reg_write(regs.CTRL, CTRL_SOLO)

    # Each cluster stores to and reads its own group of pages
    steps = []
    for group in groups:
        bench.random_traffic(group["addresses"], cores=group["cores"], rate=0.4, stores=0.45, evictions=0.1)
        steps.append(bench.traffic)
    bench.traffic = lambda: [step() for step in steps]
    periods = 0
    for periods in range(1, scaled(24) + 1):
        await bench.clk_cycles(500)
        if watch.overlap and periods >= scaled(6):
            break

    bench.stop_traffic()
    await bench.reg_write(regs.CTRL, CTRL_OFF)
    await bench.drain()
    await bench.migration_idle()
    watch.stop()
    await flush_cores(bench)
    await bench.sync_maps(pages)
    await bench.read_back(addresses)
    await bench.drain()
    after = await bank_counters(bench, regs.BANK_MIGRATIONS)
    rises = [a - b for a, b in zip(after, before)]
    moved = [sum(1 for page in group["pages"] if bench.model.pages.frame_of(page) != page) for group in groups]
    record("disjoint_swaps", {"build": geometry.parameters(), "periods": periods, "overlap_cycles": watch.overlap,
                              "first_overlap": watch.first_overlap, "migrations": rises, "moved": moved})
    for group, count in zip(groups, moved):
        if not count:
            bench.fail(f"no page of banks {sorted(group['banks'])} moved under the solo triggers")
    if not watch.overlap:
        bench.fail(f"no two swaps of the pairs {[sorted(group) for group in watch.groups]} held their locks "
                   f"at the same time in {periods * 500} cycles (BANK_MIGRATIONS rose by {rises})")
    finish(bench, "disjoint_swaps")


# Pin beside a running swap

async def lock_by_trigger(bench, watch, number, touched):
    """Fire the solo trigger of a page of bank 2 or 3 from core 0 and wait until its swap holds a bank
    of cluster 0. Gives the triggered page's lines, the store still on its way, the source bank, the
    locked destination and a stored page of each of banks 0 and 1."""
    source = 2 + number % 2
    hot = page_in_bank(bench, source, 640 + number)
    hot_lines = [line_address(hot, line) for line in (3, 17, 50)]
    bench.memories[hot & 1].write(hot << 12, bench.rng.randbytes(4096))

    # Pages that live in the banks the triggered swap may pick
    candidates = {bank: page_in_bank(bench, bank, 660 + number) for bank in (0, 1)}
    for page in candidates.values():
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
        for line in (1, 30, 62):
            await bench.access(1, "store", line_address(page, line))
            await bench.access(1, "evict", line_address(page, line))
    touched.extend(hot_lines)
    touched.extend(line_address(page, line) for page in candidates.values() for line in (1, 30, 62))

    # The first store from core 0, in the remote cluster, fires the page's solo trigger. We watch
    # for the lock while the store is still on its way, because the swap can start before the
    # store's answer.
    store = bench.cores[0].store(hot_lines[0])
    if not await watch.wait_locked([source], 3000):
        bench.fail(f"the solo trigger of page {hot:#x} locked no frame in bank {source} within 3000 cycles")
    locked = await watch.wait_any_locked([0, 1], 400)
    if not locked:
        bench.fail(f"the swap of page {hot:#x} locked bank {source} but neither bank 0 nor 1")
    return hot_lines, store, source, min(locked), candidates


async def finish_triggered_page(bench, hot_lines, store):
    await bench.wait_access(store)
    for address in hot_lines[1:]:
        await bench.access(0, "store", address)
    for address in hot_lines:
        await bench.access(0, "evict", address)


async def close_locked_rounds(bench, watch, touched, name, rounds):
    await bench.reg_write(regs.CTRL, CTRL_OFF | 0x8)
    await bench.migration_idle()
    watch.stop()
    await flush_cores(bench)
    await bench.sync_maps(sorted({address >> 12 for address in touched}))
    await bench.read_back(touched, core_index=3 % len(bench.cores))
    await bench.drain()
    record(name, {"build": bench.geometry.parameters(), "rounds": rounds})
    finish(bench, name)


async def locked_swap_bench(dut, seed):
    bench = Bench(dut, seed, capacity=8, **QUIET)
    await bench.start()
    bench.model.pages.exact = False
    watch = LockWatch(bench)
    await bench.reg_write(regs.CTRL, CTRL_SOLO | 0x8)
    await bench.reg_write(regs.RATE_CAP, 1)
    return bench, watch


@cocotb.test()
async def test_pin_beside_locked_swap(dut):
    """A pin is written while a triggered swap holds its two banks locked. The pinned page lives in
    the triggered swap's destination, and goes to a bank outside the swap or to the swap's source."""
    bench, watch = await locked_swap_bench(dut, SEED + 1)
    rounds = []
    touched = []
    for number in range(scaled(6)):
        hot_lines, store, source, dest, candidates = await lock_by_trigger(bench, watch, number, touched)
        page = candidates[dest]
        target = source if number % 3 == 2 else source ^ 1
        allowed = bench.model.pages.pin_outcomes(page, target, busy=True)
        bench.log.info("pin of page %#x (bank %d) to bank %d during the swap of %#x, cycle %d",
                       page, dest, target, hot_lines[0] >> 12, bench.cycle)
        status = await bench.pin_checked(page, target, limit=5000)
        check_pin_outcome(bench, page, target, status, allowed)
        rounds.append({"hot": hex(hot_lines[0] >> 12), "source": source, "dest": dest, "page": hex(page),
                       "target": target, "status": status, "cause": 0 if is_done(status) else cause_of(status)})
        if bench.model.pages.is_pinned(page):
            await bench.pin_checked(page, target, unpin=True, expect="done")
        await finish_triggered_page(bench, hot_lines, store)
    await close_locked_rounds(bench, watch, touched, "pin_beside_locked_swap", rounds)


@cocotb.test()
async def test_unpin_beside_locked_swap(dut):
    """A page pinned in place in a triggered swap's destination is unpinned while the swap holds that
    bank locked, in odd rounds right after a pin refused for the busy pair. An unpin must end with
    DONE."""
    bench, watch = await locked_swap_bench(dut, SEED + 3)
    anchors = {bank: page_in_bank(bench, bank, 680) for bank in (0, 1)}
    touched = [line_address(anchor, 7) for anchor in anchors.values()]
    for bank, anchor in anchors.items():
        bench.memories[anchor & 1].write(anchor << 12, bench.rng.randbytes(4096))
        await bench.access(1, "store", line_address(anchor, 7))
        await bench.pin_checked(anchor, bank, expect="done")
    rounds = []
    for number in range(scaled(8)):
        hot_lines, store, source, dest, candidates = await lock_by_trigger(bench, watch, number, touched)
        page = candidates[dest]
        refused = None
        if number % 2:
            allowed = bench.model.pages.pin_outcomes(page, source ^ 1, busy=True)
            refused, _, _ = await bench.pin(page, source ^ 1, limit=5000)
        locked = dest in watch.locked
        status, written, ended = await bench.pin(anchors[dest], dest, unpin=True)
        rounds.append({"hot": hex(hot_lines[0] >> 12), "dest": dest, "pin": refused, "unpin": status,
                       "locked_at_unpin": locked, "cycles": ended - written})
        if not is_done(status):
            after = "" if refused is None else f", right after a pin ended with {refused:#x}"
            bench.fail(f"unpin of page {anchors[dest]:#x}, pinned in bank {dest}, written at cycle {written} with "
                       f"the triggered swap's lock {'still held' if locked else 'released'}{after}: "
                       f"PIN_STATUS {status:#x}, expected DONE")
        bench.model.pages.unpinned(anchors[dest], await bench.map_query(anchors[dest]))

        # The pin's own outcome, checked once the unpin is out
        if refused is not None:
            check_pin_outcome(bench, page, source ^ 1, refused, allowed)
            answer = await bench.map_query(page)
            if is_done(refused):
                bench.model.pages.pin_done(page, source ^ 1, answer)
                await bench.pin_checked(page, source ^ 1, unpin=True, expect="done")
            else:
                bench.model.pages.pin_failed(page, answer)
                await bench.reg_write(regs.IRQ_STATUS, 1 << regs.IRQ_PIN_FAILED)
        await finish_triggered_page(bench, hot_lines, store)
        await bench.migration_idle()
        await bench.pin_checked(anchors[dest], dest, expect="done")
    if not any(entry["locked_at_unpin"] for entry in rounds):
        bench.fail("no unpin was written while the triggered swap held its destination locked")
    await close_locked_rounds(bench, watch, touched, "unpin_beside_locked_swap", rounds)


# clk reset while the lines stream

async def wait_stream(bench, bank, flits, limit):
    """Wait until the bank's line mover has sent flits flits; give False after limit cycles."""
    valid = bank_probe(bench, bank, "mover_tx_valid")
    ready = bank_probe(bench, bank, "mover_tx_ready")
    start = bench.cycle
    sent = 0
    while sent < flits:
        await RisingEdge(bench.dut.clk)
        if int(valid.value) and int(ready.value):
            sent += 1
        if bench.cycle - start > limit:
            return False
    return True


@cocotb.test()
async def test_clk_reset_mid_stream(dut):
    """clk is reset after a set number of the swap's MIG flits have left the source bank. Every map
    must be identity afterwards, the same swap must then run to its end, and every line of the page
    and of the traffic must read back as the model has it."""
    bench = Bench(dut, SEED + 2, capacity=8)
    geometry = bench.geometry
    cores = len(bench.cores)
    rng = bench.rng
    home = 0
    dest = far_bank(bench, home)
    page = page_in_bank(bench, home, 40)
    others = [page_in_bank(bench, bank, 44 + k) for bank in range(geometry.num_banks) for k in range(2)]
    await bench.start(memory_pages=[page] + others)
    lines = [line_address(page, line) for line in range(LINES_PER_PAGE)]
    traffic = [line_address(other, line) for other in others for line in (0, 9, 63)] + lines[::7]
    resets = []
    for round_number, flits in enumerate((1, rng.randrange(16, 48))):
        # Every line of the page is dirty, in an L1 or in the L2 alone
        for number, address in enumerate(lines):
            await bench.access((number + round_number) % cores, "store", address)
            if number % 3:
                await bench.access((number + round_number) % cores, "evict", address)
        bench.random_traffic(traffic, rate=0.2, stores=0.45, evictions=0.1)

        await bench.pin_start(page, dest)
        started = bench.cycle
        if not await wait_stream(bench, home, flits, 4000):
            bench.fail(f"bank {home} sent fewer than {flits} MIG flits within 4000 cycles of the pin of "
                       f"page {page:#x} to bank {dest}")
        delay = rng.randrange(0, 8)
        await bench.clk_cycles(delay)
        await clk_reset_reading_pin_status(bench)
        resets.append({"flits": flits, "delay": delay, "cycles_after_pin": bench.cycle - started})
        bench.stop_traffic()
        await bench.drain()

        # Pins, maps and counters start again from their reset values
        status = await bench.reg_read(regs.PIN_STATUS)
        if status:
            bench.fail(f"PIN_STATUS {status:#x} after a clk reset, expected 0")
        exact = bench.model.pages.exact
        bench.model.pages.exact = True
        for checked in [page] + others:
            bench.model.pages.check_answer(checked, await bench.map_query(checked))
        bench.model.pages.exact = exact
        await bench.read_back(lines[round_number::5], core_index=(round_number + 1) % cores)
        before = await bank_counters(bench, regs.BANK_MIGRATIONS)

        # The same pair swaps again to the end, with traffic on the way
        bench.random_traffic(traffic, rate=0.2, stores=0.45, evictions=0.1)
        await bench.pin_checked(page, dest, expect="done")
        await bench.clk_cycles(200)
        await bench.pin_checked(page, dest, unpin=True, expect="done")
        bench.stop_traffic()
        await bench.drain()
        after = await bank_counters(bench, regs.BANK_MIGRATIONS)
        if after[home] - before[home] < 1 or after[dest] - before[dest] < 1:
            bench.fail(f"BANK_MIGRATIONS of banks {home} and {dest} rose by {after[home] - before[home]} and "
                       f"{after[dest] - before[dest]} over the pin after the reset")
        await flush_cores(bench)
        await bench.sync_maps([page] + others)
        await bench.read_back(lines + traffic, core_index=(round_number + 2) % cores)
        await bench.drain()
        await bench.pin_checked(page, home, expect="done")
        await bench.pin_checked(page, home, unpin=True, expect="done")

    record("clk_reset_mid_stream", {"build": geometry.parameters(), "resets": resets})
    finish(bench, "clk_reset_mid_stream")
