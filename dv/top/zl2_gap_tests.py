"""Top-level cocotb tests of inverse-table parity, cancel counts and single-domain resets."""

import os
import random

import cocotb

import cover_points
from bench import Bench
from maint import (Check, clear_error_log, counter, describe, expect_error_log, expect_irq, maint, maint_start,
                   maint_wait, prepare)
from model import registers as regs
from model.heat import CounterEntry
from swap_errors import BankRams, frame_set, wait_stream
from zl2_mig_tests import (cause_of, check_pin_outcome, far_bank, finish, flush_cores, forward_set_family,
                           is_done, line_address, log_pin)
from zl2_swap_error_tests import PLAIN, SwapCase, clear_causes, finish_case, read_counters, start_watch
from zl2_swap_error_tests import new_bench as swap_bench
from zl2_top_tests import address_set, page_in_bank, pages_of, record, scaled

SEED = int(os.environ.get("ZL2_SEED", "1"))

CTRL_MIGRATE = 1 << 0
CTRL_SOLO = 1 << 1
CTRL_SHARER = 1 << 2
CTRL_SCRUB = 1 << 3

QUIET = {"rdat_stall": 0.0, "rsp_stall": 0.0, "snp_stall": 0.0, "req_gap": 0.0, "wdat_gap": 0.0,
         "snoop_delay": 0, "data_delay": 0, "axi_stall": 0.0, "hints": 0.0}

BASE_INDEX = 900
SETTLE = 80


async def new_bench(dut, seed, **options):
    bench = Bench(dut, seed, **options)
    await bench.start()
    bench.model.history = []
    bench.model.trace = []
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    return bench


async def all_counters(bench, offset):
    return [await counter(bench, bank, offset) for bank in range(bench.geometry.num_banks)]


def compare(bench, what, name, before, after, expected):
    """Counter deltas per bank against the expected ones (banks not named must not move)."""
    for bank, (then, now) in enumerate(zip(before, after)):
        want = expected.get(bank, 0)
        if (now - then) & 0xFFFFFFFF != want:
            bench.fail(f"{what}: {name} of bank {bank} went from {then} to {now}, expected +{want}")


async def pin_with_inverse_row(bench, rams, page, dest):
    """Pin the page to dest and give its new frame and the rows of dest's inverse table the pin wrote."""
    before = rams.inverse_rows(dest)
    await bench.pin_checked(page, dest, expect="done")
    await bench.clk_cycles(24)
    frame = bench.model.pages.frame_of(page)
    rows = rams.changed_inverse_rows(dest, before)
    if not rows:
        bench.fail(f"pin of page {page:#x} into frame {frame:#x} wrote no row of bank {dest}'s inverse table, "
                   f"so the error cannot be placed")
    return frame, rows


# Set and way command on a frame whose inverse entry fails parity

@cocotb.test()
async def test_setway_inverse_parity(dut):
    """A clean by set and way of a moved page's line whose inverse entry fails parity: ERROR cause 3."""
    bench = await new_bench(dut, SEED, **QUIET)
    rams = BankRams(bench)
    geometry = bench.geometry
    page = page_in_bank(bench, 0, BASE_INDEX)
    dest = far_bank(bench, 0)
    bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    line = 9
    address = line_address(page, line)
    await prepare(bench, address, "l2_dirty", [1, 2, 3, 0])

    frame, rows = await pin_with_inverse_row(bench, rams, page, dest)
    set_index = frame_set(geometry, frame, line)
    way = rams.way_of(dest, set_index, frame)
    if way is None:
        bench.fail(f"line {address:#x} is not in set {set_index:#x} of bank {dest} after the pin")
    parity = await all_counters(bench, regs.BANK_PARITY)
    await clear_error_log(bench)
    await bench.reg_write(regs.IRQ_STATUS, regs.IRQ_BITS)
    rams.flip_inverse_rows(dest, rows)
    what = (f"clean by set and way (bank {dest}, set {set_index:#x}, way {way}) of dirty line {address:#x} "
            f"in frame {frame:#x}, inverse rows {rows} failing parity")
    bench.log.info("cycle %d: %s", bench.cycle, what)

    check = Check(bench, regs.MAINT_CLEAN, address >> 6, what)
    status = await maint(bench, regs.MAINT_CLEAN, setway=(dest, set_index, way))
    check.status(status, found="any", error_cause=regs.MAINT_CAUSE_REMAP_PARITY, written=False)
    if check.events():
        bench.fail(f"{what}: the command touched the line: {check.events()}")
    check.done()
    compare(bench, what, "BANK_PARITY", parity, await all_counters(bench, regs.BANK_PARITY), {dest: 1})
    await expect_irq(bench, [regs.IRQ_MAINT_DONE, regs.IRQ_REMAP_PARITY], what)
    await expect_error_log(bench, regs.IRQ_REMAP_PARITY, dest, None, what)

    # The line stays where it was, dirty, so memory still holds the old value
    if bench.memory_line(address) == bench.model.value(address >> 6):
        bench.fail(f"{what}: memory holds the line's latest value, so it was written back")
    await bench.drain()
    finish(bench, "gap_setway_inverse_parity")


# Inverse-table parity met by a swap

@cocotb.test()
async def test_inverse_parity_in_swap(dut):
    """The inverse entry of a moved page's frame fails parity as a pin of that page to a third bank
    starts: the swap is cancelled before the lock and the pin fails with cause 4 or 6."""
    bench = await new_bench(dut, SEED + 1, **QUIET)
    rams = BankRams(bench)
    geometry = bench.geometry
    page = page_in_bank(bench, 0, BASE_INDEX + 1)
    holder = far_bank(bench, 0)
    target = next(bank for bank in range(geometry.num_banks) if bank not in (0, holder))
    bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    for line in (2, 17):
        await prepare(bench, line_address(page, line), "l2_dirty", [1, 2, 3, 0])

    frame, rows = await pin_with_inverse_row(bench, rams, page, holder)
    await bench.pin_checked(page, holder, unpin=True, expect="done")
    await flush_cores(bench)
    parity = await all_counters(bench, regs.BANK_PARITY)
    cancels = await all_counters(bench, regs.BANK_CANCELS)
    migrations = await all_counters(bench, regs.BANK_MIGRATIONS)
    await clear_error_log(bench)
    await bench.reg_write(regs.IRQ_STATUS, regs.IRQ_BITS)
    what = (f"pin of page {page:#x} from frame {frame:#x} (bank {holder}) to bank {target}, inverse rows {rows} "
            f"of bank {holder} failing parity")

    await bench.pin_start(page, target)
    rams.flip_inverse_rows(holder, rows)
    status = await bench.pin_wait()
    log_pin(bench, page, target, status)
    await bench.drain()
    bench.log.info("cycle %d: %s ended with PIN_STATUS %#x", bench.cycle, what, status)
    if is_done(status) or cause_of(status) not in (regs.PIN_CAUSE_TABLE_FULL, regs.PIN_CAUSE_ERROR):
        bench.fail(f"{what}: PIN_STATUS {status:#x}, expected FAILED with cause 4 or 6")
    compare(bench, what, "BANK_PARITY", parity, await all_counters(bench, regs.BANK_PARITY), {holder: 1})
    compare(bench, what, "BANK_MIGRATIONS", migrations, await all_counters(bench, regs.BANK_MIGRATIONS), {})
    compare(bench, what, "BANK_CANCELS", cancels, await all_counters(bench, regs.BANK_CANCELS), {holder: 1})
    await expect_irq(bench, [regs.IRQ_REMAP_PARITY, regs.IRQ_PIN_FAILED], what)
    await expect_error_log(bench, regs.IRQ_REMAP_PARITY, holder, None, what)
    finish(bench, "gap_inverse_parity_in_swap")


# Forward entry failing parity before a pin

@cocotb.test()
async def test_remap_parity_at_pin_start(dut):
    """The forward entry of a moved page fails parity before a pin of it is written: the home finds the
    error as it reads the entry, and the pin fails with cause 6 before any swap asks for a permit."""
    bench = await new_bench(dut, SEED + 10, **QUIET)
    rams = BankRams(bench)
    geometry = bench.geometry
    home = 1
    page = page_in_bank(bench, home, BASE_INDEX + 50)
    holder = far_bank(bench, home)
    target = next(bank for bank in range(geometry.num_banks) if bank not in (home, holder))
    bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    await prepare(bench, line_address(page, 6), "l2_dirty", [1, 2, 3, 0])

    # Pinned away and unpinned, so the page keeps its forward entry at home
    await bench.pin_checked(page, holder, expect="done")
    await bench.pin_checked(page, holder, unpin=True, expect="done")
    await flush_cores(bench)
    parity = await all_counters(bench, regs.BANK_PARITY)
    cancels = await all_counters(bench, regs.BANK_CANCELS)
    migrations = await all_counters(bench, regs.BANK_MIGRATIONS)
    await clear_error_log(bench)
    await bench.reg_write(regs.IRQ_STATUS, regs.IRQ_BITS)
    frame = bench.model.pages.frame_of(page)
    what = (f"pin of page {page:#x} from frame {frame:#x} (bank {holder}) to bank {target}, its forward row at "
            f"bank {home} failing parity")

    rams.flip_forward_row(home, page)
    bench.model.pages.remap_errors.add(page)
    allowed = bench.model.pages.pin_outcomes(page, target)
    written = await bench.pin_start(page, target)
    status = await bench.pin_wait()
    log_pin(bench, page, target, status, written)
    bench.log.info("cycle %d: %s ended with PIN_STATUS %#x", bench.cycle, what, status)
    check_pin_outcome(bench, page, target, status, allowed)
    compare(bench, what, "BANK_PARITY", parity, await all_counters(bench, regs.BANK_PARITY), {home: 1})
    compare(bench, what, "BANK_MIGRATIONS", migrations, await all_counters(bench, regs.BANK_MIGRATIONS), {})
    compare(bench, what, "BANK_CANCELS", cancels, await all_counters(bench, regs.BANK_CANCELS),
            bench.model.pages.pin_cancels(page, cause_of(status)))
    await expect_irq(bench, [regs.IRQ_REMAP_PARITY, regs.IRQ_PIN_FAILED], what)
    await expect_error_log(bench, regs.IRQ_REMAP_PARITY, home, None, what)
    answer = await bench.map_query(page)
    if not answer.parity:
        bench.fail(f"{what}: MAP_QUERY of the page after the error answers without the parity flag")
    await bench.drain()
    finish(bench, "gap_remap_parity_at_pin_start")


# BANK_CANCELS

@cocotb.test()
async def test_cancel_refused_permit(dut):
    """Solo triggers refused by the rate cap count in BANK_CANCELS of the page's bank, one per trigger.

    A pin starts a swap, which the rate cap counts, and RATE_CAP is at its largest, so every trigger
    that follows within 65,535 cycles is refused its permit. The trigger rule (cluster 1 reads once,
    then cluster 0 reads again and again) fires first at cluster 0's read T1 + 1.
    """
    bench = await new_bench(dut, SEED + 2, **QUIET)
    home = 2
    t1 = 3
    pinned = page_in_bank(bench, 1, BASE_INDEX + 2)
    page = page_in_bank(bench, home, BASE_INDEX + 3)
    address = line_address(page, 4)
    await bench.reg_write(regs.RATE_CAP, 0xFFFF)
    await bench.reg_write(regs.THRESH, 255 << 8 | t1)
    await bench.reg_write(regs.CTRL, CTRL_MIGRATE | CTRL_SOLO | CTRL_SCRUB)
    await bench.pin_checked(pinned, far_bank(bench, 1), expect="done")
    start = bench.cycle
    cancels = await all_counters(bench, regs.BANK_CANCELS)
    migrations = await all_counters(bench, regs.BANK_MIGRATIONS)

    steps = []
    readers = [2] + [0] * (t1 + 2)
    for number, core in enumerate(readers):
        before = await counter(bench, home, regs.BANK_CANCELS)
        await bench.access(core, "load", address)
        await bench.access(core, "evict", address)
        await bench.clk_cycles(SETTLE)
        steps.append(await counter(bench, home, regs.BANK_CANCELS) - before)
    # Every trigger the entry fires is refused its permit and cancelled at the page's bank
    entry = CounterEntry(bench.geometry.num_clusters)
    expected = [int(entry.access(core // 2, bench.geometry.is_local(core, home), t1, 255) is not None)
                for core in readers]
    what = f"solo triggers of page {page:#x} at bank {home} within the rate cap after a pin"
    if steps != expected:
        bench.fail(f"{what}: BANK_CANCELS of bank {home} rose by {steps} over the reads {readers}, "
                   f"expected {expected}")
    if bench.cycle - start > 0xFFFF:
        bench.fail(f"{what}: the reads took {bench.cycle - start} cycles, beyond the rate cap")
    compare(bench, what, "BANK_CANCELS", cancels, await all_counters(bench, regs.BANK_CANCELS),
            {home: sum(expected)})
    compare(bench, what, "BANK_MIGRATIONS", migrations, await all_counters(bench, regs.BANK_MIGRATIONS), {})
    answer = await bench.map_query(page)
    bench.model.pages.check_answer(page, answer)
    await bench.reg_write(regs.CTRL, CTRL_SCRUB)
    await bench.read_back([address], core_index=3)
    await bench.drain()
    record("gap_cancel_refused_permit", {"steps": steps})
    finish(bench, "gap_cancel_refused_permit")


@cocotb.test()
async def test_cancel_failed_pin(dut):
    """A pin that finds no frame counts once in BANK_CANCELS of the bank that holds the page.

    Bank 0's counter set of 16 entries is given to 16 pages, all pinned in place (which counts
    nowhere), so a pin into bank 0 fails with cause 2 after its swap has asked for a permit.
    """
    bench = await new_bench(dut, SEED + 3, **QUIET)
    geometry = bench.geometry
    await bench.reg_write(regs.CTRL, CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB)
    fillers = [page_in_bank(bench, 0, (BASE_INDEX + 10 + k) * geometry.page_sets) for k in range(16)]
    for filler in fillers:
        await bench.access(1, "store", line_address(filler, 5))
        await bench.access(1, "evict", line_address(filler, 5))
    cancels = await all_counters(bench, regs.BANK_CANCELS)
    migrations = await all_counters(bench, regs.BANK_MIGRATIONS)
    for filler in fillers:
        await bench.pin_checked(filler, 0, expect="done")
    what = "16 pins in place at bank 0"
    compare(bench, what, "BANK_CANCELS", cancels, await all_counters(bench, regs.BANK_CANCELS), {})
    compare(bench, what, "BANK_MIGRATIONS", migrations, await all_counters(bench, regs.BANK_MIGRATIONS), {})

    page = page_in_bank(bench, 3, BASE_INDEX + 40)
    await bench.access(2, "store", line_address(page, 1))
    await bench.access(2, "evict", line_address(page, 1))
    what = f"pin of page {page:#x} (bank 3) into bank 0, every counter entry of which is pinned"
    allowed = bench.model.pages.pin_outcomes(page, 0, accessed=fillers + [page])
    if allowed != {regs.PIN_CAUSE_NO_FRAME}:
        bench.fail(f"{what}: the model predicts {sorted(allowed)}, so the case does not test a pin without a frame")
    status = await bench.pin_checked(page, 0, expect="failed")
    check_pin_outcome(bench, page, 0, status, allowed)
    compare(bench, what, "BANK_CANCELS", cancels, await all_counters(bench, regs.BANK_CANCELS),
            bench.model.pages.pin_cancels(page, cause_of(status)))
    compare(bench, what, "BANK_MIGRATIONS", migrations, await all_counters(bench, regs.BANK_MIGRATIONS), {})
    await bench.sync_maps(fillers + [page])
    await bench.read_back([line_address(filler, 5) for filler in fillers] + [line_address(page, 1)],
                          core_index=3)
    await bench.drain()
    finish(bench, "gap_cancel_failed_pin")


# Each reset alone, with swaps and maintenance running

RESET_CTRL = CTRL_MIGRATE | CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB
RESET_THRESH = 4 << 8 | 2
RESET_RATE_CAP = 48


async def busy_setup(bench):
    """Traffic with the triggers on, then a pin and a maintenance command started and left running."""
    addresses = address_set(bench, pages_per_bank=3, lines=(0, 1, 37, 63))
    pages = pages_of(addresses)
    for page in pages:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    bench.model.pages.exact = False
    await bench.reg_write(regs.THRESH, RESET_THRESH)
    await bench.reg_write(regs.RATE_CAP, RESET_RATE_CAP)
    await bench.reg_write(regs.CTRL, RESET_CTRL)
    bench.random_traffic(addresses, rate=0.3, stores=0.45, evictions=0.08)
    await bench.clk_cycles(scaled(600))
    rng = bench.rng
    page = rng.choice(pages)
    dest = far_bank(bench, bench.geometry.home_bank(page << 12))
    allowed = bench.model.pages.pin_causes(page, dest, busy=True)
    await bench.pin_start(page, dest)
    bench.model.maint_any = True
    victim = rng.choice(addresses)
    await maint_start(bench, regs.MAINT_FLUSH, address=victim)
    return addresses, pages, page, dest, allowed


async def first_request(bench, address):
    """A load presented while the port is held, which must be taken in the first cycle ready rises."""
    bench.options["req_gap"] = 0.0
    access = bench.cores[0].load(address)
    return access


def check_first_taken(bench, access, ready_cycle, what):
    request = access.request
    if request is None or request.accepted < 0:
        bench.fail(f"{what}: the load presented through the reset was never taken")
    elif request.accepted != ready_cycle:
        bench.fail(f"{what}: the load presented through the reset was taken at cycle {request.accepted}, "
                   f"expected {ready_cycle}, the first cycle the cluster ports were ready")


@cocotb.test()
async def test_clk_reset_alone(dut):
    """clk reset in mid-traffic with a pin, triggered swaps and a flush running: everything of the clk
    domain comes back at its reset state, and a load waiting at the port is taken at once after init."""
    bench = Bench(dut, SEED + 4, capacity=5)
    await bench.start()
    bench.model.history = []
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    addresses, pages, page, dest, _ = await busy_setup(bench)
    await bench.clk_cycles(bench.rng.randrange(10, 120))
    what = "clk reset alone in mid-traffic"

    bench.dut.rst_n.value = 0
    bench.stop_traffic()
    await bench.clk_cycles(4)
    for offset, name in ((regs.PIN_STATUS, "PIN_STATUS"), (regs.MAINT_STATUS, "MAINT_STATUS"),
                         (regs.bank_register(0, regs.BANK_MIGRATIONS), "BANK_MIGRATIONS")):
        value = await bench.reg_read(offset, error=True)
        if value:
            bench.fail(f"{what}: {name} read during the reset returned {value:#x}, expected 0 with PSLVERR")
    access = await first_request(bench, addresses[1])
    await bench.clk_cycles(4)
    bench.dut.rst_n.value = 1
    ready_cycle = await bench.wait_init()
    await bench.wait_access(access)
    check_first_taken(bench, access, ready_cycle, what)
    cover_points.sample_reset("clk_mid_traffic")
    bench.model.maint_any = False
    bench.options["req_gap"] = 0.2

    # Registers of the clk domain, counters, interrupts and page maps at their reset state
    for offset in (regs.CTRL, regs.THRESH, regs.RATE_CAP, regs.IRQ_ENABLE, regs.PIN_PAGE, regs.MAINT_ADDR_LO,
                   regs.MAINT_ADDR_HI):
        await bench.reg_check(offset)
    for offset, name in ((regs.PIN_STATUS, "PIN_STATUS"), (regs.MAINT_STATUS, "MAINT_STATUS"),
                         (regs.MAP_RESULT, "MAP_RESULT"), (regs.IRQ_STATUS, "IRQ_STATUS"),
                         (regs.ERR_INFO, "ERR_INFO")):
        value = await bench.reg_read(offset)
        if value:
            bench.fail(f"{what}: {name} {value:#x} after the reset, expected 0")
    status = await bench.reg_read(regs.STATUS)
    if status != 1:
        bench.fail(f"{what}: STATUS {status:#x} after init, expected INIT_DONE alone")
    for offset in regs.BANK_COUNTERS:
        values = await all_counters(bench, offset)
        # The first load may have been counted already
        if offset in (regs.BANK_MISSES, regs.BANK_LOCAL_HITS, regs.BANK_REMOTE_HITS):
            if sum(values) > 1:
                bench.fail(f"{what}: counter {offset:#x} reads {values} after the reset and one load")
        elif any(values):
            bench.fail(f"{what}: counter {offset:#x} reads {values} after the reset, expected 0")
    bench.model.pages.exact = True
    for moved in pages:
        bench.model.pages.check_answer(moved, await bench.map_query(moved))

    # Traffic again from the reset state, and every line reads back
    bench.random_traffic(addresses, rate=0.3, stores=0.45, evictions=0.08)
    await bench.clk_cycles(scaled(500))
    bench.stop_traffic()
    await bench.drain()
    await flush_cores(bench)
    await bench.read_back(addresses)
    await bench.drain()
    finish(bench, "gap_clk_reset_alone")


@cocotb.test()
async def test_pclk_reset_alone(dut):
    """pclk reset in mid-traffic, during an APB read, with a pin, triggered swaps and a flush running:
    the clk domain goes on untouched, and the APB access in the first cycle after presetn rises works."""
    bench = Bench(dut, SEED + 5, capacity=5)
    await bench.start()
    bench.model.history = []
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    addresses, pages, page, dest, allowed = await busy_setup(bench)
    await bench.clk_cycles(bench.rng.randrange(10, 120))
    what = "pclk reset alone in mid-traffic"

    counts = await all_counters(bench, regs.BANK_MIGRATIONS)
    bench.apb.read_nowait(regs.MAINT_STATUS)
    await bench.pclk_cycles(2)
    bench.dut.presetn.value = 0
    reset_start = bench.cycle
    await bench.pclk_cycles(1)
    bench.apb.clear()
    bench.apb._restart()
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
        getattr(bench.dut, f"s_apb_{name}").value = 0
    await bench.pclk_cycles(12)
    bench.dut.presetn.value = 1
    reset_end = bench.cycle
    cover_points.sample_reset("pclk_mid_access")

    # The first access after presetn reads a clk-domain register written before the reset
    thresh = await bench.reg_read(regs.THRESH)
    if thresh != RESET_THRESH:
        bench.fail(f"{what}: THRESH read in the first cycle after presetn gave {thresh:#x}, "
                   f"expected {RESET_THRESH:#x}")
    # The flush and the pin run to their end
    status = await maint_wait(bench, f"{what}: flush")
    if status & regs.MAINT_ERROR:
        bench.fail(f"{what}: the flush ended with {describe(status)}")
    bench.model.maint_any = False
    status = await bench.pin_wait()
    log_pin(bench, page, dest, status)
    if not is_done(status) and cause_of(status) not in allowed:
        bench.fail(f"{what}: the pin of page {page:#x} to bank {dest} ended with cause {cause_of(status)}, "
                   f"the model allows {sorted(allowed)}")
    answer = await bench.map_query(page)
    if is_done(status):
        bench.model.pages.pin_done(page, dest, answer)
    else:
        bench.model.pages.pin_failed(page, answer)
    irq = await bench.reg_read(regs.IRQ_STATUS)
    if not irq >> regs.IRQ_MAINT_DONE & 1:
        bench.fail(f"{what}: IRQ_STATUS {irq:#x} lacks bit 7 after the flush ended")
    for offset in (regs.CTRL, regs.RATE_CAP, regs.IRQ_ENABLE, regs.PIN_PAGE):
        await bench.reg_check(offset)
    migrations = await all_counters(bench, regs.BANK_MIGRATIONS)
    if any(now < then for now, then in zip(migrations, counts)):
        bench.fail(f"{what}: BANK_MIGRATIONS went from {counts} before the reset to {migrations}")
    requests = list(bench.model.history) + list(bench.model.requests.values())
    taken = sum(1 for request in requests if reset_start <= request.accepted <= reset_end)
    if not taken:
        bench.fail(f"{what}: no request was taken on the cluster ports during the {reset_end - reset_start} "
                   f"cycles of the reset")

    await bench.clk_cycles(scaled(300))
    bench.stop_traffic()
    await bench.reg_write(regs.CTRL, CTRL_SCRUB)
    await bench.drain()
    await flush_cores(bench)
    await bench.sync_maps(pages)
    await bench.read_back(addresses)
    await bench.drain()
    finish(bench, "gap_pclk_reset_alone")


# Port events after power-on and after a clk reset

PROBE_WARM = os.environ.get("ZL2_PROBE_WARM", "none")
PROBE_TRAFFIC = os.environ.get("ZL2_PROBE_TRAFFIC", "one_set")
PROBE_PRERESET = os.environ.get("ZL2_PROBE_PRERESET") == "1"
PROBE_BANK = 2


def probe_lines(bench, bank, line_in_page=7, count=20, first=0):
    """Lines of count pages that share one set of the bank."""
    stride = bench.geometry.page_sets
    return [page_in_bank(bench, bank, (BASE_INDEX + 100 + first + k) * stride) << 12 | line_in_page << 6
            for k in range(count)]


def port_events(bench):
    """Every port event since the trace was cleared, with its cycle counted from the first request taken.
    The count starts there because the traffic tasks of the two runs can start a cycle apart."""
    events = [(cycle, kind, line, core, op) for cycle, kind, line, core, op in bench.model.trace]
    events += [(request.accepted, "request", request.line, request.core, request.op)
               for request in bench.model.history]
    events += [(request.granted, "answer", request.line, request.core, request.op)
               for request in bench.model.history]
    first = min(event[0] for event in events if event[1] == "request")
    return sorted((event[0] - first,) + event[1:] for event in events)


async def probe_traffic(bench, lines):
    """Stores to every line but the last two, then loads of all, one at a time from core 0."""
    bench.model.trace = []
    bench.model.history = []
    for address in lines[:-2]:
        await bench.access(0, "store", address, bytes(64))
        await bench.access(0, "evict", address)
    for address in lines:
        await bench.access(0, "load", address)
        await bench.access(0, "evict", address)
    await bench.drain()
    return port_events(bench)


async def probe_script(bench, seed=7, count=24):
    """A fixed list of loads and stores per core over pages of every bank, all cores at once, every line
    dropped again at once."""
    rng = random.Random(seed)
    addresses = address_set(bench, pages_per_bank=2, lines=(0, 5, 33))
    scripts = [[(rng.choice(("load", "store")), rng.choice(addresses)) for _ in range(count)]
               for _ in bench.cores]
    bench.model.trace = []
    bench.model.history = []

    async def run(core, script):
        for kind, address in script:
            await bench.access(core, kind, address, bytes(64) if kind == "store" else None)
            await bench.access(core, "evict", address)

    tasks = [cocotb.start_soon(run(core, script)) for core, script in enumerate(scripts)]
    for task in tasks:
        await task
    await bench.drain()
    return port_events(bench)


async def probe_warm_up(bench, mode):
    if mode == "none":
        return
    if mode == "other_bank":
        await probe_traffic(bench, probe_lines(bench, PROBE_BANK + 1))
    elif mode == "other_set":
        await probe_traffic(bench, probe_lines(bench, PROBE_BANK, line_in_page=30))
    elif mode == "same_set_loads":
        for address in probe_lines(bench, PROBE_BANK, first=40):
            await bench.access(0, "load", address)
            await bench.access(0, "evict", address)
    elif mode == "remote_cluster":
        for address in probe_lines(bench, PROBE_BANK, line_in_page=30):
            await bench.access(6, "load", address)
            await bench.access(6, "evict", address)
    elif mode == "script":
        await probe_script(bench, seed=8)
    elif mode == "random":
        addresses = address_set(bench, pages_per_bank=2, lines=(0, 5, 33))
        bench.random_traffic(addresses, rate=0.3, stores=0.4, evictions=0.1)
        await bench.clk_cycles(1500)
        bench.stop_traffic()
        await bench.drain()
    elif mode == "hints":
        bench.options["hints"] = 0.3
        await bench.clk_cycles(1500)
        bench.options["hints"] = 0.0
    elif mode == "pin":
        page = page_in_bank(bench, 1, 0)
        await bench.pin_checked(page, 3, expect="done")
        await bench.pin_checked(page, 3, unpin=True, expect="done")
    elif mode == "counters":
        await bench.reg_write(regs.CTRL, CTRL_SOLO | CTRL_SHARER | CTRL_SCRUB)
        addresses = address_set(bench, pages_per_bank=2, lines=(0, 5, 33))
        for number, address in enumerate(addresses):
            core = number % len(bench.cores)
            await bench.access(core, "load", address)
            await bench.access(core, "evict", address)
    elif mode == "busy":
        # Backpressure, hints, triggered swaps and a pin, and then the quiet options again for the run
        parts = os.environ.get("ZL2_PROBE_BUSY", "stalls,axi,hints,triggers,pin").split(",")
        quiet = dict(bench.options)
        if "stalls" in parts:
            bench.options.update({"rdat_stall": 0.2, "rsp_stall": 0.2, "snp_stall": 0.2, "req_gap": 0.2,
                                  "wdat_gap": 0.2, "snoop_delay": 6, "data_delay": 3})
        if "hints" in parts:
            bench.options["hints"] = 0.02
        if "axi" in parts:
            for memory in bench.memories:
                memory.set_backpressure(bench.rng, 0.2)
        addresses = address_set(bench, pages_per_bank=2, lines=(0, 5, 33))
        bench.model.pages.exact = False
        if "triggers" in parts:
            await bench.reg_write(regs.THRESH, RESET_THRESH)
            await bench.reg_write(regs.RATE_CAP, RESET_RATE_CAP)
            await bench.reg_write(regs.CTRL, RESET_CTRL)
        bench.random_traffic(addresses, rate=0.3, stores=0.4, evictions=0.1)
        if "pin" in parts:
            await bench.pin_checked(page_in_bank(bench, 1, 0), 3)
        await bench.clk_cycles(3000)
        bench.stop_traffic()
        await bench.reg_write(regs.CTRL, CTRL_SCRUB)
        await bench.drain()
        if "idle" in parts:
            await bench.migration_idle()
        bench.options.update(quiet)
        # Clearing a pause generator leaves its channel as it last was, possibly paused for good
        for memory in bench.memories:
            memory.set_backpressure(bench.rng, 0.0)
            for channel in (memory.write_if.aw_channel, memory.write_if.w_channel, memory.write_if.b_channel,
                            memory.read_if.ar_channel, memory.read_if.r_channel):
                channel.pause = False
    else:
        raise ValueError(f"ZL2_PROBE_WARM {mode}")
    await flush_cores(bench)


@cocotb.test()
async def test_reset_repeats_power_on(dut):
    """The same quiet traffic straight after power-on and after a clk reset shows the same port events,
    because a clk reset clears all cache state. ZL2_PROBE_TRAFFIC chooses the traffic (one_set or
    script), ZL2_PROBE_WARM what runs between the two, and ZL2_PROBE_PRERESET=1 puts a clk reset
    before the first run as well."""
    bench = Bench(dut, SEED, capacity=64, **QUIET)
    await bench.start()
    lines = probe_lines(bench, PROBE_BANK)

    async def traffic(bench):
        if PROBE_TRAFFIC == "one_set":
            return await probe_traffic(bench, lines)
        return await probe_script(bench)

    if PROBE_PRERESET:
        await bench.clk_reset()
        await bench.wait_init()
    first = await traffic(bench)
    await flush_cores(bench)
    await probe_warm_up(bench, PROBE_WARM)
    await bench.clk_reset()
    await bench.wait_init()
    second = await traffic(bench)
    what = f"{PROBE_TRAFFIC} traffic after power-on and after a clk reset (warm-up {PROBE_WARM})"
    bench.log.info("%s: %d and %d events", what, len(first), len(second))
    for number, (expected, seen) in enumerate(zip(first, second)):
        if expected != seen:
            bench.log.info("after power-on: %s", first[max(0, number - 4):number + 12])
            bench.log.info("after the reset: %s", second[max(0, number - 4):number + 12])
            bench.fail(f"{what}: event {number} differs, expected {expected} as after power-on, seen {seen}")
            break
    else:
        if len(first) != len(second):
            bench.fail(f"{what}: {len(second)} events after the reset, {len(first)} after power-on")
    await bench.drain()
    finish(bench, f"gap_reset_repeats_power_on_{PROBE_TRAFFIC}_{PROBE_WARM}")


# A demand read that finds an uncorrectable error on a line of a page being swapped

@cocotb.test()
async def test_demand_read_uncorrectable_in_swap(dut):
    """A load of a dirty line of the page being pinned is parked during the swap. Two bits of the line
    are flipped in the destination once the line is installed there, so the parked load is the first
    read of it: it must come back with m_rdat_err, and the destination counts and logs the error."""
    bench = await swap_bench(dut, SEED + 6)
    rams = BankRams(bench)
    geometry = bench.geometry
    case = SwapCase(bench, 5, list(PLAIN), rich_fillers=False)
    await case.prepare()
    await clear_causes(bench)
    before = await read_counters(bench)
    line = case.class_line(case.page, "l2_dirty")
    address = line_address(case.page, line)
    reader = len(bench.cores) - 1
    placed = {}

    async def inject():
        own_task, partner_task = start_watch(bench, rams, case)
        partner_frame = await partner_task
        await own_task
        placed["load"] = bench.cores[reader].load(address)
        set_index = frame_set(geometry, partner_frame, line)
        start = bench.cycle
        # The partner's line of the set leaves either by an extraction, which empties its way, or by
        # an exchange, which writes the page's line into the same way at once
        if rams.way_of(case.dest, set_index, partner_frame) is not None:
            await wait_stream(bench, rams, case.dest, {partner_frame: line}, limit=6000)
        while rams.way_of(case.dest, set_index, partner_frame) is None:
            await bench.clk_cycles(1)
            if bench.cycle - start > 6000:
                bench.fail(f"line {address:#x} was never installed in set {set_index:#x} of bank {case.dest}")
                return partner_frame
        if placed["load"].done.is_set():
            bench.fail(f"the load of {address:#x} was answered before its line was installed at bank {case.dest}")
        rams.flip_data(case.dest, set_index, partner_frame, (3, 10))
        bench.model.poison(address >> 6, 2)
        placed["cycle"] = bench.cycle
        return partner_frame

    task = cocotb.start_soon(inject())
    await bench.pin_start(case.page, case.dest)
    status = await bench.pin_wait()
    log_pin(bench, case.page, case.dest, status)
    if not task.done():
        task.cancel()
        bench.fail(f"pin of page {case.page:#x} ended (PIN_STATUS {status:#x}) before the error was placed")
    partner_frame = task.result()
    what = f"load of dirty line {address:#x} parked while page {case.page:#x} moved to bank {case.dest}"
    if not is_done(status):
        bench.fail(f"{what}: PIN_STATUS {status:#x}, expected DONE")
    answer = await bench.map_query(case.page)
    bench.model.pages.pin_done(case.page, case.dest, answer)
    if answer.frame != partner_frame:
        bench.fail(f"{what}: the page took frame {answer.frame:#x}, but frame {partner_frame:#x} streamed")
    access = placed["load"]
    await bench.wait_access(access)
    if not access.err:
        bench.fail(f"{what}: the load came back without m_rdat_err after two bits of the line were flipped")
    await bench.drain()
    after = await read_counters(bench)
    for key, value in after.items():
        bank, offset = key
        want = before[key]
        if offset == regs.BANK_MIGRATIONS and bank in (case.source, case.dest):
            want += 1
        if offset == regs.BANK_ECC_UNCORRECTABLE and bank == case.dest:
            want += 1
        if value != want:
            bench.fail(f"{what}: counter {offset:#x} of bank {bank} went from {before[key]} to {value}, "
                       f"expected {want}")
    await expect_irq(bench, [regs.IRQ_ECC], what)
    await expect_error_log(bench, regs.IRQ_ECC, case.dest, address, what)

    # The line stays poisoned for every later reader
    again = await bench.access(0, "load", address)
    if not again.err:
        bench.fail(f"{what}: a later load of the poisoned line came back without m_rdat_err")
    await bench.drain()
    finish(bench, "gap_demand_read_uncorrectable_in_swap")


# Errors met by a one-bank homing swap

HOMING_LINES = {"corrected": 20, "uncorrectable_dirty": 26, "uncorrectable_clean": 32, "plain": 40}


async def one_bank_homing_setup(bench, seed_index):
    """A page of bank 0 that lives in another frame of bank 0, and seven pinned pages of its forward set.

    The page is pinned away, unpinned, pinned back to bank 0 and unpinned, so its own frame is left
    and its mapping stays. With the seven others pinned away the set is full, and the next pin into
    it is refused for table space with the page's mapping as the only victim that can be named.
    Its homing swap then exchanges two frames of bank 0.
    """
    family = forward_set_family(bench, 0, 9, first=20 + seed_index * 16)
    for page in family:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    page = family[0]
    away = far_bank(bench, 0)
    await bench.pin_checked(page, away, expect="done")
    await bench.pin_checked(page, away, unpin=True, expect="done")
    await bench.pin_checked(page, 0, expect="done")
    frame = bench.model.pages.frame_of(page)
    if frame == page:
        bench.fail(f"page {page:#x} pinned back to bank 0 took its own frame, so no one-bank homing swap "
                   f"can follow")
    await bench.pin_checked(page, 0, unpin=True, expect="done")
    await prepare(bench, line_address(page, 0), "l2_clean", [1, 2, 3, 0])
    for name, line in HOMING_LINES.items():
        state = "l2_clean" if name in ("uncorrectable_clean", "plain") else "l2_dirty"
        await prepare(bench, line_address(page, line), state, [1, 2, 3, 0])
    for number, other in enumerate(family[1:8]):
        await bench.pin_checked(other, 2 + number % 2, expect="done")
    await flush_cores(bench)
    return family, page, frame


async def homing_case(dut, seed, kind):
    bench = await swap_bench(dut, seed)
    rams = BankRams(bench)
    geometry = bench.geometry
    family, page, frame = await one_bank_homing_setup(bench, 0 if kind == "ecc" else 1)
    await clear_causes(bench)
    before = await read_counters(bench)
    status_before = [await counter(bench, bank, regs.BANK_STATUS) for bank in range(geometry.num_banks)]
    placed = {}

    async def inject():
        await wait_stream(bench, rams, 0, {frame: 0}, limit=20000)
        for name, line in HOMING_LINES.items():
            address = line_address(page, line)
            set_index = frame_set(geometry, frame, line)
            if kind == "ecc" and name != "plain":
                bits = (13,) if name == "corrected" else (3, 10)
                rams.flip_data(0, set_index, frame, tuple(((line * 5) % 8) * 72 + bit for bit in bits))
                placed[name] = address
                if name == "uncorrectable_dirty":
                    bench.model.poison(address >> 6, 2)
            elif kind == "tag" and name == "corrected":
                rams.flip_entry_bit(0, set_index, frame, rams.tag_bit())
                placed[name] = (address, set_index)
        bench.log.info("cycle %d: %s errors placed in frame %#x of bank 0: %s", bench.cycle, kind, frame, placed)

    task = cocotb.start_soon(inject())
    status = await bench.pin_checked(family[8], far_bank(bench, 0), expect="failed")
    what = f"one-bank homing swap of page {page:#x} from frame {frame:#x} with {kind} errors"
    if cause_of(status) != regs.PIN_CAUSE_TABLE_FULL:
        bench.fail(f"{what}: the pin into the full forward set failed with cause {cause_of(status)}, expected 4")
    start = bench.cycle
    while not task.done():
        await bench.clk_cycles(16)
        if bench.cycle - start > 20000:
            task.cancel()
            bench.fail(f"{what}: frame {frame:#x} never streamed after the refusal")
            return
    await bench.migration_idle()
    await bench.sync_maps(family)
    if bench.model.pages.frame_of(page) != page:
        bench.fail(f"{what}: page {page:#x} answers frame {bench.model.pages.frame_of(page):#x} after the homing "
                   f"swap, expected its own frame")

    after = await read_counters(bench)
    expected = {(0, regs.BANK_MIGRATIONS): 1}
    if kind == "ecc":
        expected[(0, regs.BANK_ECC_CORRECTED)] = 1
        expected[(0, regs.BANK_ECC_UNCORRECTABLE)] = 2
    else:
        expected[(0, regs.BANK_PARITY)] = 1
    for key, value in after.items():
        want = (before[key] + expected.get(key, 0)) & 0xFFFFFFFF
        if value != want:
            bench.fail(f"{what}: counter {key[1]:#x} of bank {key[0]} went from {before[key]} to {value}, "
                       f"expected {want}")
    if kind == "ecc":
        first = {placed["uncorrectable_dirty"], placed["uncorrectable_clean"]}
        await expect_irq(bench, [regs.IRQ_ECC], what)
        info = await bench.reg_read(regs.ERR_INFO)
        low = await bench.reg_read(regs.ERR_ADDR_LO)
        high = await bench.reg_read(regs.ERR_ADDR_HI)
        logged = (high & 0xFFF) << 32 | (low & ~63 & 0xFFFFFFFF)
        if info & 0x801F000F != 1 << 31 | regs.IRQ_ECC or logged not in first:
            bench.fail(f"{what}: ERR_INFO {info:#010x} ERR_ADDR {logged:#x}, expected cause 0 from bank 0 at "
                       f"one of {sorted(hex(a) for a in first)}")
        await clear_error_log(bench)

        # Reads: corrected data, the poisoned dirty line, and the clean line fetched again
        mark = len(bench.model.trace)
        access = await bench.access(3, "load", placed["uncorrectable_dirty"])
        if not access.err:
            bench.fail(f"{what}: the dirty line with two flipped bits reads back without m_rdat_err")
        access = await bench.access(3, "load", placed["uncorrectable_clean"])
        reads = [event for event in bench.model.trace[mark:] if event[1] == "read"
                 and event[2] == placed["uncorrectable_clean"] >> 6]
        if access.err or len(reads) != 1:
            bench.fail(f"{what}: the clean line with two flipped bits read back with error flag {access.err} "
                       f"after {len(reads)} AXI reads, expected no flag and one read")
        skip = {placed["uncorrectable_dirty"]}
    else:
        address, set_index = placed["corrected"]
        await expect_irq(bench, [regs.IRQ_TAG_PARITY], what)
        await expect_error_log(bench, regs.IRQ_TAG_PARITY, 0, None, what)
        status_after = [await counter(bench, bank, regs.BANK_STATUS) for bank in range(geometry.num_banks)]
        for bank, value in enumerate(status_after):
            if bool(value & 2) != (bank == 0) or status_before[bank] & 2:
                bench.fail(f"{what}: BANK_STATUS of bank {bank} went from {status_before[bank]:#x} to "
                           f"{value:#x}, expected a quarantined set in bank 0 only")
        bench.model.poison(address >> 6, 0)
        access = await bench.access(3, "load", address)
        if not access.err:
            bench.fail(f"{what}: a read of {address:#x} in the quarantined set came back without m_rdat_err")
        skip = {address}
    await flush_cores(bench)
    others = [line_address(page, line) for line in [0] + list(HOMING_LINES.values())]
    await bench.read_back([address for address in others if address not in skip], core_index=2)
    await bench.drain()
    finish(bench, f"gap_homing_{kind}")


@cocotb.test()
async def test_homing_swap_ecc(dut):
    """A corrected error and uncorrectable errors on a dirty and a clean line, met by a one-bank swap."""
    await homing_case(dut, SEED + 7, "ecc")


@cocotb.test()
async def test_homing_swap_tag_parity(dut):
    """A tag parity error on a line of the frame that a one-bank swap streams."""
    await homing_case(dut, SEED + 8, "tag")


@cocotb.test()
async def test_inverse_parity_after_lock(dut):
    """The inverse entry of the pinned page's frame fails parity once both frames stream. A swap always
    completes once both frames are locked, and the specification says no more about this error, so the
    test checks the completion, the partner page's new frame and the data of every other page."""
    bench = await swap_bench(dut, SEED + 9)
    rams = BankRams(bench)
    case = SwapCase(bench, 7, list(PLAIN), rich_fillers=False)
    await case.prepare()
    old, rows = await pin_with_inverse_row(bench, rams, case.page, case.third)
    await bench.pin_checked(case.page, case.third, unpin=True, expect="done")
    await flush_cores(bench)
    holder = case.third
    before = await read_counters(bench)
    await clear_causes(bench)
    case.marker[case.page] = 0
    if rams.way_of(holder, frame_set(bench.geometry, old, 0), old) is None:
        await bench.access(1, "load", line_address(case.page, 0))
        await bench.access(1, "evict", line_address(case.page, 0))

    async def inject():
        own_task, partner_task = start_watch(bench, rams, case)
        partner_frame = await partner_task
        await own_task
        rams.flip_inverse_rows(holder, rows)
        bench.log.info("cycle %d: inverse rows %s of bank %d flipped", bench.cycle, rows, holder)
        return partner_frame

    task = cocotb.start_soon(inject())
    bench.random_traffic(case.traffic, rate=0.1, evictions=0.0, max_outstanding=2)
    await bench.pin_start(case.page, case.dest)
    status = await bench.pin_wait()
    log_pin(bench, case.page, case.dest, status)
    bench.stop_traffic()
    await bench.drain()
    if not task.done():
        task.cancel()
        bench.fail(f"pin of page {case.page:#x} ended (PIN_STATUS {status:#x}) before its frames streamed")
        return
    partner_frame = task.result()
    what = (f"pin of page {case.page:#x} from frame {old:#x} (bank {holder}) to bank {case.dest} with its "
            f"inverse rows failing parity after the lock")
    if not is_done(status):
        bench.fail(f"{what}: PIN_STATUS {status:#x}, FAILED with cause {cause_of(status)}, expected DONE because "
                   f"a swap completes once both frames are locked")
    bench.model.pages.swap_frames(old, partner_frame)
    bench.model.pages.pins[case.page] = partner_frame
    answer = await bench.map_query(case.partner)
    if answer.frame != old or not answer.moved:
        bench.fail(f"{what}: partner page {case.partner:#x} answers frame {answer.frame:#x}, expected {old:#x}")
    answer = await bench.map_query(case.page)
    if answer.frame != partner_frame or not answer.pinned:
        bench.fail(f"{what}: the page answers frame {answer.frame:#x} (pinned {answer.pinned}), expected "
                   f"{partner_frame:#x} and pinned")

    # The error may be overwritten by the commit before anything reads it, and then it is never counted
    after = await read_counters(bench)
    found = after[(holder, regs.BANK_PARITY)] - before[(holder, regs.BANK_PARITY)]
    for key, value in after.items():
        bank, offset = key
        want = before[key] + (offset == regs.BANK_MIGRATIONS and bank in (holder, case.dest))
        if offset == regs.BANK_PARITY and bank == holder and found in (0, 1):
            continue
        if value != want:
            bench.fail(f"{what}: counter {offset:#x} of bank {bank} went from {before[key]} to {value}, "
                       f"expected {want}")
    bench.log.info("%s: BANK_PARITY of bank %d rose by %d", what, holder, found)
    await clear_causes(bench)
    # The partner now lives in the frame whose inverse rows were flipped, so its lines are not read
    skip = {line_address(case.partner, line) for line in case.lines.get(case.partner, [])}
    await finish_case(bench, case, what, skip=skip, sync=False)
    finish(bench, "gap_inverse_parity_after_lock")
