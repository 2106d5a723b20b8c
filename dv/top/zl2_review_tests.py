"""Top-level tests of design review cases that no other top-level test reaches."""

import itertools
import os

import cocotb
from cocotb.triggers import RisingEdge

from bench import Bench, bank_probes, pause_pattern
from maint import Check, describe, expect_irq, maint_start
from model import LINES_PER_PAGE, PHANTOM_BIT, I
from model import registers as regs
from model.geometry import WAYS
from swap_errors import BankRams
from zl2_latency_tests import SLOT_KINDS
from zl2_mig_tests import QUIET, SWAP_SERVICE_LIMIT, far_bank, finish, flush_cores, line_address, snapshot_states
from zl2_swap_error_tests import capture, judge_irq, judge_log
from zl2_top_tests import page_in_bank, record
from zl2_weak_tests import MoverPhases

SEED = int(os.environ.get("ZL2_SEED", "1"))

# Pages of these tests sit above those of the other top-level tests
BASE_INDEX = 2000

# Lock through the handoff at zero load, from the swap lock budget of the architecture description:
# MIG_LOCK to the partner 7, settle 8, 96 lane-E operations, last line and credit 25, unlock and handoff 8.
# It is planned at five hops, so the two-hop pair of the four-bank build has a margin.
ZERO_LOAD_LOCK_BUDGET = 7 + 8 + 96 + 25 + 8

# Requests a core keeps in flight while a test fills the cache
FILL_OUTSTANDING = 6


def phantom_frame(geometry, bank, way, page_set=0):
    """The frame that the counter table's frame choice names for an invalid entry."""
    return PHANTOM_BIT | way << (geometry.bank_bits + geometry.page_set_bits) | page_set << geometry.bank_bits | bank


def local_core(bank):
    """The first core of the cluster at the bank's stop."""
    return 2 * (bank // 2)


async def run_all(bench, jobs, limit=100000):
    """Start (core, kind, address) jobs as their cores allow, several at once, and wait for every one."""
    pending = list(jobs)
    started = []
    start = bench.cycle
    while pending:
        waiting = []
        for core_index, kind, address in pending:
            core = bench.cores[core_index]
            if core.outstanding() < FILL_OUTSTANDING and core.can_start(address >> 6):
                started.append(core.store(address) if kind == "store" else core.load(address))
            else:
                waiting.append((core_index, kind, address))
        pending = waiting
        await RisingEdge(bench.dut.clk)
        if bench.cycle - start > limit:
            bench.fail(f"{len(pending)} of {len(jobs)} accesses not started within {limit} cycles")
    for access in started:
        await bench.wait_access(access)
    return started


async def mixed_page(bench, page):
    """Every line of the page in the L2: in M, in E or S in an L1, dirty or clean in the L2 alone."""
    cores = len(bench.cores)
    lines = [line_address(page, line) for line in range(LINES_PER_PAGE)]
    for number, address in enumerate(lines):
        core = number % cores
        await bench.access(core, "store" if number % 4 < 2 else "load", address)
        if number % 2:
            await bench.access(core, "evict", address)
        if number % 8 == 6:
            await bench.access((core + 1) % cores, "load", address)
    return lines


async def migration_counts(bench):
    return [await bench.reg_read(regs.bank_register(bank, regs.BANK_MIGRATIONS))
            for bank in range(bench.geometry.num_banks)]


async def check_frames(bench, pages, what):
    """MAP_QUERY of every page must give the frame that the model holds it in."""
    model_pages = bench.model.pages
    for page in pages:
        answer = await bench.map_query(page)
        model_pages.check_answer(page, answer)
        if answer.frame != model_pages.frame_of(page):
            bench.fail(f"{what}: MAP_QUERY of page {page:#x} gives frame {answer.frame:#x}, expected "
                       f"{model_pages.frame_of(page):#x}")


def check_migrations(bench, what, before, after, moves):
    for bank, count in enumerate(after):
        want = before[bank] + moves.get(bank, 0)
        if count != want:
            bench.fail(f"{what}: BANK_MIGRATIONS of bank {bank} went from {before[bank]} to {count}, expected {want}")


# A phantom frame named again after its counter entry left, while it still holds a page

@cocotb.test()
async def test_r11_phantom_frame_reused(dut):
    """Page A is pinned into the destination's phantom frame of way 0 and unpinned. With every other
    counter entry pinned, an access to page G takes way 0 from A's frame, and G then leaves the bank, so
    way 0 is invalid while the phantom frame still holds A. A pin of page B into the destination must name
    that frame again, and the swap must move A into B's old frame with its data and L1 copies."""
    bench = Bench(dut, SEED, capacity=32, **QUIET)
    await bench.start()
    bench.model.history = []
    geometry = bench.geometry
    source = 0
    dest = far_bank(bench, source)
    third = next(bank for bank in range(geometry.num_banks) if bank not in (source, dest))
    page_a = page_in_bank(bench, source, BASE_INDEX)
    page_b = page_in_bank(bench, source, BASE_INDEX + 1)
    page_g = page_in_bank(bench, dest, BASE_INDEX + 2)
    pinned = [page_in_bank(bench, dest, BASE_INDEX + 3 + k) for k in range(WAYS - 1)]
    for page in (page_a, page_b, page_g):
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    reused = phantom_frame(geometry, dest, 0)
    what = f"pin of page {page_b:#x} into phantom frame {reused:#x} of bank {dest}, which holds page {page_a:#x}"
    lines_a = await mixed_page(bench, page_a)
    lines_b = await mixed_page(bench, page_b)
    migrations = await migration_counts(bench)

    # A into the phantom frame of way 0, then every other way pinned
    await bench.pin_checked(page_a, dest, expect="done")
    if bench.model.pages.frame_of(page_a) != reused:
        bench.fail(f"pin of page {page_a:#x} into an empty counter table of bank {dest} took frame "
                   f"{bench.model.pages.frame_of(page_a):#x}, expected the phantom frame of way 0 ({reused:#x})")
    for page in pinned:
        await bench.pin_checked(page, dest, expect="done")
    await bench.pin_checked(page_a, dest, unpin=True, expect="done")

    # G takes way 0, the only unpinned entry, and carries it to another bank
    g_line = line_address(page_g, 7)
    await bench.access(local_core(dest), "store", g_line)
    await bench.access(local_core(dest), "evict", g_line)
    await bench.pin_checked(page_g, third, expect="done")
    await check_frames(bench, [page_a, page_g], f"{what}, before the pin")
    if bench.model.pages.occupant_of(reused) != page_a:
        bench.fail(f"{what}: the model lost page {page_a:#x} from frame {reused:#x} before the pin")

    # B names the frame again, and A must move to B's old frame
    states = snapshot_states(bench, [address >> 6 for address in lines_a + lines_b])
    old_frame = bench.model.pages.frame_of(page_b)
    await bench.pin_checked(page_b, dest, expect="done")
    taken = bench.model.pages.frame_of(page_b)
    bench.log.info("%s: B took frame %#x, A now in %#x", what, taken, bench.model.pages.frame_of(page_a))
    if taken != reused:
        bench.fail(f"{what}: the pin took frame {taken:#x}, so the frame choice did not name the phantom frame "
                   f"of the invalid way 0 and the case was not reached")
    if bench.model.pages.frame_of(page_a) != old_frame:
        bench.fail(f"{what}: the model moved page {page_a:#x} to {bench.model.pages.frame_of(page_a):#x}, "
                   f"expected B's old frame {old_frame:#x}")
    await check_frames(bench, [page_a, page_b, page_g] + pinned, what)
    after = snapshot_states(bench, [address >> 6 for address in lines_a + lines_b])
    changed = {key: (states[key], after[key]) for key in states if states[key] != after[key]}
    if changed:
        bench.fail(f"{what}: L1 states changed across the swap: {changed}")

    # Every line of both pages from every core, then from memory's side
    cores = len(bench.cores)
    for number, address in enumerate(lines_a + lines_b):
        core = (number + 1) % cores
        if bench.cores[core].state(address >> 6) == I:
            await bench.access(core, "load", address)
    for number, address in enumerate(lines_a[::3] + lines_b[::3]):
        await bench.access((number + 2) % cores, "store", address)
    await flush_cores(bench)
    await bench.read_back(lines_a + lines_b + [g_line])
    await bench.drain()
    check_migrations(bench, what, migrations, await migration_counts(bench),
                     {source: 2, dest: 3, third: 1})
    seen = await capture(bench)
    judge_irq(bench, seen, [], what)
    judge_log(bench, seen, what)
    record("r11_phantom_frame_reused", {"frame": reused, "a_frame": bench.model.pages.frame_of(page_a),
                                        "pins": bench.pin_log})
    finish(bench, "review_r11")


# Lock time of a swap into a phantom frame of a bank whose every set is full

PARKED_LOADS = 16


async def loads_at_lock(bench, phases, bank, lines, result):
    """Once the bank locks, one load of each line from a core that does not hold it."""
    await phases.wait_for(bank, "lock")
    cores = len(bench.cores)
    jobs = []
    for number, address in enumerate(lines):
        for step in range(cores):
            core = (number + step) % cores
            if bench.cores[core].state(address >> 6) == I:
                jobs.append((core, "load", address))
                break
    result["issued"] = bench.cycle
    result["accesses"] = await run_all(bench, jobs)


@cocotb.test()
async def test_r2_warm_phantom_lock(dut):
    """Every counter entry of the destination is pinned and every set is full of lines of 16 other pages.
    One pinned page then leaves, so the frame choice names a phantom frame, and a page of 64 lines is pinned
    into it. The 64 victims must be taken before the lock, so the lock time must stay within the zero-load
    budget and every load to the page taken as the source locks must be served within 300 cycles."""
    bench = Bench(dut, SEED + 10, capacity=8, **QUIET)
    await bench.start()
    bench.model.history = []
    bench.model.trace = []
    geometry = bench.geometry
    rams = BankRams(bench)
    cores = len(bench.cores)
    source = 0
    dest = far_bank(bench, source)
    third = next(bank for bank in range(geometry.num_banks) if bank not in (source, dest))
    pinned = [page_in_bank(bench, dest, BASE_INDEX + 100 + k) for k in range(WAYS)]
    fillers = [page_in_bank(bench, dest, BASE_INDEX + 120 + k) for k in range(WAYS)]
    page = page_in_bank(bench, source, BASE_INDEX + 140)
    for each in fillers + [page]:
        bench.memories[each & 1].write(each << 12, bench.rng.randbytes(4096))

    # Every counter entry pinned, so the fill below is not counted and takes no entry
    for each in pinned:
        await bench.pin_checked(each, dest, expect="done")
    filler_lines = [line_address(each, line) for each in fillers for line in range(LINES_PER_PAGE)]
    jobs = [(number % cores, "store" if number % 3 == 0 else "load", address)
            for number, address in enumerate(filler_lines)]
    await run_all(bench, jobs)
    await flush_cores(bench)
    evicted = [event for event in bench.model.trace if event[1] == "write"]
    full = [set_index for set_index in range(geometry.sets) if not rams.invalid_ways(dest, set_index)]
    if evicted or len(full) != geometry.sets:
        bench.fail(f"bank {dest} is not warm: {len(full)} of {geometry.sets} sets full, {len(evicted)} lines "
                   f"written to memory while {len(filler_lines)} lines filled its {geometry.sets * WAYS} ways")

    # The first pinned page leaves, and its counter entry with it
    await bench.pin_checked(pinned[0], dest, unpin=True, expect="done")
    await bench.pin_checked(pinned[0], third, expect="done")
    target = phantom_frame(geometry, dest, 0)
    lines = await mixed_page(bench, page)
    migrations = await migration_counts(bench)
    what = f"pin of page {page:#x} from bank {source} into phantom frame {target:#x} of warm bank {dest}"

    # Pin, with loads of the page from the source's lock on
    phases = MoverPhases(bench, (source, dest))
    probes = {bank: bank_probes(bench, bank, ("lock_valid",)) for bank in (source, dest)}
    parked = {}
    free_lines = [address for address in lines if all(core.state(address >> 6) == I for core in bench.cores)]
    task = cocotb.start_soon(loads_at_lock(bench, phases, source, free_lines[:PARKED_LOADS], parked))
    written = await bench.pin_start(page, dest)
    status = await bench.pin_wait()
    phases.stop()
    if not status & regs.PIN_DONE:
        bench.fail(f"{what}: PIN_STATUS {status:#x}, expected DONE")
    answer = await bench.map_query(page)
    bench.model.pages.pin_done(page, dest, answer)
    bench.pin_log.append({"page": page, "bank": dest, "unpin": False, "status": status, "written": written,
                          "ended": bench.cycle, "moved": True})
    if answer.frame != target:
        bench.fail(f"{what}: the page took frame {answer.frame:#x}, so the phantom frame of the invalid way was "
                   f"not named and the case was not reached")
    await task
    if any(int(probe["lock_valid"].value) for probe in probes.values()):
        bench.fail(f"{what}: a lock is still set after PIN_STATUS showed DONE")

    # Lock time, reservations ahead of the lock, and the parked loads
    events = {bank: phases.events[bank] for bank in (source, dest)}
    for bank in (source, dest):
        for name in ("reserve_done", "lock", "unlock"):
            if name not in events[bank]:
                bench.fail(f"{what}: bank {bank} shows no {name} of its line mover")
    lock = min(events[bank]["lock"] for bank in (source, dest))
    unlock = max(events[bank]["unlock"] for bank in (source, dest))
    if events[dest]["reserve_done"] > events[dest]["lock"]:
        bench.fail(f"{what}: bank {dest} ended its reservations at cycle {events[dest]['reserve_done']}, after its "
                   f"lock at {events[dest]['lock']}")
    times = [access.request.granted - access.request.accepted for access in parked["accesses"]]
    figures = {"lock": lock, "unlock": unlock, "lock_time": unlock - lock, "budget": ZERO_LOAD_LOCK_BUDGET,
               "events": events, "service": times}
    record("r2_warm_phantom_lock", figures)
    bench.log.info("%s: lock time %d cycles (budget %d), loads served in %s cycles", what, unlock - lock,
                   ZERO_LOAD_LOCK_BUDGET, times)
    late = [time for time in times if time > SWAP_SERVICE_LIMIT]
    if len(times) != PARKED_LOADS or late:
        bench.fail(f"{what}: {len(times)} loads to the page, {len(late)} of them served after more than "
                   f"{SWAP_SERVICE_LIMIT} cycles, the longest {max(times, default=None)}")
    if unlock - lock > ZERO_LOAD_LOCK_BUDGET:
        bench.fail(f"{what}: the frames were locked for {unlock - lock} cycles (cycle {lock} to {unlock}), past "
                   f"the zero-load budget of {ZERO_LOAD_LOCK_BUDGET}")

    # One victim per set, every line back with its data
    kept = sum(1 for set_index in range(geometry.sets) for each in fillers
               if rams.way_of(dest, set_index, bench.model.pages.frame_of(each)) is not None)
    if kept != len(filler_lines) - geometry.sets:
        bench.fail(f"{what}: {len(filler_lines) - kept} filler lines left bank {dest}, expected one per set "
                   f"({geometry.sets})")
    check_migrations(bench, what, migrations, await migration_counts(bench), {source: 1, dest: 1})
    await flush_cores(bench)
    await bench.read_back(lines + filler_lines[::7])
    await bench.drain()
    seen = await capture(bench)
    judge_irq(bench, seen, [], what)
    judge_log(bench, seen, what)
    finish(bench, "review_r2")


# A maintenance command refused for a full park buffer while it heads the tracker queue

TRACKER_ENTRIES = 16
PARK_ENTRIES = 16
# Lines in page: the swapped page's line whose eviction holds the lock, the lines of the other sets whose
# evictions take the bridge's two slots for the bank first, the misses' set, the command's line, the parked
# loads
HELD_LINE = 5
SLOT_LINES = (9, 10, 11)
MISS_LINE = 30
COMMAND_LINE = 12
PARKED_LINES = range(32, 32 + PARK_ENTRIES)
WAITING_LOADS = 4
# Cycles for which the lock is kept after the read data is released
LOCK_HOLD = 1500
# Cycles after the pin's end within which the command must end
MAINT_LIMIT = 4000


def hold_writes(bench, index, hold):
    """Stop or restart the AW and W channels of one memory."""
    memory = bench.memories[index]
    for channel in (memory.write_if.aw_channel, memory.write_if.w_channel):
        if hold:
            channel.set_pause_generator(itertools.repeat(True))
        elif bench.options["axi_stall"] > 0:
            channel.set_pause_generator(pause_pattern(bench.rng, bench.options["axi_stall"]))
        else:
            # Clearing the generator leaves the channel paused at its last value
            channel.clear_pause_generator()
            channel.pause = False


class SlotWatch:
    """Maintenance picks of one bank's request slots, requests moved to its park buffer, and its lock."""

    NAMES = ("pick_slot", "slot_flit", "park_valid", "park_ready", "lock_valid")

    def __init__(self, bench, bank):
        self.bench = bench
        self.handle = bank_probes(bench, bank, self.NAMES)
        self.op_lsb = len(self.handle["slot_flit"]) - 19
        self.maint_picks = []
        self.parked = []
        self.lock_changes = []
        self.locked = 0
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        handle = self.handle
        while self.running:
            await RisingEdge(self.bench.dut.clk)
            cycle = self.bench.cycle
            if int(handle["pick_slot"].value):
                op = (int(handle["slot_flit"].value) >> self.op_lsb) & 0x1F
                if SLOT_KINDS.get(op) == "maintenance":
                    self.maint_picks.append(cycle)
            if int(handle["park_valid"].value) and int(handle["park_ready"].value):
                self.parked.append(cycle)
            lock = int(handle["lock_valid"].value)
            if lock != self.locked:
                self.lock_changes.append((cycle, lock))
                self.locked = lock

    def stop(self):
        self.running = False


async def wait_until(bench, condition, limit, what):
    start = bench.cycle
    while not condition():
        await RisingEdge(bench.dut.clk)
        if bench.cycle - start > limit:
            bench.fail(f"{what} within {limit} cycles")
            return False
    return True


@cocotb.test()
async def test_f1_refused_head_of_tracker_queue(dut):
    """A clean of a dirty line takes a ticket of the tracker queue of the page's bank while 16 misses hold
    every tracker entry. The page is then pinned away, its lock held by an eviction entry whose write cannot
    leave, and 16 loads of the page fill the park buffer. When the misses' data is released, the clean is
    sent back for the full park buffer. Its turn must end there, so loads of other pages that wait behind
    it must be served while the lock stays, within 300 cycles of the release."""
    bench = Bench(dut, SEED + 20, capacity=24, **QUIET)
    await bench.start()
    bench.model.history = []
    bench.model.trace = []
    rams = BankRams(bench)
    cores = len(bench.cores)
    bank = 0
    dest = far_bank(bench, bank)
    bridge = 0
    page = page_in_bank(bench, bank, BASE_INDEX + 200)
    fillers = [page_in_bank(bench, bank, BASE_INDEX + 201 + k) for k in range(WAYS)]
    slot_evictor, held_evictor = (page_in_bank(bench, bank, BASE_INDEX + 217 + k) for k in range(2))
    missing = [page_in_bank(bench, bank, BASE_INDEX + 220 + k) for k in range(TRACKER_ENTRIES)]
    for each in [page] + fillers + [slot_evictor, held_evictor] + missing:
        if each & 1 != bridge:
            bench.fail(f"page {each:#x} of bank {bank} does not use bridge {bridge}")
        bench.memories[bridge].write(each << 12, bench.rng.randbytes(4096))
    held = line_address(page, HELD_LINE)
    command_line = line_address(page, COMMAND_LINE)
    parked_lines = [line_address(page, line) for line in PARKED_LINES]
    what = f"clean of {command_line:#x} heading the tracker queue of bank {bank} while page {page:#x} is locked"

    # Dirty lines in the L2 alone, filled in way order so that the first line of each set is its victim
    async def dirty(address, core):
        await bench.access(core, "store", address)
        await bench.access(core, "evict", address)

    await dirty(held, 0)
    for number, each in enumerate(fillers[:WAYS - 1]):
        await dirty(line_address(each, HELD_LINE), number % cores)
    for line in SLOT_LINES:
        for number, each in enumerate(fillers):
            await dirty(line_address(each, line), number % cores)
    await dirty(command_line, 1)
    for number, address in enumerate(parked_lines):
        await bench.access(number % cores, "load", address)
        await bench.access(number % cores, "evict", address)

    # Writes to memory stop. The first victims take the bridge's two slots for the bank, so the eviction
    # entry of the line of the page is never acknowledged and holds the drain of its frame.
    hold_writes(bench, bridge, True)
    for line in SLOT_LINES:
        await bench.access(2, "load", line_address(slot_evictor, line))
    await bench.access(3, "load", line_address(held_evictor, HELD_LINE))
    gone = {f"victim of set {line}": rams.way_of(bank, line, fillers[0]) for line in SLOT_LINES}
    gone["held line"] = rams.way_of(bank, HELD_LINE, page)
    if any(way is not None for way in gone.values()):
        bench.fail(f"{what}: the victims did not leave bank {bank} as planned, ways still holding them: {gone}")

    # Every tracker entry held by a miss whose data waits
    bench.hold_read_data()
    mark = len(bench.model.trace)
    misses = [bench.cores[number % cores].load(line_address(each, MISS_LINE)) for number, each in enumerate(missing)]
    await wait_until(bench, lambda: sum(1 for event in bench.model.trace[mark:] if event[1] == "read")
                     >= TRACKER_ENTRIES, 2000, f"{what}: {TRACKER_ENTRIES} memory reads not seen")

    # The clean finds the tracker full and takes the first ticket
    watch = SlotWatch(bench, bank)
    partner_watch = SlotWatch(bench, dest)
    check = Check(bench, regs.MAINT_CLEAN, command_line >> 6, what)
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_MAINT_DONE)
    issued = await maint_start(bench, regs.MAINT_CLEAN, address=command_line)
    await wait_until(bench, lambda: watch.maint_picks, 500, f"{what}: the clean was not picked by bank {bank}")
    await bench.clk_cycles(40)

    # The pin locks the page, and 16 loads of it fill the park buffer
    phases = MoverPhases(bench, (bank, dest))
    written = await bench.pin_start(page, dest)
    lock = await phases.wait_for(bank, "lock")
    loads = [bench.cores[number % cores].load(address) for number, address in enumerate(parked_lines)]
    await wait_until(bench, lambda: len(watch.parked) >= PARK_ENTRIES, 1000,
                     f"{what}: {PARK_ENTRIES} loads of the page not moved to the park buffer (only "
                     f"{len(watch.parked)})")
    full_at = bench.cycle

    # Loads of other pages of the bank, which hit and wait behind the clean
    waiting_lines = [line_address(each, SLOT_LINES[0]) for each in fillers[1:1 + WAITING_LOADS]]
    waiting = [bench.cores[number % cores].load(address) for number, address in enumerate(waiting_lines)]
    await bench.clk_cycles(200)
    early = [access.request.granted for access in waiting if access.done.is_set()]
    picks_before = len(watch.maint_picks)
    released = bench.cycle
    bench.release_read_data()
    await wait_until(bench, lambda: all(access.done.is_set() for access in waiting) or
                     bench.cycle - released >= LOCK_HOLD, LOCK_HOLD + 10, f"{what}: stuck")
    await bench.clk_cycles(max(0, released + LOCK_HOLD - bench.cycle))
    still_locked = watch.locked
    answered = [access.request.granted if access.done.is_set() else None for access in waiting]
    refusals = [cycle for cycle in watch.maint_picks[picks_before:]]
    hold_writes(bench, bridge, False)

    # The pin and the command end once the write leaves
    status = await bench.pin_wait()
    phases.stop()
    if not status & regs.PIN_DONE:
        bench.fail(f"{what}: PIN_STATUS {status:#x}, expected DONE")
    bench.model.pages.pin_done(page, dest, await bench.map_query(page))
    bench.pin_log.append({"page": page, "bank": dest, "unpin": False, "status": status, "written": written,
                          "ended": bench.cycle, "moved": True})
    for access in loads + misses + waiting:
        await bench.wait_access(access)
    figures = {"issued": issued, "lock": lock, "park_full": full_at, "released": released,
               "pin_ended": bench.cycle, "answered_before_release": early,
               "answered": [None if cycle is None else cycle - released for cycle in answered]}
    record("f1_refused_head", figures)
    bench.log.info("%s: %s", what, figures)
    start = bench.cycle
    maint_status = await bench.reg_read(regs.MAINT_STATUS)
    while maint_status & regs.MAINT_BUSY and bench.cycle - start < MAINT_LIMIT:
        maint_status = await bench.reg_read(regs.MAINT_STATUS)
    watch.stop()
    partner_watch.stop()
    figures.update({"maint_picks": watch.maint_picks, "partner_maint_picks": partner_watch.maint_picks,
                    "lock_changes": watch.lock_changes, "maint_status": describe(maint_status),
                    "maint_polled_to": bench.cycle})
    record("f1_refused_head", figures)
    if maint_status & regs.MAINT_BUSY or not maint_status & (regs.MAINT_DONE | regs.MAINT_ERROR):
        bench.fail(f"{what}: MAINT_STATUS {describe(maint_status)} {MAINT_LIMIT} cycles after the pin ended at "
                   f"cycle {figures['pin_ended']}, with the last pick of the clean at bank {bank} at cycle "
                   f"{watch.maint_picks[-1] if watch.maint_picks else None} and at bank {dest} at "
                   f"{partner_watch.maint_picks[-1] if partner_watch.maint_picks else None}")

    # The case: the clean passed the pipeline after the release, with the park buffer full and the lock set
    if not still_locked or not refusals:
        bench.fail(f"{what}: case not reached, lock held to the end {bool(still_locked)}, clean picked after the "
                   f"release at cycles {refusals}")
    late = [(address, cycle) for address, cycle in zip(waiting_lines, answered)
            if cycle is None or cycle - released > SWAP_SERVICE_LIMIT]
    if late:
        listing = ", ".join(f"{address:#x} " + ("unanswered" if cycle is None else f"at +{cycle - released}")
                            for address, cycle in late)
        bench.fail(f"{what}: loads of other pages waiting behind the refused clean were not served within "
                   f"{SWAP_SERVICE_LIMIT} cycles of the release while the lock stayed {LOCK_HOLD} cycles: {listing}")

    check.status(maint_status)
    check.snoops(keep=True)
    check.memory_holds_latest()
    check.done()
    await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
    await bench.drain()
    await flush_cores(bench)
    await bench.read_back([held, command_line] + parked_lines + waiting_lines
                          + [line_address(each, MISS_LINE) for each in missing])
    await bench.drain()
    finish(bench, "review_f1")
