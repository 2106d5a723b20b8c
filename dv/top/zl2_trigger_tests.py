"""Top-level cocotb tests of the migration triggers: counters, placement and the swap engine's start."""

import json
import os
import random
import time

import cocotb
from cocotb.triggers import RisingEdge

from bench import Bench
from model import registers as regs
from zl2_top_tests import page_in_bank

SEED = int(os.environ.get("ZL2_SEED", "1"))

CTRL_MIGRATE = 1 << 0
CTRL_SOLO = 1 << 1
CTRL_SHARER = 1 << 2
CTRL_SCRUB = 1 << 3

QUIET = {"rdat_stall": 0.0, "rsp_stall": 0.0, "snp_stall": 0.0, "req_gap": 0.0, "wdat_gap": 0.0,
         "snoop_delay": 0, "data_delay": 0, "axi_stall": 0.0, "hints": 0.0}


async def new_bench(dut, pages=(), **options):
    bench = Bench(dut, SEED, **options)
    await bench.start(memory_pages=pages)
    bench.model.history = []
    return bench


async def bank_counters(bench, offset):
    return [await bench.reg_read(regs.bank_register(bank, offset)) for bank in range(bench.geometry.num_banks)]


def thresh(t1, t2):
    return (t2 << 8) | t1


def remote_page(bench, core, index=0):
    """A page whose OS home is a bank of another cluster than the core's."""
    geometry = bench.geometry
    cluster = core // 2
    home = next(bank for bank in range(geometry.num_banks) if bank // 2 != cluster)
    return page_in_bank(bench, home, index * geometry.page_sets), home


async def hammer(bench, core, page, lines=8, rounds=4):
    """Loads of several lines of the page from one core, each line evicted again so the next load
    reaches the L2."""
    for _ in range(rounds):
        for line in range(lines):
            address = page << 12 | line << 6
            await bench.access(core, "load", address)
            await bench.access(core, "evict", address)


async def write_lines(bench, core, page, lines=8):
    for line in range(lines):
        address = page << 12 | line << 6
        await bench.access(core, "store", address, bench.rng.randbytes(64))
        await bench.access(core, "evict", address)


async def read_back(bench, core, page, lines=8):
    await bench.read_back([page << 12 | line << 6 for line in range(lines)], core_index=core)


@cocotb.test()
async def test_disabled_no_move(dut):
    """Triggers with migration disabled: the arbiter refuses every request and no page moves."""
    bench = await new_bench(dut, **QUIET)
    page, home = remote_page(bench, 0)
    await bench.reg_write(regs.CTRL, CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB)
    await write_lines(bench, 0, page)
    await hammer(bench, 0, page)
    await bench.clk_cycles(500)
    status = await bench.reg_read(regs.STATUS)
    if status & regs.STATUS_MIGRATING:
        bench.fail(f"STATUS {status:#x} shows a migration with migration disabled")
    migrations = await bank_counters(bench, regs.BANK_MIGRATIONS)
    if any(migrations):
        bench.fail(f"BANK_MIGRATIONS {migrations} with migration disabled")
    cancels = await bank_counters(bench, regs.BANK_CANCELS)
    # The page's single remote sharer fires the solo trigger, which the arbiter refuses
    if cancels[home] == 0:
        bench.fail(f"BANK_CANCELS {cancels}: no refused request at the page's bank {home}")
    answer = await bench.map_query(page)
    if answer.moved or answer.frame != page:
        bench.fail(f"page {page:#x} mapped to {answer.frame:#x} with migration disabled")
    await read_back(bench, 0, page)
    await bench.drain()
    bench.finish("trigger_disabled")


@cocotb.test()
async def test_solo_trigger_asks_permit(dut):
    """A remote cluster reading a private page starts a swap: the arbiter grants a permit."""
    bench = await new_bench(dut, **QUIET)
    page, home = remote_page(bench, 0)
    await bench.reg_write(regs.CTRL, CTRL_MIGRATE | CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB)
    await write_lines(bench, 0, page, lines=2)
    seen = False
    for _ in range(40):
        status = await bench.reg_read(regs.STATUS)
        if status & regs.STATUS_MIGRATING:
            seen = True
            break
        await bench.access(0, "load", page << 12 | 5 << 6)
        await bench.access(0, "evict", page << 12 | 5 << 6)
    if not seen:
        bench.fail(f"no permit seen in STATUS after a remote cluster read page {page:#x} of bank {home}")
    bench.finish("trigger_permit")


@cocotb.test()
async def test_solo_trigger_moves_page(dut):
    """A remote cluster hammering a private page moves it to one of its own banks, data unchanged."""
    bench = await new_bench(dut, **QUIET)
    bench.model.pages.exact = False
    page, home = remote_page(bench, 0)
    cluster_banks = {0, 1}
    await write_lines(bench, 0, page)
    before = await bank_counters(bench, regs.BANK_MIGRATIONS)
    await bench.reg_write(regs.CTRL, CTRL_MIGRATE | CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB)
    await hammer(bench, 0, page)
    await bench.migration_idle()
    answers = await bench.sync_maps([page])
    frame = answers[page].frame
    bank = bench.model.pages.bank_of_frame(frame)
    if bank not in cluster_banks:
        bench.fail(f"page {page:#x} of bank {home} is in frame {frame:#x} (bank {bank}), "
                   f"expected a bank of cluster 0")
    after = await bank_counters(bench, regs.BANK_MIGRATIONS)
    if after[home] <= before[home] or after[bank] <= before[bank]:
        bench.fail(f"BANK_MIGRATIONS {before} before, {after} after the move")
    await read_back(bench, 0, page)
    await read_back(bench, 2, page)
    await bench.drain()
    bench.finish("trigger_move")


@cocotb.test()
async def test_thresholds_mid_traffic(dut):
    """T1 and T2 written while two clusters share a page: sharer triggers start and stop with them.

    Only the sharer trigger is enabled, and at four banks every bank is a
    candidate, so every sharer trigger is cancelled by placement and counted
    in BANK_CANCELS of the page's bank without asking for a permit.
    """
    bench = await new_bench(dut, **QUIET)
    page, home = remote_page(bench, 0)
    addresses = [page << 12 | line << 6 for line in range(6)]
    # T1 = 0 never fires: the gap between the two largest counters is never below 0
    await bench.reg_write(regs.THRESH, thresh(0, 0))
    await bench.reg_write(regs.CTRL, CTRL_SHARER | CTRL_SCRUB)
    base = await bank_counters(bench, regs.BANK_CANCELS)
    bench.random_traffic(addresses, cores=[0, 2], rate=0.2, stores=0.3, evictions=0.3)
    await bench.clk_cycles(3000)
    quiet = await bank_counters(bench, regs.BANK_CANCELS)
    if quiet != base:
        bench.fail(f"BANK_CANCELS {base} rose to {quiet} with T1 = 0")

    # T1 = 63: the sharer trigger fires once the accesses since the last sharer exceed T2 = 0
    await bench.reg_write(regs.THRESH, thresh(63, 0))
    await bench.clk_cycles(3000)
    firing = await bank_counters(bench, regs.BANK_CANCELS)
    if firing[home] <= quiet[home]:
        bench.fail(f"BANK_CANCELS of bank {home} stayed at {firing[home]} with T1 = 63, T2 = 0")
    if any(firing[bank] != quiet[bank] for bank in range(bench.geometry.num_banks) if bank != home):
        bench.fail(f"BANK_CANCELS {quiet} to {firing}: cancels away from the page's bank {home}")

    # T2 = 255: the accesses since the last sharer joined never exceed it
    await bench.reg_write(regs.THRESH, thresh(63, 255))
    await bench.clk_cycles(200)
    held = await bank_counters(bench, regs.BANK_CANCELS)
    await bench.clk_cycles(3000)
    stopped = await bank_counters(bench, regs.BANK_CANCELS)
    if stopped != held:
        bench.fail(f"BANK_CANCELS {held} rose to {stopped} with T2 = 255")

    bench.stop_traffic()
    await bench.drain()
    migrations = await bank_counters(bench, regs.BANK_MIGRATIONS)
    if any(migrations):
        bench.fail(f"BANK_MIGRATIONS {migrations} with migration disabled")
    await read_back(bench, 0, page, lines=6)
    bench.finish("trigger_thresholds")


# Thresholds, placement and pins, one access at a time

SETTLE = 80


async def counter_of(bench, bank, offset):
    return await bench.reg_read(regs.bank_register(bank, offset))


async def one_access(bench, core, address):
    """A load that reaches the L2, dropped again at once, then time for a trigger to be counted."""
    await bench.access(core, "load", address)
    await bench.access(core, "evict", address)
    await bench.clk_cycles(SETTLE)


async def cancels_per_access(bench, core, address, bank, count):
    """BANK_CANCELS of the bank after each of count accesses, as increments."""
    steps = []
    before = await counter_of(bench, bank, regs.BANK_CANCELS)
    for _ in range(count):
        await one_access(bench, core, address)
        after = await counter_of(bench, bank, regs.BANK_CANCELS)
        steps.append(after - before)
        before = after
    return steps


def fresh_page(bench, bank, used):
    index = len(used) + 1
    page = page_in_bank(bench, bank, index * bench.geometry.page_sets)
    used.append(page)
    return page


@cocotb.test()
async def test_solo_threshold(dut):
    """The solo trigger fires when the gap between the two largest counters reaches T1, not one before.

    Cluster 1 reads the page once at its own bank 2, then cluster 0 reads it
    again and again. From its second read cluster 0 holds the maximum, and
    after read k the gap is k - 1, so the trigger fires first at read T1 + 1
    and again at every read after it. Migration is disabled, so the arbiter
    refuses each request and BANK_CANCELS of bank 2 counts it.
    """
    bench = await new_bench(dut, **QUIET)
    geometry = bench.geometry
    home = 2
    used = []
    await bench.reg_write(regs.CTRL, CTRL_SOLO | CTRL_SCRUB)
    results = {}
    for t1 in (2, 5):
        await bench.reg_write(regs.THRESH, thresh(t1, 255))
        page = fresh_page(bench, home, used)
        address = page << 12 | 3 << 6
        await one_access(bench, 2, address)
        steps = await cancels_per_access(bench, 0, address, home, t1 + 2)
        results[t1] = steps
        expected = [0] * t1 + [1, 1]
        if steps != expected:
            bench.fail(f"T1 = {t1}: BANK_CANCELS of bank {home} rose by {steps} over cluster 0's reads, "
                       f"expected {expected} (first trigger at read {t1 + 1})")

    # A page with one sharer fires at the first remote access
    page = fresh_page(bench, home, used)
    steps = await cancels_per_access(bench, 0, page << 12, home, 2)
    if steps != [1, 1]:
        bench.fail(f"single remote sharer: BANK_CANCELS of bank {home} rose by {steps}, expected [1, 1]")

    # Local reads never check the triggers
    page = fresh_page(bench, 0, used)
    steps = await cancels_per_access(bench, 0, page << 12, 0, 3)
    if any(steps):
        bench.fail(f"local reads of a page at bank 0 raised BANK_CANCELS by {steps}")
    migrations = await bank_counters(bench, regs.BANK_MIGRATIONS)
    if any(migrations):
        bench.fail(f"BANK_MIGRATIONS {migrations} with migration disabled")
    for page in used:
        answer = await bench.map_query(page)
        bench.model.pages.check_answer(page, answer)
    await bench.drain()
    bench.log.info("solo threshold steps: %s", results)
    bench.finish("solo_threshold")


@cocotb.test()
async def test_sharer_threshold(dut):
    """The sharer trigger fires once the accesses since the last sharer joined exceed T2.

    Cluster 1 reads the page at its own bank 2, and cluster 0 joins with its
    first read, which sets the count to 0. Each later read of cluster 0 adds
    one, so the trigger fires first at cluster 0's read T2 + 2. At four banks
    every bank is a candidate, so placement cancels the migration, which
    counts in BANK_CANCELS, whether or not migration is enabled, and the page
    never moves.
    """
    bench = await new_bench(dut, **QUIET)
    home = 2
    used = []
    results = {}
    for t2, ctrl in ((3, CTRL_SHARER | CTRL_SCRUB), (6, CTRL_MIGRATE | CTRL_SHARER | CTRL_SCRUB)):
        await bench.reg_write(regs.CTRL, ctrl)
        await bench.reg_write(regs.THRESH, thresh(63, t2))
        page = fresh_page(bench, home, used)
        address = page << 12 | 9 << 6
        await one_access(bench, 2, address)
        steps = await cancels_per_access(bench, 0, address, home, t2 + 3)
        results[(t2, ctrl)] = steps
        expected = [0] * (t2 + 1) + [1, 1]
        if steps != expected:
            bench.fail(f"T2 = {t2}, CTRL {ctrl:#x}: BANK_CANCELS of bank {home} rose by {steps}, "
                       f"expected {expected} (first trigger at cluster 0's read {t2 + 2})")
        status = await bench.reg_read(regs.STATUS)
        if status & regs.STATUS_MIGRATING:
            bench.fail(f"STATUS {status:#x}: a sharer trigger at four banks started a swap")
    migrations = await bank_counters(bench, regs.BANK_MIGRATIONS)
    if any(migrations):
        bench.fail(f"BANK_MIGRATIONS {migrations}: a cancelled sharer migration moved a page")
    for page in used:
        answer = await bench.map_query(page)
        bench.model.pages.check_answer(page, answer)
        await read_back(bench, 3, page, lines=1)
    await bench.drain()
    bench.log.info("sharer threshold steps: %s", results)
    bench.finish("sharer_threshold")


async def hot_until_moved(bench, core, page, limit=60):
    """Remote loads of the page until MAP_QUERY shows it moved, then wait for the swap to end."""
    for number in range(limit):
        await bench.access(core, "load", page << 12 | (number % 8) << 6)
        await bench.access(core, "evict", page << 12 | (number % 8) << 6)
        if number % 4 == 3:
            answer = await bench.map_query(page)
            if answer.moved:
                break
    await bench.migration_idle()
    answers = await bench.sync_maps([page])
    return answers[page].frame


async def load_bank(bench, bank, count, used):
    """Counter entries at a bank: one local read of each of count fresh pages."""
    core = (bank // 2) * 2
    for _ in range(count):
        page = fresh_page(bench, bank, used)
        await bench.access(core, "load", page << 12)
        await bench.access(core, "evict", page << 12)


@cocotb.test()
async def test_least_loaded_choice(dut):
    """A solo page moves to the less loaded of the requester's two banks, the even one on a tie."""
    bench = await new_bench(dut, **QUIET)
    bench.model.pages.exact = False
    used = []
    await bench.reg_write(regs.RATE_CAP, 1)
    await bench.reg_write(regs.CTRL, CTRL_MIGRATE | CTRL_SOLO | CTRL_SCRUB)
    chosen = []

    # Loads 0 and 0, then 4 and 0, then 4 and 7 (counter entries at banks 0 and 1)
    for extra, expected in (((0, 0), 0), ((3, 0), 1), ((0, 6), 0)):
        await load_bank(bench, 0, extra[0], used)
        await load_bank(bench, 1, extra[1], used)
        page = fresh_page(bench, 2 + len(chosen) % 2, used)
        await write_lines(bench, 2, page, lines=2)
        frame = await hot_until_moved(bench, 0, page)
        bank = bench.model.pages.bank_of_frame(frame)
        chosen.append(bank)
        if frame == page:
            bench.fail(f"hot page {page:#x} of bank {bank} did not move while cluster 0 read it")
        if bank != expected:
            bench.fail(f"hot page {page:#x} went to bank {bank} (frame {frame:#x}), expected bank {expected}, "
                       f"the less loaded bank of cluster 0 after {extra} more entries")
        await read_back(bench, 1, page, lines=2)
    await bench.reg_write(regs.CTRL, CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB)
    await bench.migration_idle()
    await bench.sync_maps(used)
    await bench.drain()
    bench.log.info("least loaded choices: %s", chosen)
    bench.finish("least_loaded_choice")


@cocotb.test()
async def test_pinned_pages_stay(dut):
    """Pinned pages never trigger, and are never the frame that a pin or a trigger takes.

    Bank 0 of the four-bank build has one counter set of 16 ways. Sixteen
    pages of bank 0 fill it, and fifteen of them are pinned in place, so a
    pin into bank 0 must take the one unpinned page's frame. Once that frame
    holds a pinned page too, a further pin into bank 0 finds no frame.
    """
    bench = await new_bench(dut, **QUIET)
    geometry = bench.geometry
    used = []

    # A page pinned in place at bank 2 and read from cluster 0 never triggers
    page = fresh_page(bench, 2, used)
    await bench.pin_checked(page, 2, expect="done")
    await bench.reg_write(regs.CTRL, CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB)
    steps = await cancels_per_access(bench, 0, page << 12, 2, 4)
    if any(steps):
        bench.fail(f"pinned page {page:#x}: BANK_CANCELS of bank 2 rose by {steps}, it must never trigger")
    await bench.reg_write(regs.CTRL, CTRL_MIGRATE | CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB)
    for _ in range(3):
        await one_access(bench, 0, page << 12)
    await bench.migration_idle()
    answer = await bench.map_query(page)
    if answer.moved or not answer.pinned:
        bench.fail(f"pinned page {page:#x} answers frame {answer.frame:#x}, pinned {answer.pinned}")
    await bench.reg_write(regs.CTRL, CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB)

    # Sixteen counter entries at bank 0, fifteen of them pinned
    fillers = []
    for _ in range(16):
        filler = fresh_page(bench, 0, used)
        await bench.access(1, "store", filler << 12 | 5 << 6)
        await bench.access(1, "evict", filler << 12 | 5 << 6)
        fillers.append(filler)
    for filler in fillers[1:]:
        await bench.pin_checked(filler, 0, expect="done")
    mover = fresh_page(bench, 3, used)
    await write_lines(bench, 2, mover, lines=2)
    await bench.pin_checked(mover, 0, expect="done")
    frame = bench.model.pages.frame_of(mover)
    if frame != fillers[0]:
        bench.fail(f"pin into bank 0 took frame {frame:#x}, expected {fillers[0]:#x}, the only unpinned entry")
    await bench.sync_maps(fillers + [mover])

    # Every entry of bank 0 pinned now: no frame for a pin or a trigger
    second = fresh_page(bench, 3, used)
    await write_lines(bench, 2, second, lines=1)
    status = await bench.pin_checked(second, 0, expect="failed")
    cause = (status >> regs.PIN_CAUSE_SHIFT) & 0xF
    if cause != regs.PIN_CAUSE_NO_FRAME:
        bench.fail(f"pin into bank 0 with every counter entry pinned failed with cause {cause}, "
                   f"expected {regs.PIN_CAUSE_NO_FRAME} (no frame)")
    await bench.sync_maps(used)
    for filler in fillers + [mover]:
        await read_back(bench, 3, filler, lines=6)
    await read_back(bench, 0, second, lines=1)
    await bench.drain()
    bench.finish("pinned_pages_stay")


# Pins and unpins beside triggered swaps

class PermitWatch:
    """Permit requests, answers and releases at the arbiter, from the top's wires."""

    def __init__(self, bench):
        self.bench = bench
        self.banks = bench.geometry.num_banks
        self.bank_w = max(1, (self.banks - 1).bit_length())
        self.partner = [None] * self.banks
        self.forced_requests = []
        self.answers = []
        self.releases = []
        self.held = {}
        self.swap_cycles = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.bench.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.bench.cycle
            request = int(dut.arb_req_valid.value)
            forced = int(dut.arb_req_forced.value)
            partners = int(dut.arb_req_partner.value)
            answer = int(dut.arb_rsp_valid.value)
            granted = int(dut.arb_rsp_ok.value)
            release = int(dut.arb_release.value)
            for bank in range(self.banks):
                if release >> bank & 1 and bank in self.held:
                    self.releases.append((cycle, bank, self.held[bank][1]))
                    self.swap_cycles.append(cycle - self.held.pop(bank)[0])
                if request >> bank & 1:
                    partner = partners >> (bank * self.bank_w) & ((1 << self.bank_w) - 1)
                    if self.partner[bank] is None and forced >> bank & 1:
                        self.forced_requests.append((cycle, bank))
                    self.partner[bank] = partner
                if answer >> bank & 1:
                    ok = bool(granted >> bank & 1)
                    self.answers.append((cycle, bank, self.partner[bank], bool(forced >> bank & 1), ok))
                    if ok:
                        self.held[bank] = (cycle, self.partner[bank])
                if not request >> bank & 1:
                    self.partner[bank] = None

    def command(self, written, ended):
        """The permit requests of one pin or unpin: its bank, its answers, and the other grants that
        named that bank after the write and after the command first asked."""
        requests = [(cycle, bank) for cycle, bank in self.forced_requests if written <= cycle <= ended]
        if not requests:
            return None
        asked, bank = requests[0]
        own = [entry for entry in self.answers if entry[1] == bank and entry[3] and asked <= entry[0] <= ended]
        if not own:
            return None
        last = own[-1][0]
        names_bank = [entry for entry in self.answers
                      if entry[4] and bank in (entry[1], entry[2]) and written <= entry[0] < last]
        after_ask = [entry for entry in names_bank if entry[0] > asked]
        # The end of the swap that held the bank when the command first asked
        holder_end = None
        for cycle, initiator, partner, _, ok in self.answers:
            if not ok or cycle > asked or bank not in (initiator, partner):
                continue
            ends = [end for end, holder, _ in self.releases if holder == initiator and end >= cycle]
            if not ends or ends[0] >= asked:
                holder_end = ends[0] if ends else None
        # How long the command held its own permit
        held = None
        if own[-1][4]:
            ends = [end for end, holder, _ in self.releases if holder == bank and end >= last]
            held = ends[0] - last if ends else None
        return {"bank": bank, "asked": asked, "answers": own, "granted": own[-1][4],
                "before_ask": len(names_bank) - len(after_ask), "after_ask": after_ask,
                "holder_end": holder_end, "last": last, "held": held}


@cocotb.test()
async def test_pin_bound_under_triggers(dut):
    """Pins and unpins of pages at bank 0 while triggered swaps keep naming bank 0.

    Cluster 0 reads 40 pages homed at banks 2 and 3, more than the counter
    entries of its own two banks, so their solo triggers keep swapping pages
    into bank 0 and back out, and cluster 1 reads pages homed at bank 0, so
    bank 0's own engine starts swaps too. Bank 1 is loaded with counter
    entries first, so bank 0 is the less loaded bank of cluster 0. Software
    meanwhile pins two cold pages of bank 0 in place and unpins them, one
    command at a time. Each command may wait for the swap that holds the bank
    when it arrives there, and for none after it: once a command has asked
    for its permit, no other swap may be granted a permit that names its
    bank, and at most one may be granted from the PIN_CMD write on. Every
    command must also end within its idle time plus the longest swap seen,
    plus a margin of 64 cycles for the arbiter's round and the status polls,
    and a pin of a page that a trigger has moved to another bank also
    within the time its own swap held the permit.
    """
    bench = await new_bench(dut, **QUIET)
    bench.model.pages.exact = False
    geometry = bench.geometry
    used = []
    await load_bank(bench, 1, 16, used)
    pinned = [fresh_page(bench, 0, used) for _ in range(2)]
    watch = PermitWatch(bench)

    # Idle times of a pin and an unpin in place
    idle = {}
    for unpin in (False, True):
        status, written, ended = await bench.pin(pinned[0], 0, unpin=unpin)
        if not status & regs.PIN_DONE:
            bench.fail(f"idle {'unpin' if unpin else 'pin'} of page {pinned[0]:#x} ended with {status:#x}")
        idle[unpin] = ended - written
    await bench.sync_maps(pinned)

    # Hot pages and their readers
    remote = [fresh_page(bench, 2 + index % 2, used) for index in range(40)]
    local = [fresh_page(bench, 0, used) for _ in range(8)]
    pools = {0: [page << 12 | line << 6 for page in remote for line in (0, 9, 33)],
             1: [page << 12 | line << 6 for page in local for line in (0, 9, 33)]}
    rng = random.Random(SEED + 7)

    def step():
        for index, core in enumerate(bench.cores):
            if rng.random() >= 0.3 or core.outstanding() >= 6:
                continue
            if rng.random() < 0.3:
                held = core.held_lines()
                if held:
                    core.evict(rng.choice(held) << 6)
                continue
            address = rng.choice(pools[index // 2])
            if core.can_start(address >> 6):
                core.load(address)

    await bench.reg_write(regs.RATE_CAP, 1)
    await bench.reg_write(regs.CTRL, CTRL_MIGRATE | CTRL_SOLO | CTRL_SCRUB)
    bench.traffic = step
    await bench.clk_cycles(1500)

    # The page maps change under the triggers, so each outcome is checked
    # against MAP_QUERY alone
    results = []
    for number in range(16):
        page = pinned[number % 2]
        for unpin in (False, True):
            what = f"{'unpin' if unpin else 'pin'} {number} of page {page:#x}"
            status, written, ended = await bench.pin(page, 0, unpin=unpin)
            answer = await bench.map_query(page)
            cause = (status >> regs.PIN_CAUSE_SHIFT) & 0xF
            if status & regs.PIN_DONE:
                if answer.pinned == unpin:
                    bench.fail(f"{what} ended with DONE, and MAP_QUERY answers pinned {answer.pinned}")
                if not unpin and answer.frame % geometry.num_banks != 0:
                    bench.fail(f"{what} ended with DONE in frame {answer.frame:#x}, not in bank 0")
            elif unpin or cause != regs.PIN_CAUSE_BUSY_BANK:
                bench.fail(f"{what} failed with cause {cause}")
            else:
                irq = await bench.reg_read(regs.IRQ_STATUS)
                if not irq >> regs.IRQ_PIN_FAILED & 1:
                    bench.fail(f"{what} failed, but IRQ_STATUS {irq:#x} lacks bit 6")
                await bench.reg_write(regs.IRQ_STATUS, 1 << regs.IRQ_PIN_FAILED)
            latency = ended - written
            longest = max(watch.swap_cycles, default=0)
            seen = watch.command(written, ended)
            results.append({"command": what, "status": status, "latency": latency, "longest_swap": longest,
                            "seen": seen and {key: seen[key] for key in ("bank", "before_ask", "granted", "held")},
                            "waited": seen and seen["last"] - seen["asked"],
                            "after_holder": seen and seen["granted"] and seen["holder_end"] is not None
                            and seen["last"] - seen["holder_end"]})
            if seen is None:
                bench.fail(f"{what} ended with status {status:#x} without asking for a permit")
            if seen["after_ask"]:
                bench.fail(f"{what}: bank {seen['bank']} asked for its permit at cycle {seen['asked']}, and "
                           f"these permits naming it were granted before its own answer at cycle {seen['last']}: "
                           f"{seen['after_ask']}")
            if seen["before_ask"] > 1:
                bench.fail(f"{what}: {seen['before_ask']} swaps naming bank {seen['bank']} were granted between "
                           f"the PIN_CMD write at cycle {written} and the command's permit request")
            if seen["granted"] and seen["holder_end"] is not None \
                    and seen["last"] - seen["holder_end"] > geometry.num_banks + 2:
                bench.fail(f"{what}: permit granted {seen['last'] - seen['holder_end']} cycles after the swap "
                           f"that held bank {seen['bank']} ended")
            # A pin of a page that a trigger has moved away runs a swap of its own
            own_swap = seen["held"] if seen["bank"] != 0 and seen["held"] is not None else 0
            bound = idle[unpin] + longest + own_swap + 64
            if latency > bound:
                bench.fail(f"{what} took {latency} cycles, past the bound of {bound} (idle {idle[unpin]}, "
                           f"longest swap {longest}, own swap {own_swap})")
            await bench.clk_cycles(rng.randrange(50, 400))

    bench.stop_traffic()
    await bench.reg_write(regs.CTRL, CTRL_SOLO | CTRL_SCRUB)
    await bench.migration_idle()
    await bench.sync_maps(used)
    triggered = sum(1 for entry in watch.answers if entry[4] and not entry[3])
    bench.log.info("pin bound under triggers: idle %s, triggered grants %d, longest swap %d, commands %s",
                   idle, triggered, max(watch.swap_cycles, default=0), json.dumps(results))
    if triggered < 20:
        bench.fail(f"only {triggered} triggered swaps were granted")
    if not any(entry["waited"] and entry["waited"] > 20 for entry in results):
        bench.fail("no command waited for a swap that held its bank")
    for page in pinned:
        await read_back(bench, 1, page, lines=1)
    await bench.drain()
    bench.finish("pin_bound_under_triggers")


# Migration pays off

PERF_CYCLES = int(os.environ.get("ZL2_PERF_CYCLES", "100000"))
PRIVATE_PAGES = 4
SHARED_PAGES = 8
PRIVATE_SHARE = 0.8


def perf_traffic(bench, rng, rate=0.3, stores=0.3, evictions=0.3, max_outstanding=8, hint_rate=0.0):
    """Private pages per core at random home banks plus a set shared by every core.

    With hint_rate above zero each core also sends TLB-fill hints for its own pages, at that
    rate per cycle, from a random stream of its own so that the accesses stay the same.
    """
    geometry = bench.geometry
    lines = range(0, 64, 4)
    private = []
    used = set()
    for _core in bench.cores:
        pages = []
        while len(pages) < PRIVATE_PAGES:
            page = page_in_bank(bench, rng.randrange(geometry.num_banks), rng.randrange(64) * geometry.page_sets)
            if page not in used:
                used.add(page)
                pages.append(page)
        private.append([page << 12 | line << 6 for page in pages for line in lines])
    shared = []
    while len(shared) < SHARED_PAGES:
        page = page_in_bank(bench, rng.randrange(geometry.num_banks), (64 + rng.randrange(64)) * geometry.page_sets)
        if page not in used:
            used.add(page)
            shared.append(page)
    shared_pages = shared
    shared = [page << 12 | line << 6 for page in shared for line in lines]
    hint_pages = [sorted({address >> 12 for address in own}) + shared_pages for own in private]
    hint_rng = random.Random(bench.seed + 1)

    def step():
        for index, core in enumerate(bench.cores):
            cluster = bench.clusters[index // 2]
            if hint_rate and cluster.hint is None and hint_rng.random() < hint_rate:
                cluster.hint = (index % 2, hint_rng.choice(hint_pages[index]))
            if rng.random() >= rate or core.outstanding() >= max_outstanding:
                continue
            choice = rng.random()
            if choice < evictions:
                held = core.held_lines()
                if held:
                    core.evict(rng.choice(held) << 6)
                continue
            pool = private[index] if rng.random() < PRIVATE_SHARE else shared
            address = rng.choice(pool)
            if not core.can_start(address >> 6):
                continue
            if choice < evictions + stores:
                core.store(address)
            else:
                core.load(address)

    bench.traffic = step
    return sorted(used)


async def count_refusals(dut, tally):
    """Swap permits answered without a grant, from the top's arbiter answer wires."""
    edge = RisingEdge(dut.clk)
    while True:
        await edge
        answered = int(dut.arb_rsp_valid.value)
        if answered:
            tally["refusals"] += bin(answered & ~int(dut.arb_rsp_ok.value)).count("1")


async def share_counters(bench):
    return {"local_hits": sum(await bank_counters(bench, regs.BANK_LOCAL_HITS)),
            "remote_hits": sum(await bank_counters(bench, regs.BANK_REMOTE_HITS)),
            "migrations": sum(await bank_counters(bench, regs.BANK_MIGRATIONS)) // 2,
            "cancels": sum(await bank_counters(bench, regs.BANK_CANCELS))}


def local_share(counters):
    hits = counters["local_hits"] + counters["remote_hits"]
    return counters["local_hits"] / hits if hits else 0.0


@cocotb.test()
async def test_local_share(dut):
    """Local share of L2 hits after the perf traffic, with migration as ZL2_MIGRATE says."""
    migrate = os.environ.get("ZL2_MIGRATE", "1") == "1"
    bench = await new_bench(dut, cycle_limit=PERF_CYCLES + 200000, request_age=50000, **QUIET)
    ctrl = CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB | (CTRL_MIGRATE if migrate else 0)
    await bench.reg_write(regs.CTRL, ctrl)
    if "ZL2_THRESH" in os.environ:
        await bench.reg_write(regs.THRESH, int(os.environ["ZL2_THRESH"], 0))
    if "ZL2_RATE_CAP" in os.environ:
        await bench.reg_write(regs.RATE_CAP, int(os.environ["ZL2_RATE_CAP"], 0))
    thresh = await bench.reg_read(regs.THRESH)
    rate_cap = await bench.reg_read(regs.RATE_CAP)
    tally = {"refusals": 0}
    cocotb.start_soon(count_refusals(dut, tally))
    rng = random.Random(SEED)
    start = bench.cycle
    wall = time.monotonic()
    perf_traffic(bench, rng, hint_rate=float(os.environ.get("ZL2_PERF_HINTS", "0")))

    # Counters at the half-way point too, for the share of the second half
    half = None
    while bench.cycle - start < PERF_CYCLES:
        await bench.clk_cycles(1000)
        if half is None and bench.cycle - start >= PERF_CYCLES // 2:
            half = await share_counters(bench)
    counters = await share_counters(bench)
    cycles = bench.cycle - start
    seconds = time.monotonic() - wall
    bench.stop_traffic()

    second_half = {key: counters[key] - half[key] for key in counters}
    figures = dict(counters, migration=migrate, cycles=cycles, local_share=local_share(counters),
                   second_half_share=local_share(second_half), refusals=tally["refusals"],
                   cycles_per_second=cycles / seconds, t1=thresh & 0x3F, t2=(thresh >> 8) & 0xFF,
                   rate_cap=rate_cap, hint_rate=float(os.environ.get("ZL2_PERF_HINTS", "0")))
    dut._log.info(f"local share {100 * figures['local_share']:.1f} percent, {figures}")
    out = os.environ.get("ZL2_OUT", ".")
    with open(os.path.join(out, f"local_share_{int(migrate)}.json"), "w") as handle:
        handle.write(json.dumps(figures, indent=1, sort_keys=True))
    if counters["local_hits"] + counters["remote_hits"] == 0:
        bench.fail("no L2 hits in the perf traffic")
    await bench.drain(limit=50000)
    bench.finish(f"local_share_{int(migrate)}")
