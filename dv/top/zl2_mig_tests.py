"""Top-level cocotb tests of pins, swaps and page maps, checked against the reference model."""

import itertools
import os

import cocotb
from cocotb.triggers import RisingEdge

import cover_points
from bench import Bench
from model import LINES_PER_PAGE, PHANTOM_BIT
from model import registers as regs
from zl2_top_tests import address_set, page_in_bank, pages_of, record, scaled

SEED = int(os.environ.get("ZL2_SEED", "1"))
SEEDS = [int(seed) for seed in os.environ.get("ZL2_SEEDS", str(SEED)).split(",")]
MIGRATION_SEEDS = [int(seed) for seed in os.environ.get("ZL2_MIGRATION_SEEDS", str(SEED)).split(",")]

CTRL_SCRUB = 1 << 3

SWAP_SERVICE_LIMIT = 300
OTHER_PAGE_GAIN_LIMIT = 8

QUIET = {"rdat_stall": 0.0, "rsp_stall": 0.0, "snp_stall": 0.0, "req_gap": 0.0, "wdat_gap": 0.0,
         "snoop_delay": 0, "data_delay": 0, "axi_stall": 0.0, "hints": 0.0}


def finish(bench, name):
    """Sample the pin outcomes of the test, then write coverage and raise the first model error."""
    cover_points.sample_pins(bench.pin_log)
    bench.finish(name)


def log_pin(bench, page, bank, status, written=-1):
    """Enter a pin that a test ran through pin_start and pin_wait in the bench's pin log."""
    bench.pin_log.append({"page": page, "bank": bank, "unpin": False, "status": status, "written": written,
                          "ended": bench.cycle, "moved": is_done(status)})


async def new_bench(dut, seed=SEED, pages=(), **options):
    bench = Bench(dut, seed, **options)
    await bench.start(memory_pages=pages)
    bench.model.history = []
    return bench


def cause_of(status):
    return (status >> regs.PIN_CAUSE_SHIFT) & 0xF


def is_done(status):
    return bool(status & regs.PIN_DONE)


def line_address(page, line):
    return page << 12 | line << 6


def far_bank(bench, bank):
    """A bank at the stop farthest from the given bank's stop."""
    geometry = bench.geometry
    stop = geometry.bank_stop(bank)
    return max(range(geometry.num_banks), key=lambda other: (geometry.hops(stop, geometry.bank_stop(other)), -other))


async def pin_until_done(bench, page, bank, attempts=4):
    """Pin, and after a refusal for table space or a busy bank wait for the homing swap and try again."""
    for _ in range(attempts):
        status = await bench.pin_checked(page, bank)
        if is_done(status):
            return status
        if cause_of(status) not in (regs.PIN_CAUSE_TABLE_FULL, regs.PIN_CAUSE_BUSY_BANK):
            bench.fail(f"pin of page {page:#x} to bank {bank} failed with cause {cause_of(status)}")
        await bench.migration_idle()
    bench.fail(f"pin of page {page:#x} to bank {bank} still refused after {attempts} tries: livelock")
    return status


async def bank_counters(bench, offset):
    return [await bench.reg_read(regs.bank_register(bank, offset)) for bank in range(bench.geometry.num_banks)]


def service_times(bench, pages, start, end):
    """Port service times of completed requests to the pages taken between start and end."""
    pages = set(pages)
    times = []
    for request in bench.model.history:
        if request.line >> 6 in pages and start <= request.accepted <= end and request.granted >= 0:
            times.append(request.granted - request.accepted)
    return times


def check_service(bench, what, times, limit=SWAP_SERVICE_LIMIT):
    late = [time for time in times if time > limit]
    if late:
        bench.fail(f"{what}: {len(late)} of {len(times)} requests to a page being swapped took more than "
                   f"{limit} cycles from the port handshake to the answer, the longest {max(times)}")


async def flush_cores(bench):
    for core in bench.cores:
        for line in list(core.held_lines()):
            core.evict(line << 6)
    await bench.drain()


async def touch_all(bench, addresses, stores=True):
    """Read every line from every core, then store to each from every core in turn."""
    cores = len(bench.cores)
    for core in range(cores):
        for address in addresses:
            await bench.access(core, "load", address)
    if stores:
        for number, address in enumerate(addresses):
            for step in range(cores):
                await bench.access((number + step) % cores, "store", address)


def snapshot_states(bench, lines):
    return {(core.core, line): core.state(line) for core in bench.cores for line in lines}


# Directed pins

@cocotb.test()
async def test_pin_directed(dut):
    bench = await new_bench(dut, capacity=16)
    geometry = bench.geometry
    home = 0
    far = far_bank(bench, home)
    page = page_in_bank(bench, home, 5)
    bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    address = [line_address(page, line) for line in range(LINES_PER_PAGE)]
    migrations = await bank_counters(bench, regs.BANK_MIGRATIONS)

    # Every MESI state in several L1s, dirty and clean lines in the L2 alone
    await bench.access(0, "store", address[0])
    await bench.access(1, "load", address[1])
    for core in (1, 2, 3):
        await bench.access(core % len(bench.cores), "load", address[2])
    await bench.access(2 % len(bench.cores), "store", address[3])
    await bench.access(2 % len(bench.cores), "evict", address[3])
    await bench.access(3 % len(bench.cores), "load", address[4])
    await bench.access(3 % len(bench.cores), "evict", address[4])
    await bench.access(0, "store", address[5])
    await bench.access(1, "load", address[5])
    await bench.access(3 % len(bench.cores), "store", address[6])
    await bench.access(2 % len(bench.cores), "store", address[6])
    await bench.access(1, "store", address[7])
    await bench.access(1, "load", address[8])
    touched = address[:9]
    lines = [a >> 6 for a in address]
    before = snapshot_states(bench, lines)
    held = {(core.core, line): bytes(core.lines[line]) for core in bench.cores for line in core.lines
            if line in lines}

    # Pin to the far bank: L1 copies keep their state and data
    await bench.pin_checked(page, far, expect="done")
    after = snapshot_states(bench, lines)
    changed = {key: (before[key], after[key]) for key in before if before[key] != after[key]}
    if changed:
        bench.fail(f"pin of page {page:#x} changed L1 states the cores can see: {changed}")
    for (core, line), data in held.items():
        bench.model.local_load(core, line, data)

    # Every core reads and writes the moved page
    await touch_all(bench, touched + address[9:12])

    # Pin back while pinned elsewhere fails, then unpin and pin back
    status = await bench.pin_checked(page, home, expect="failed")
    if cause_of(status) != regs.PIN_CAUSE_PINNED:
        bench.fail(f"pin of page {page:#x}, pinned to bank {far}, to bank {home}: cause {cause_of(status)}, "
                   f"expected {regs.PIN_CAUSE_PINNED} (pinned elsewhere)")
    if bench.model.pages.is_pinned(page):
        await bench.pin_checked(page, far, unpin=True, expect="done")
    await bench.pin_checked(page, home, expect="done")
    await touch_all(bench, touched)
    await bench.pin_checked(page, home, unpin=True, expect="done")

    # Pin to the bank that already holds the page only sets the bit
    frame = bench.model.pages.frame_of(page)
    await bench.pin_checked(page, bench.model.pages.bank_of_frame(frame), expect="done")
    if bench.model.pages.frame_of(page) != frame:
        bench.fail(f"pin of page {page:#x} to the bank holding it moved it from {frame:#x}")
    await touch_all(bench, touched, stores=False)
    await bench.pin_checked(page, home, unpin=True, expect="done")

    await flush_cores(bench)
    await bench.sync_maps([page])
    await bench.read_back(touched + address[9:12])
    await bench.drain()
    after_counts = await bank_counters(bench, regs.BANK_MIGRATIONS)
    for bank in (home, far):
        if after_counts[bank] - migrations[bank] < 2:
            bench.fail(f"BANK_MIGRATIONS of bank {bank} rose by {after_counts[bank] - migrations[bank]} "
                       f"over two swaps between banks {home} and {far}")
    status = await bench.reg_read(regs.STATUS)
    if status & regs.STATUS_MIGRATING:
        bench.fail(f"STATUS {status:#x} shows a migration running after every pin has ended")
    record("pin_directed", {"build": geometry.parameters(), "pins": bench.pin_log,
                            "migrations": [a - b for a, b in zip(after_counts, migrations)],
                            "notes": bench.model.pages.notes})
    finish(bench, "pin_directed")


@cocotb.test()
async def test_pin_same_bank_and_busy(dut):
    bench = await new_bench(dut, SEED + 1, capacity=8)
    geometry = bench.geometry
    pages = [page_in_bank(bench, bank, 90 + k) for bank in range(geometry.num_banks) for k in range(3)]
    for page in pages:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    addresses = [line_address(page, line) for page in pages for line in (0, 9, 50)]

    # A pin in place sets the bit and moves nothing
    page = pages[0]
    await bench.access(1, "store", addresses[0])
    await bench.pin_checked(page, geometry.home_bank(page << 12), expect="done")
    if bench.model.pages.frame_of(page) != page:
        bench.fail(f"pin of page {page:#x} to its own home moved it")
    await bench.pin_checked(page, 0, unpin=True, expect="done")

    # A second command while the first is busy completes with PSLVERR
    target = pages[1]
    far = far_bank(bench, geometry.home_bank(target << 12))
    await bench.pin_start(target, far)
    await bench.reg_write(regs.PIN_CMD, far, error=True)
    status = await bench.pin_wait()
    if not is_done(status):
        bench.fail(f"first pin of page {target:#x} failed (cause {cause_of(status)}) after a refused second command")
    answer = await bench.map_query(target)
    bench.model.pages.pin_done(target, far, answer)
    await bench.pin_checked(target, far, unpin=True, expect="done")

    # Pins while trigger migrations run in the same banks: any outcome, nothing lost
    bench.model.pages.exact = False
    await bench.reg_write(regs.THRESH, 0x0201)
    await bench.reg_write(regs.RATE_CAP, 1)
    await bench.reg_write(regs.CTRL, 0x7)
    remote = [core for core in range(len(bench.cores)) if core // 2 != 0]
    local_addresses = [a for a in addresses if geometry.home_bank(a) in (0, 1)]
    bench.random_traffic(local_addresses, cores=remote, rate=0.5, stores=0.3, evictions=0.1)
    causes = {}
    for attempt in range(scaled(10)):
        page = pages[bench.rng.randrange(len(pages))]
        if bench.model.pages.is_pinned(page):
            status = await bench.pin_checked(page, 0, unpin=True)
        else:
            status = await bench.pin_checked(page, 2 + attempt % (geometry.num_banks - 2))
        key = "done" if is_done(status) else f"cause{cause_of(status)}"
        causes[key] = causes.get(key, 0) + 1
    bench.stop_traffic()
    await bench.reg_write(regs.CTRL, 0x6)
    await bench.drain()
    await flush_cores(bench)
    await bench.sync_maps(pages)
    await bench.read_back(addresses)
    await bench.drain()
    migrations = await bank_counters(bench, regs.BANK_MIGRATIONS)
    cancels = await bank_counters(bench, regs.BANK_CANCELS)
    bench.log.info("pin outcomes beside trigger migrations: %s, migrations %s, cancels %s", causes,
                   migrations, cancels)
    record("pin_same_bank_and_busy", {"build": geometry.parameters(), "outcomes": causes,
                                      "migrations": migrations, "cancels": cancels,
                                      "busy_bank_reached": causes.get(f"cause{regs.PIN_CAUSE_BUSY_BANK}", 0) > 0})
    finish(bench, "pin_same_bank_and_busy")


@cocotb.test()
async def test_pin_in_place(dut):
    bench = Bench(dut, SEED + 13, capacity=5)
    geometry = bench.geometry
    addresses = address_set(bench, pages_per_bank=3)
    pages = pages_of(addresses)
    await bench.start(memory_pages=pages)
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_PIN_FAILED)
    bench.random_traffic(addresses, rate=0.3, stores=0.45, evictions=0.08)
    for number, page in enumerate(pages[::2]):
        home = geometry.home_bank(page << 12)
        other = (home + 1 + number % (geometry.num_banks - 1)) % geometry.num_banks

        # In place: the bit is set and nothing moves
        if number % 2:
            await bench.pin_start(page, home)
            await bench.reg_write(regs.PIN_CMD, other, error=True)
            status = await bench.pin_wait()
            if not is_done(status):
                bench.fail(f"pin of page {page:#x} in place failed with cause {cause_of(status)}")
            bench.model.pages.pin_done(page, home, await bench.map_query(page))
        else:
            await bench.pin_checked(page, home, expect="done")
        if bench.model.pages.frame_of(page) != page:
            bench.fail(f"pin of page {page:#x} to its own bank moved it")

        # Elsewhere while pinned: cause 3, the page stays, irq follows IRQ_ENABLE
        if number == 0:
            status, _, _ = await bench.pin(page, other)
            bench.model.pages.pin_failed(page, await bench.map_query(page))
            irq = await bench.reg_read(regs.IRQ_STATUS)
            if is_done(status) or not irq >> regs.IRQ_PIN_FAILED & 1 or not int(dut.irq.value):
                bench.fail(f"failed pin: PIN_STATUS {status:#x}, IRQ_STATUS {irq:#x}, irq {int(dut.irq.value)}, "
                           f"expected FAILED, bit 6 and irq high")
            await bench.reg_write(regs.IRQ_STATUS, 1 << regs.IRQ_PIN_FAILED)
            await bench.clk_cycles(8)
            if int(dut.irq.value):
                bench.fail("irq still high after IRQ_STATUS bit 6 was cleared")
        else:
            status = await bench.pin_checked(page, other, expect="failed")
        if cause_of(status) != regs.PIN_CAUSE_PINNED:
            bench.fail(f"pin of page {page:#x}, pinned to bank {home}, to bank {other}: cause "
                       f"{cause_of(status)}, expected {regs.PIN_CAUSE_PINNED}")
        if bench.model.pages.is_pinned(page):
            await bench.pin_checked(page, home, unpin=True, expect="done")
        answer = await bench.map_query(page)
        bench.model.pages.check_answer(page, answer)
    await bench.clk_cycles(200)
    migrations = await bank_counters(bench, regs.BANK_MIGRATIONS)
    if any(migrations):
        bench.fail(f"BANK_MIGRATIONS {migrations} after pins that only set the bit, with migration disabled")

    # A pin to another bank cut by a clk reset, then a pin in place and every line from memory
    page = pages[1]
    home = geometry.home_bank(page << 12)
    await clk_reset_during_pin(bench, page, far_bank(bench, home), bench.rng.randrange(10, 250), pages)
    await bench.pin_checked(page, home, expect="done")
    await bench.pin_checked(page, home, unpin=True, expect="done")
    await bench.clk_cycles(200)
    bench.stop_traffic()
    await bench.drain()
    await flush_cores(bench)
    await bench.sync_maps(pages)
    await bench.read_back(addresses)
    await bench.drain()
    record("pin_in_place", {"build": geometry.parameters(), "pins": len(bench.pin_log),
                            "notes": bench.model.pages.notes})
    finish(bench, "pin_in_place")


@cocotb.test()
async def test_partial_frame(dut):
    bench = await new_bench(dut, SEED + 2, capacity=24)
    geometry = bench.geometry
    dest = far_bank(bench, 0)
    other = (dest + 1) % geometry.num_banks
    page_a = page_in_bank(bench, 0, 120)
    page_b = page_in_bank(bench, 1, 121)
    for page in (page_a, page_b):
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    half_a = [line_address(page_a, line) for line in range(0, LINES_PER_PAGE, 2)]
    half_b = [line_address(page_b, line) for line in range(1, LINES_PER_PAGE, 3)]
    cores = len(bench.cores)

    async def stir(addresses, step):
        for number, address in enumerate(addresses):
            core = (number + step) % cores
            await bench.access(core, "store" if (number + step) % 3 == 0 else "load", address)
        for number, address in enumerate(addresses[::4]):
            await bench.access((number + step + 1) % cores, "evict", address)

    # Frames half full of each page, in different lines
    await stir(half_a, 0)
    await stir(half_b, 1)
    await bench.pin_checked(page_a, dest, expect="done")
    await stir(half_a + half_b, 2)
    await bench.pin_checked(page_b, dest, expect="done")
    await stir(half_b + half_a, 3)

    # A back home, B elsewhere
    await bench.pin_checked(page_a, dest, unpin=True, expect="done")
    await bench.pin_checked(page_a, 0, expect="done")
    await stir(half_a + half_b, 4)
    await bench.pin_checked(page_b, dest, unpin=True, expect="done")
    await bench.pin_checked(page_b, other, expect="done")
    await stir(half_b + half_a, 5)
    whole = [line_address(page, line) for page in (page_a, page_b) for line in range(LINES_PER_PAGE)]
    await flush_cores(bench)
    await bench.sync_maps([page_a, page_b])
    await bench.read_back(whole, core_index=cores - 1)
    await bench.drain()
    finish(bench, "partial_frame")


@cocotb.test()
async def test_swap_into_occupied_frame(dut):
    """A pin lands in a frame that holds part of another page's lines.

    At 64 KiB a bank has one counter set of 16 ways. Once 16 pages of the
    destination have entries, frame choice names the LRU one of them, so the
    pinned page takes a real frame and that frame's page moves to the pinned
    page's old frame. Both pages have lines in the L2 only, in L1s in every
    state, and absent.
    """
    bench = await new_bench(dut, SEED + 14, capacity=24)
    geometry = bench.geometry
    dest = far_bank(bench, 0)
    near = [core for core in range(len(bench.cores)) if core // 2 == dest // 2]
    cores = len(bench.cores)
    fillers = [page_in_bank(bench, dest, 500 + k) for k in range(16)]
    movers = [page_in_bank(bench, 0, 520 + k) for k in range(2)]
    for page in fillers + movers:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))

    # Lines in M and in S or E in an L1, dirty and clean in the L2 alone
    async def partial(page, step, count):
        lines = [line_address(page, (step * 7 + 13 * k) % LINES_PER_PAGE) for k in range(count)]
        for number, address in enumerate(lines):
            core = near[number % len(near)] if page in fillers else (number + step) % cores
            await bench.access(core, "store" if number % 2 == 0 else "load", address)
            if number % 4 >= 2:
                await bench.access(core, "evict", address)
        return lines

    touched = {}
    for step, page in enumerate(fillers):
        touched[page] = await partial(page, step, 4)
    outcomes = []
    for number, mover in enumerate(movers):
        touched[mover] = await partial(mover, number, 8)
        lines = [address >> 6 for page in fillers + [mover] for address in touched[page]]
        before = snapshot_states(bench, lines)
        old = bench.model.pages.frame_of(mover)
        await bench.pin_checked(mover, dest, expect="done")
        frame = bench.model.pages.frame_of(mover)
        displaced = bench.model.pages.occupant_of(old)
        if frame & PHANTOM_BIT or frame not in fillers:
            bench.fail(f"pin of page {mover:#x} into bank {dest}, whose 16 counter entries are all valid, took "
                       f"frame {frame:#x}, expected the frame of one of the 16 pages there")
        after = snapshot_states(bench, lines)
        changed = {key: (before[key], after[key]) for key in before if before[key] != after[key]}
        if changed:
            bench.fail(f"swap of page {mover:#x} with page {displaced:#x} changed L1 states: {changed}")
        await bench.sync_maps(fillers + movers)
        outcomes.append({"page": mover, "frame": frame, "displaced": displaced})

        # Every core reads and writes both pages in their new frames
        both = touched[mover] + touched[displaced]
        for step, address in enumerate(both):
            await bench.access((step + number) % cores, "store" if step % 5 == 0 else "load", address)
    for mover in movers:
        await bench.pin_checked(mover, dest, unpin=True, expect="done")
    await flush_cores(bench)
    await bench.sync_maps(fillers + movers)
    await bench.read_back([address for lines in touched.values() for address in lines], core_index=cores - 1)
    await bench.drain()
    record("swap_into_occupied_frame", {"build": geometry.parameters(), "swaps": outcomes})
    finish(bench, "swap_into_occupied_frame")


# Corner cases of the requirements

@cocotb.test()
async def test_refill_after_move(dut):
    bench = await new_bench(dut, SEED + 3, capacity=8, **QUIET)
    geometry = bench.geometry
    dest = far_bank(bench, 0)
    outcomes = []
    for variant in range(scaled(6)):
        page = page_in_bank(bench, variant % 2, 140 + variant)
        address = line_address(page, 5 + variant)
        memory = bench.memories[page & 1]
        memory.write(address, bench.rng.randbytes(64))
        reads = sum(monitor.reads for monitor in bench.axi)

        # Hold the read data of the line's bridge, then miss
        memory.read_if.r_channel.set_pause_generator(itertools.repeat(True))
        first = bench.cores[1].store(address) if variant % 3 == 1 else bench.cores[1].load(address)
        second = bench.cores[2 % len(bench.cores)].load(address) if variant % 3 == 2 else None
        start = bench.cycle
        while first.request is None or not first.request.miss:
            await RisingEdge(dut.clk)
            if bench.cycle - start > 2000:
                bench.fail(f"miss of {address:#x} reached no AXI read within 2000 cycles")

        # Pin the page away while memory holds the answer back
        await bench.pin_start(page, dest)
        finished = None
        while bench.cycle - start < 2500:
            status = await bench.reg_read(regs.PIN_STATUS)
            if not status & regs.PIN_BUSY:
                finished = bench.cycle
                break
        if first.done.is_set():
            bench.fail(f"miss of {address:#x} completed while its AXI read data was held")
        # Clearing the generator leaves the channel paused, so release it too
        memory.read_if.r_channel.clear_pause_generator()
        memory.read_if.r_channel.pause = False
        await bench.wait_access(first)
        if second is not None:
            await bench.wait_access(second)
        status = await bench.pin_wait()
        if not is_done(status):
            bench.fail(f"pin of page {page:#x} with a miss outstanding failed with cause {cause_of(status)}")
        answer = await bench.map_query(page)
        bench.model.pages.pin_done(page, dest, answer)
        line_reads = sum(monitor.reads for monitor in bench.axi) - reads
        if line_reads != 1:
            bench.fail(f"miss of {address:#x} across a move of its page made {line_reads} AXI reads, expected 1")

        # The fill must be in the page's new frame: another core hits
        await bench.access(3 % len(bench.cores), "load", address)
        if sum(monitor.reads for monitor in bench.axi) - reads != 1:
            bench.fail(f"read of {address:#x} after the refill and the move went to memory")
        outcomes.append({"page": page, "pin_before_data": finished is not None})
        await bench.pin_checked(page, dest, unpin=True, expect="done")
        await flush_cores(bench)
    await bench.sync_maps()
    record("refill_after_move", {"build": geometry.parameters(), "variants": outcomes})
    finish(bench, "refill_after_move")


@cocotb.test()
async def test_writeback_races_transfer(dut):
    bench = await new_bench(dut, SEED + 4, capacity=12)
    geometry = bench.geometry
    delays = [-40, -10, 0, 3, 8, 15, 25, 40, 60, 80, 110, 140, 180, 230, 300]
    delays = delays[:scaled(len(delays))]
    cores = len(bench.cores)
    checked = []
    for number, delay in enumerate(delays):
        home = number % geometry.num_banks
        dest = far_bank(bench, home)
        page = page_in_bank(bench, home, 160 + number)
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
        dirty = [line_address(page, line) for line in range(number % 4, 64, 9)]
        for address in dirty:
            await bench.access(0, "store", address)
        await bench.access(1, "load", line_address(page, 63))
        if delay < 0:
            evictions = [bench.cores[0].evict(address) for address in dirty]
            await bench.clk_cycles(-delay)
            await bench.pin_start(page, dest)
        else:
            await bench.pin_start(page, dest)
            await bench.clk_cycles(delay)
            evictions = [bench.cores[0].evict(address) for address in dirty]
        for eviction in evictions:
            await bench.wait_access(eviction)
        status = await bench.pin_wait()
        answer = await bench.map_query(page)
        if is_done(status):
            bench.model.pages.pin_done(page, dest, answer)
            await bench.pin_checked(page, dest, unpin=True, expect="done")
        else:
            bench.model.pages.pin_failed(page, answer)
            bench.fail(f"pin of page {page:#x} racing a writeback failed with cause {cause_of(status)}")
        for step, address in enumerate(dirty):
            await bench.access(1 + step % (cores - 1), "load", address)
        checked.append(delay)
    await flush_cores(bench)
    await bench.sync_maps()
    record("writeback_races_transfer", {"build": geometry.parameters(), "delays": checked})
    finish(bench, "writeback_races_transfer")


@cocotb.test()
async def test_two_swaps_same_destination(dut):
    bench = await new_bench(dut, SEED + 5, capacity=6)
    geometry = bench.geometry
    dest = geometry.num_banks - 2
    sources = [bank for bank in range(geometry.num_banks) if bank // 2 != dest // 2]
    pages = [page_in_bank(bench, bank, 180 + k) for bank in sources for k in range(4)]
    for page in pages:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    addresses = [line_address(page, line) for page in pages for line in (0, 21, 42, 63)]

    # Cores at the destination's stop make the sources' pages hot while pins go to the same bank
    bench.model.pages.exact = False
    await bench.reg_write(regs.THRESH, 0x0201)
    await bench.reg_write(regs.RATE_CAP, 1)
    await bench.reg_write(regs.CTRL, 0x3)
    before = await bank_counters(bench, regs.BANK_MIGRATIONS)
    near = [core for core in range(len(bench.cores)) if core // 2 == dest // 2]
    bench.random_traffic(addresses, cores=near, rate=0.5, stores=0.3, evictions=0.1)
    outcomes = {}
    pin_moves = 0
    for attempt in range(scaled(8)):
        page = pages[(attempt * 5) % len(pages)]
        if bench.model.pages.is_pinned(page):
            await bench.pin_checked(page, dest, unpin=True, expect="done")
            continue
        frame = bench.model.pages.frame_of(page)
        bench.log.info("pin of page %#x to bank %d at cycle %d", page, dest, bench.cycle)
        status = await bench.pin_checked(page, dest)
        key = "done" if is_done(status) else f"cause{cause_of(status)}"
        outcomes[key] = outcomes.get(key, 0) + 1
        if is_done(status) and bench.model.pages.frame_of(page) != frame:
            pin_moves += 1
    bench.stop_traffic()
    await bench.reg_write(regs.CTRL, 0x6)
    await bench.drain()
    await flush_cores(bench)
    await bench.sync_maps(pages)
    await bench.read_back(addresses)
    await bench.drain()
    after = await bank_counters(bench, regs.BANK_MIGRATIONS)
    if after[dest] - before[dest] < pin_moves:
        bench.fail(f"BANK_MIGRATIONS of bank {dest} rose by {after[dest] - before[dest]}, "
                   f"fewer than the {pin_moves} pins that moved a page into it")
    record("two_swaps_same_destination", {"build": geometry.parameters(), "outcomes": outcomes,
                                          "pin_moves": pin_moves,
                                          "migrations": [a - b for a, b in zip(after, before)]})
    finish(bench, "two_swaps_same_destination")


@cocotb.test()
async def test_homing_of_hot_page(dut):
    """A full forward set sends home a mapping whose page is itself a migration candidate.

    Eight pages of one home bank and forward set are pinned away and
    unpinned, which fills the set. Cores of other clusters then read those
    pages with the solo trigger armed at a low threshold, and a pin of a
    ninth page of the set must make room by a homing swap of one of them.
    """
    bench = await new_bench(dut, SEED + 15, capacity=8)
    geometry = bench.geometry
    home = 0
    away = [bank for bank in range(geometry.num_banks) if bank // 2 != home // 2]
    family = forward_set_family(bench, home, 10)
    for page in family:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    hot = family[:8]
    for number, page in enumerate(hot):
        await bench.access(number % len(bench.cores), "store", line_address(page, number))
        await pin_until_done(bench, page, away[number % len(away)])
        await bench.pin_checked(page, 0, unpin=True, expect="done")
    await bench.sync_maps(family)
    mapped = [page for page in hot if page in bench.model.pages.forward]
    if len(mapped) != 8:
        bench.fail(f"{len(mapped)} of 8 pages pinned away and unpinned keep a mapping, expected 8")

    # Hot from afar, so that the triggers fire on them, while the ninth page
    # asks for an entry in the full set. The first pin runs with the enable
    # clear, so no triggered swap can free the entry before the pin asks.
    bench.model.pages.exact = False
    await bench.reg_write(regs.THRESH, 0x0401)
    await bench.reg_write(regs.RATE_CAP, 400)
    await bench.reg_write(regs.CTRL, 0xE)
    addresses = [line_address(page, line) for page in hot for line in (0, 9, 33)]
    bench.random_traffic(addresses, rate=0.3, stores=0.3, evictions=0.2)
    await bench.clk_cycles(600)
    cancels = await bank_counters(bench, regs.BANK_CANCELS)
    if not sum(cancels):
        bench.fail("no trigger fired on the pages of the full forward set before the pin")
    for number, page in enumerate(family[8:]):
        await pin_until_done(bench, page, away[number % len(away)])
        await bench.reg_write(regs.CTRL, 0xF)
        await bench.clk_cycles(600)
    bench.stop_traffic()
    await bench.reg_write(regs.CTRL, 0xE)
    await bench.drain()
    refused = sum(1 for entry in bench.pin_log if not entry["unpin"] and not is_done(entry["status"]) and
                  cause_of(entry["status"]) == regs.PIN_CAUSE_TABLE_FULL)
    await flush_cores(bench)
    await bench.sync_maps(family)
    for page in family[8:]:
        await bench.pin_checked(page, 0, unpin=True, expect="done")
    await bench.read_back(addresses + [line_address(page, number) for number, page in enumerate(hot)])
    await bench.drain()
    migrations = await bank_counters(bench, regs.BANK_MIGRATIONS)
    record("homing_of_hot_page", {"build": geometry.parameters(), "refused_table_full": refused,
                                  "migrations": migrations})
    if refused == 0:
        bench.fail("no pin into the full forward set was refused for table space, so no homing swap was forced")
    finish(bench, "homing_of_hot_page")


@cocotb.test()
async def test_pin_beside_trigger(dut):
    """Pins run while triggered migrations of the same banks ask for their permits.

    A pin is a forced swap, so neither the triggers nor the enable may hold
    it back: each pin must end, with DONE or a cause, within the poll limit.
    """
    bench = await new_bench(dut, SEED + 16, capacity=8, **QUIET)
    geometry = bench.geometry
    bench.model.pages.exact = False
    await bench.reg_write(regs.CTRL, 0xF)
    outcomes = []
    for number, home in enumerate(range(2, geometry.num_banks)):
        hot = page_in_bank(bench, home, 600 + number)
        pinned = page_in_bank(bench, home, 610 + number)
        await bench.access(0, "load", line_address(hot, 1))
        await bench.access(0, "evict", line_address(hot, 1))
        await bench.access(3 % len(bench.cores), "store", line_address(pinned, 2))
        await bench.clk_cycles(100)
        status = await bench.pin_checked(pinned, number % 2, limit=5000)
        outcomes.append((hot, pinned, status))
    await bench.reg_write(regs.CTRL, 0xE)
    await bench.migration_idle()
    await flush_cores(bench)
    await bench.sync_maps([page for entry in outcomes for page in entry[:2]])
    await bench.read_back([line_address(entry[1], 2) for entry in outcomes])
    await bench.drain()
    record("pin_beside_trigger", {"build": geometry.parameters(),
                                  "pins": [[hex(hot), hex(pinned), status] for hot, pinned, status in outcomes]})
    finish(bench, "pin_beside_trigger")


@cocotb.test()
async def test_pin_of_triggered_page(dut):
    """A pin of the very page whose solo trigger has just fired must end like any pin."""
    bench = await new_bench(dut, SEED + 17, capacity=8, **QUIET)
    geometry = bench.geometry
    bench.model.pages.exact = False
    await bench.reg_write(regs.CTRL, 0xF)
    pins = []
    for number, home in enumerate(range(2, geometry.num_banks)):
        page = page_in_bank(bench, home, 620 + number)
        await bench.access(3 % len(bench.cores), "store", line_address(page, 4))
        await bench.access(3 % len(bench.cores), "evict", line_address(page, 4))
        await bench.access(0, "load", line_address(page, 4))
        await bench.access(0, "evict", line_address(page, 4))
        await bench.clk_cycles(100)
        bench.log.info("pin of page %#x to bank %d at cycle %d", page, number % 2, bench.cycle)
        status = await bench.pin_checked(page, number % 2, limit=5000)
        pins.append([hex(page), status])
    await bench.reg_write(regs.CTRL, 0xE)
    await bench.migration_idle()
    await bench.sync_maps([int(page, 16) for page, _ in pins])
    await bench.read_back([line_address(int(page, 16), 4) for page, _ in pins])
    await bench.drain()
    record("pin_of_triggered_page", {"build": geometry.parameters(), "pins": pins})
    finish(bench, "pin_of_triggered_page")


@cocotb.test()
async def test_command_after_failed_pin(dut):
    """A pin refused with cause 3 is followed at once by an unpin of the same page or a pin of another
    page. Each command's status when BUSY falls must be its own outcome, DONE here, and must still
    read the same 300 cycles later."""
    bench = await new_bench(dut, SEED + 30, capacity=8, **QUIET)
    geometry = bench.geometry
    page = page_in_bank(bench, 0, 90)
    holder = 2
    touched = [line_address(page, line) for line in (3, 40)]
    bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    for address in touched:
        await bench.access(0, "store", address)
    await bench.pin_checked(page, holder, expect="done")
    rounds = []
    for number in range(scaled(8)):
        refused = await bench.pin_checked(page, holder + 1, expect="failed")
        if cause_of(refused) != regs.PIN_CAUSE_PINNED:
            bench.fail(f"pin of page {page:#x}, pinned in bank {holder}, to bank {holder + 1} failed with cause "
                       f"{cause_of(refused)}, expected {regs.PIN_CAUSE_PINNED}")
        await bench.clk_cycles(number * 3)
        unpin = number % 2 == 0
        target = page if unpin else page_in_bank(bench, 1, 91 + number)
        if not unpin:
            bench.memories[target & 1].write(target << 12, bench.rng.randbytes(4096))
            await bench.access(1, "store", line_address(target, 5))
            touched.append(line_address(target, 5))
        status, written, ended = await bench.pin(target, holder if unpin else 0, unpin=unpin)
        await bench.clk_cycles(300)
        later = await bench.reg_read(regs.PIN_STATUS)
        what = f"{'unpin' if unpin else 'pin to bank 0'} of page {target:#x} after a pin refused with status " \
               f"{refused:#x}"
        rounds.append({"command": "unpin" if unpin else "pin", "page": hex(target), "refused": refused,
                       "status": status, "later": later, "cycles": ended - written})
        if later != status:
            bench.fail(f"{what}: PIN_STATUS read {status:#x} when BUSY fell and {later:#x} 300 cycles later")
        if not is_done(status):
            bench.fail(f"{what}: PIN_STATUS {status:#x}, expected DONE")
        answer = await bench.map_query(target)
        if unpin:
            bench.model.pages.unpinned(target, answer)
            await bench.pin_checked(page, holder, expect="done")
        else:
            bench.model.pages.pin_done(target, 0, answer)
            await bench.pin_checked(target, 0, unpin=True, expect="done")
    await flush_cores(bench)
    await bench.sync_maps(pages_of(touched))
    await bench.read_back(touched)
    await bench.drain()
    record("command_after_failed_pin", {"build": geometry.parameters(), "rounds": rounds})
    finish(bench, "command_after_failed_pin")


# Random traffic with pins

def check_pin_outcome(bench, page, bank, status, allowed):
    """The pin's status against the outcomes the model allows (0 for DONE)."""
    outcome = 0 if is_done(status) else cause_of(status)
    if outcome not in allowed:
        names = ", ".join("0 (DONE)" if c == 0 else f"{c} ({regs.PIN_CAUSE_NAMES[c]})" for c in sorted(allowed))
        seen = "DONE" if outcome == 0 else f"cause {outcome} ({regs.PIN_CAUSE_NAMES.get(outcome, 'undefined')})"
        bench.fail(f"pin of page {page:#x} to bank {bank} ended with {seen}, the model allows {names}")


async def pin_against_model(bench, page, bank, allowed=None, cancels=False, unpin=False, expect=None):
    """Run a pin or unpin and check its outcome against the set the model allowed, and with cancels its
    BANK_CANCELS rise at every bank. A refusal for table space is left out of the count check, because
    the homing swap it starts can be cancelled in the same window."""
    before = await bank_counters(bench, regs.BANK_CANCELS) if cancels else None
    status = await bench.pin_checked(page, bank, unpin=unpin, expect=expect)
    outcome = 0 if is_done(status) else cause_of(status)
    if allowed is not None:
        check_pin_outcome(bench, page, bank, status, allowed)
    if cancels and outcome != regs.PIN_CAUSE_TABLE_FULL:
        expected = {} if unpin else bench.model.pages.pin_cancels(page, outcome)
        if expected is not None:
            after = await bank_counters(bench, regs.BANK_CANCELS)
            rises = [(now - then) & 0xFFFFFFFF for now, then in zip(after, before)]
            if rises != [expected.get(number, 0) for number in range(bench.geometry.num_banks)]:
                bench.fail(f"{'unpin' if unpin else 'pin'} of page {page:#x} to bank {bank} ended with "
                           f"PIN_STATUS {status:#x}: BANK_CANCELS rose by {rises}, the model expects {expected}")
    return status


async def sync_pins(bench, pages, triggers):
    """Read the page maps back between pins.

    With the triggers on and traffic running, STATUS can show one triggered
    swap after another, so we clear the trigger enables for the wait and set
    them again afterwards.
    """
    if not triggers:
        await bench.sync_maps()
        return
    await bench.reg_write(regs.CTRL, 0xE)
    await bench.sync_maps(pages)
    await bench.reg_write(regs.CTRL, 0xF)


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_random_pins(dut, seed):
    bench = Bench(dut, seed, capacity=5)
    geometry = bench.geometry
    addresses = address_set(bench, pages_per_bank=4, lines=(0, 1, 37, 63))
    pages = pages_of(addresses)
    await bench.start(memory_pages=pages)
    bench.model.history = []
    rng = bench.rng
    triggers = seed % 3 == 0
    if triggers:
        bench.model.pages.exact = False
        await bench.reg_write(regs.THRESH, 0x0402)
        await bench.reg_write(regs.RATE_CAP, 32)
        await bench.reg_write(regs.CTRL, 0xF)
    else:
        # Without trigger enables only the pins count in BANK_CANCELS
        await bench.reg_write(regs.CTRL, CTRL_SCRUB)
    cancels = not triggers
    before = await bank_counters(bench, regs.BANK_MIGRATIONS)
    bench.random_traffic(addresses, rate=0.25, stores=0.45, evictions=0.08)
    services = []
    count = scaled(12)
    resets = {}
    # A refusal for table space sends a victim home, and that swap can hold a bank of the next pins
    homing = False
    predictions = {True: 0, False: 0}
    for number in range(count):
        page = rng.choice(pages)
        if number in (count // 2, 3 * count // 4) and not bench.model.pages.is_pinned(page):
            dest = rng.randrange(geometry.num_banks)
            delay = rng.randrange(10, 250)
            if number == count // 2:
                checked = await clk_reset_during_pin(bench, page, dest, delay, pages if triggers else ())
                resets["clk"] = {"delay": delay, "pages_checked": checked}
                before = [0] * geometry.num_banks
                bench.pin_moves = 0
                homing = False
                if triggers:
                    await bench.reg_write(regs.THRESH, 0x0402)
                    await bench.reg_write(regs.RATE_CAP, 32)
                    await bench.reg_write(regs.CTRL, 0xF)
                else:
                    await bench.reg_write(regs.CTRL, CTRL_SCRUB)
            else:
                await pclk_reset_during_pin(bench, page, dest, delay, busy_allowed=triggers)
                bench.pin_moves += bench.pin_log[-1]["moved"]
                resets["pclk"] = {"delay": delay}
            continue
        if bench.model.pages.is_pinned(page):
            bank = bench.model.pages.bank_of_frame(bench.model.pages.frame_of(page))
            choice = rng.random()
            if choice < 0.2:
                away = rng.choice([other for other in range(geometry.num_banks) if other != bank])
                allowed = bench.model.pages.pin_outcomes(page, away, busy=triggers or homing, accessed=pages)
                predictions[len(allowed) == 1] += 1
                await pin_against_model(bench, page, away, allowed, cancels, expect="failed")
            elif choice < 0.65:
                await pin_against_model(bench, page, bank, cancels=cancels, unpin=True, expect="done")
            else:
                await pin_against_model(bench, page, bank, cancels=cancels, expect="done")
            continue
        frame = bench.model.pages.frame_of(page)
        bank = rng.randrange(geometry.num_banks)
        bench.log.info("pin of page %#x in frame %#x to bank %d at cycle %d", page, frame, bank, bench.cycle)
        allowed = bench.model.pages.pin_outcomes(page, bank, busy=triggers or homing, accessed=pages)
        predictions[len(allowed) == 1] += 1
        status = await pin_against_model(bench, page, bank, allowed, cancels)
        entry = bench.pin_log[-1]
        if not is_done(status) and cause_of(status) == regs.PIN_CAUSE_TABLE_FULL:
            # The refusal named a victim, so the maps are read again once its homing swap has run
            if triggers:
                homing = True
            else:
                await bench.clk_cycles(300)
                await bench.sync_maps(pages)
        displaced = bench.model.pages.occupant_of(frame)
        moved = [page] + ([displaced] if is_done(status) and displaced is not None else [])
        services.extend(service_times(bench, moved, entry["written"], entry["ended"]))
        if number % 4 == 3:
            await sync_pins(bench, pages, triggers)
            homing = False
    bench.stop_traffic()
    if triggers:
        await bench.reg_write(regs.CTRL, 0xE)
    await bench.drain()
    await flush_cores(bench)
    await bench.sync_maps(pages)
    await bench.read_back(addresses, core_index=seed % len(bench.cores))
    await bench.drain()
    after = await bank_counters(bench, regs.BANK_MIGRATIONS)
    outcomes = {}
    for entry in bench.pin_log:
        key = "unpin" if entry["unpin"] else ("done" if is_done(entry["status"]) else
                                              f"cause{cause_of(entry['status'])}")
        outcomes[key] = outcomes.get(key, 0) + 1
    record(f"random_pins_seed{seed}", {"build": geometry.parameters(), "triggers": triggers, "resets": resets,
                                       "outcomes": outcomes, "pin_moves": bench.pin_moves,
                                       "exact_predictions": predictions[True],
                                       "set_predictions": predictions[False],
                                       "swap_service_max": max(services, default=None),
                                       "swap_requests": len(services),
                                       "migrations": [a - b for a, b in zip(after, before)]})
    if sum(after) - sum(before) < 2 * bench.pin_moves:
        bench.fail(f"BANK_MIGRATIONS rose by {sum(after) - sum(before)} over {bench.pin_moves} pins that "
                   f"moved a page between two banks")
    check_service(bench, f"random pins, seed {seed}", services)
    finish(bench, f"random_pins_seed{seed}")


# Random traffic with triggered migrations

@cocotb.test()
@cocotb.parametrize(seed=MIGRATION_SEEDS)
async def test_random_migration(dut, seed):
    """Random traffic with the triggers on, and THRESH, CTRL and RATE_CAP rewritten in mid-traffic.

    Every fourth period the enable is cleared, STATUS bit 1 must fall, and
    the page maps are read back and must close.
    """
    bench = Bench(dut, seed, capacity=6)
    geometry = bench.geometry
    addresses = address_set(bench, pages_per_bank=4, lines=(0, 2, 41, 63))
    pages = pages_of(addresses)
    await bench.start(memory_pages=pages)
    bench.model.pages.exact = False
    rng = bench.rng
    await bench.reg_write(regs.THRESH, 0x0402)
    await bench.reg_write(regs.RATE_CAP, 32)
    await bench.reg_write(regs.CTRL, 0xF)
    bench.random_traffic(addresses, rate=0.3, stores=0.4, evictions=0.1)
    writes = []
    previous = [0] * geometry.num_banks
    for period in range(scaled(12)):
        await bench.clk_cycles(rng.randrange(200, 700))
        if period % 4 == 3:
            await bench.reg_write(regs.CTRL, 0xE)
            await bench.migration_idle()
            await bench.sync_maps(pages)
            await bench.reg_write(regs.CTRL, 0xF)
            writes.append(("sync", bench.cycle))
            continue
        choice = rng.randrange(3)
        if choice == 0:
            value = rng.randrange(1, 16) | rng.randrange(0, 64) << 8
            await bench.reg_write(regs.THRESH, value)
        elif choice == 1:
            value = 0x8 | rng.choice((0x7, 0x7, 0x3, 0x5, 0x6))
            await bench.reg_write(regs.CTRL, value)
        else:
            value = rng.choice((1, 8, 64, 300, 2000))
            await bench.reg_write(regs.RATE_CAP, value)
        writes.append((("THRESH", "CTRL", "RATE_CAP")[choice], value))
        await bench.reg_check(regs.THRESH)
        counts = await bank_counters(bench, regs.BANK_MIGRATIONS)
        if any(now < then for now, then in zip(counts, previous)):
            bench.fail(f"BANK_MIGRATIONS went back from {previous} to {counts}")
        previous = counts
    bench.stop_traffic()
    await bench.reg_write(regs.CTRL, 0xE)
    await bench.drain()
    await bench.migration_idle()
    await flush_cores(bench)
    await bench.sync_maps(pages)
    await bench.read_back(addresses, core_index=seed % len(bench.cores))
    await bench.drain()
    migrations = await bank_counters(bench, regs.BANK_MIGRATIONS)
    cancels = await bank_counters(bench, regs.BANK_CANCELS)
    record(f"random_migration_seed{seed}", {"build": geometry.parameters(), "writes": writes,
                                            "migrations": migrations, "cancels": cancels,
                                            "moved_at_end": len(bench.model.pages.moved_pages())})
    if not sum(migrations):
        bench.fail(f"no swap ran in random traffic with the triggers on (BANK_CANCELS {cancels})")
    finish(bench, f"random_migration_seed{seed}")


# Resets

async def clk_reset_reading_pin_status(bench):
    """Hold clk reset for eight cycles, read PIN_STATUS in the middle, and wait for init."""
    bench.dut.rst_n.value = 0
    await bench.clk_cycles(4)
    value = await bench.reg_read(regs.PIN_STATUS, error=True)
    if value:
        bench.fail(f"PIN_STATUS read during clk reset returned {value:#x}, expected zero with PSLVERR")
    await bench.clk_cycles(4)
    bench.dut.rst_n.value = 1
    await bench.wait_init()


async def clk_reset_during_pin(bench, page, dest, delay, also=()):
    """Start a pin, reset clk alone after delay cycles, and check that every map is identity again."""
    await bench.pin_start(page, dest)
    await bench.clk_cycles(delay)
    seen = set(bench.model.pages.moved_pages()) | {page} | set(also)
    await clk_reset_reading_pin_status(bench)
    cover_points.sample_reset("clk_mid_traffic")

    # No pin state survives, every page is back in its own frame, and memory holds the data
    status = await bench.reg_read(regs.PIN_STATUS)
    if status:
        bench.fail(f"PIN_STATUS {status:#x} after a clk reset, expected 0")
    result = await bench.reg_read(regs.MAP_RESULT)
    if result:
        bench.fail(f"MAP_RESULT {result:#x} after a clk reset, expected 0")
    await bench.reg_check(regs.PIN_PAGE)
    exact = bench.model.pages.exact
    bench.model.pages.exact = True
    for moved in sorted(seen):
        answer = await bench.map_query(moved)
        bench.model.pages.check_answer(moved, answer)
    bench.model.pages.exact = exact
    return len(seen)


async def pclk_reset_during_pin(bench, page, dest, delay, busy_allowed=False):
    """Start a pin, reset pclk alone during a PIN_STATUS read, and check that the pin still ends.

    With the triggers on, a swap of their own may hold either bank, and the
    pin then ends with FAILED and cause 1, which busy_allowed accepts.
    """
    await bench.pin_start(page, dest)
    await bench.clk_cycles(delay)
    bench.apb.read_nowait(regs.PIN_STATUS)
    await bench.pclk_cycles(2)
    bench.dut.presetn.value = 0
    await bench.pclk_cycles(1)
    bench.apb.clear()
    bench.apb._restart()
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
        getattr(bench.dut, f"s_apb_{name}").value = 0
    await bench.pclk_cycles(6)
    bench.dut.presetn.value = 1
    cover_points.sample_reset("pclk_mid_access")

    # The first access after presetn polls the pin, which went on in the clk domain
    status = await bench.pin_wait()
    refused = busy_allowed and not is_done(status) and cause_of(status) == regs.PIN_CAUSE_BUSY_BANK
    if not is_done(status) and not refused:
        bench.fail(f"pin of page {page:#x} across a pclk reset failed with cause {cause_of(status)}")
    await bench.reg_check(regs.PIN_PAGE)
    if refused:
        bench.pin_log.append({"page": page, "bank": dest, "unpin": False, "status": status,
                              "written": -1, "ended": bench.cycle, "moved": False})
        return
    answer = await bench.map_query(page)
    before = bench.model.pages.pin_done(page, dest, answer)
    bench.pin_log.append({"page": page, "bank": dest, "unpin": False, "status": status,
                          "written": -1, "ended": bench.cycle, "moved": answer.frame != before})


@cocotb.test()
async def test_clk_reset_mid_swap(dut):
    bench = Bench(dut, SEED + 6, capacity=5)
    geometry = bench.geometry
    addresses = address_set(bench, pages_per_bank=3)
    pages = pages_of(addresses)
    await bench.start(memory_pages=pages)
    rng = bench.rng
    bench.random_traffic(addresses, rate=0.3, stores=0.5)
    resets = []
    for round_number in range(2):
        await bench.clk_cycles(200)
        await bench.pin_checked(pages[round_number], far_bank(bench, geometry.home_bank(pages[round_number] << 12)))
        page = pages[-1 - round_number]
        dest = far_bank(bench, geometry.home_bank(page << 12))
        delay = rng.randrange(10, 250)
        checked = await clk_reset_during_pin(bench, page, dest, delay)
        resets.append({"delay": delay, "pages_checked": checked})
        await bench.pin_checked(page, dest, expect="done")
    await bench.clk_cycles(300)
    bench.stop_traffic()
    await bench.drain()
    await flush_cores(bench)
    await bench.sync_maps()
    await bench.read_back(addresses)
    await bench.drain()
    record("clk_reset_mid_swap", {"build": geometry.parameters(), "resets": resets})
    finish(bench, "clk_reset_mid_swap")


@cocotb.test()
async def test_pclk_reset_during_pin(dut):
    bench = Bench(dut, SEED + 7, capacity=5)
    geometry = bench.geometry
    addresses = address_set(bench, pages_per_bank=3)
    pages = pages_of(addresses)
    await bench.start(memory_pages=pages)
    bench.random_traffic(addresses, rate=0.3, stores=0.5)
    for round_number in range(2):
        page = pages[round_number * 5 % len(pages)]
        dest = far_bank(bench, geometry.home_bank(page << 12))
        await pclk_reset_during_pin(bench, page, dest, round_number * 60)
        await bench.pin_checked(page, dest, unpin=True, expect="done")
    await bench.clk_cycles(200)
    bench.stop_traffic()
    await bench.drain()
    await flush_cores(bench)
    await bench.sync_maps()
    await bench.read_back(addresses)
    await bench.drain()
    finish(bench, "pclk_reset_during_pin")


# Remap tables

def forward_set_family(bench, home, count, first=0):
    """Pages of one OS home that agree in their low 16 page bits above the bank bits.

    Whatever number of forward sets a bank has (at most 128), these pages all
    index the same one.
    """
    stride = bench.geometry.num_banks << 16
    return [page_in_bank(bench, home, 260) + (first + k) * stride for k in range(count)]


@cocotb.test()
async def test_r10_pinned_not_homed(dut):
    bench = await new_bench(dut, SEED + 11, capacity=8, **QUIET)
    geometry = bench.geometry
    home = 0
    away = [bank for bank in range(geometry.num_banks) if bank != home]
    family = forward_set_family(bench, home, 16)
    for page in family:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    anchor = family[0]
    anchor_lines = [line_address(anchor, line) for line in (0, 17, 44)]
    for address in anchor_lines:
        await bench.access(0, "store", address)
    await bench.pin_checked(anchor, away[-1], expect="done")
    pinned_frame = bench.model.pages.frame_of(anchor)

    async def check_anchor(step):
        answer = await bench.map_query(anchor)
        if answer.frame != pinned_frame or not answer.pinned:
            bench.fail(f"{step}: pinned page {anchor:#x} answers frame {answer.frame:#x} pinned {answer.pinned}, "
                       f"expected {pinned_frame:#x} pinned")

    # Fill the anchor's forward set with unpinned mappings, then go past it
    outcomes = []
    busy_bank_seen = False
    for number, page in enumerate(family[1:], 1):
        await bench.access(number % len(bench.cores), "store", line_address(page, number))
        status = await bench.pin_checked(page, away[number % len(away)])
        outcomes.append("done" if is_done(status) else f"cause{cause_of(status)}")
        if is_done(status):
            await bench.pin_checked(page, 0, unpin=True, expect="done")
        elif cause_of(status) == regs.PIN_CAUSE_TABLE_FULL:
            # A homing swap at the home bank should now run: a pin out of that bank may find it busy
            other = page_in_bank(bench, home, 300 + number)
            probe = await bench.pin_checked(other, away[0])
            outcomes.append("probe_done" if is_done(probe) else f"probe_cause{cause_of(probe)}")
            busy_bank_seen |= not is_done(probe) and cause_of(probe) == regs.PIN_CAUSE_BUSY_BANK
            if is_done(probe):
                await bench.pin_checked(other, 0, unpin=True, expect="done")
        await check_anchor(f"after pin {number} into the anchor's forward set")
    await bench.migration_idle()
    await check_anchor("after the homing swaps")
    await bench.sync_maps(family)

    # Pin every moved page of the set, and more, until eight pinned mappings fill it
    moved = [page for page in family if page in bench.model.pages.forward]
    for page in moved:
        if not bench.model.pages.is_pinned(page):
            bank = bench.model.pages.bank_of_frame(bench.model.pages.frame_of(page))
            await bench.pin_checked(page, bank, expect="done")
    spare = forward_set_family(bench, home, 16, first=20)
    while len(moved) < 8 and spare:
        page = spare.pop(0)
        await pin_until_done(bench, page, away[len(moved) % len(away)])
        moved.append(page)
    if len(moved) != 8:
        bench.fail(f"the anchor's forward set holds {len(moved)} moved pages, expected 8 ways")

    # A full set of pinned mappings has no victim, so the next page of the set is refused
    extra = forward_set_family(bench, home, 1, first=40)[0]
    status = await bench.pin_checked(extra, away[0], expect="failed")
    if cause_of(status) != regs.PIN_CAUSE_TABLE_FULL:
        bench.fail(f"pin into a forward set of 8 pinned mappings failed with cause {cause_of(status)}, "
                   f"expected {regs.PIN_CAUSE_TABLE_FULL}")
    await check_anchor("after the set was filled with pinned mappings")
    for page in list(bench.model.pages.pins):
        await bench.pin_checked(page, 0, unpin=True, expect="done")
    await flush_cores(bench)
    await bench.sync_maps(family)
    await bench.read_back(anchor_lines + [line_address(page, number) for number, page in enumerate(family[1:], 1)])
    await bench.drain()
    record("r10_pinned_not_homed", {"build": geometry.parameters(), "outcomes": outcomes,
                                    "moved_in_set": len(moved),
                                    "busy_bank_reached": busy_bank_seen})
    finish(bench, "r10_pinned_not_homed")


@cocotb.test()
async def test_r12_inverse_set_full(dut):
    bench = await new_bench(dut, SEED + 12, capacity=8, **QUIET)
    geometry = bench.geometry
    dest = geometry.num_banks - 1
    homes = [bank for bank in range(geometry.num_banks) if bank != dest]
    count = geometry.remap_entries + 8
    pages = [page_in_bank(bench, homes[k % len(homes)], 400 + k // len(homes)) for k in range(count)]
    sample = pages[::17]
    for page in sample:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
        await bench.access(0, "store", line_address(page, 7))
    await flush_cores(bench)

    # More unpinned mappings into one bank than its inverse table holds: every pin must still finish
    for page in pages:
        await pin_until_done(bench, page, dest)
        await bench.pin_checked(page, dest, unpin=True, expect="done")
    refused = sum(1 for entry in bench.pin_log if not entry["unpin"] and not is_done(entry["status"]))
    await bench.sync_maps(sample)
    await bench.read_back([line_address(page, 7) for page in sample])
    await bench.drain()
    record("r12_inverse_set_full", {"build": geometry.parameters(), "pins": count, "refused": refused,
                                    "pin_moves": bench.pin_moves})
    finish(bench, "r12_inverse_set_full")


@cocotb.test()
async def test_homing_skips_remote_pin(dut):
    """Page X of another home is pinned into the own frame of page Q, which left for X's frame.
    The forward and inverse sets of Q at its home then fill. A homing swap of Q (or of frame Q)
    would move the pinned X, so the victim choice passes it over and another page of the set
    comes home, and every pin refused for table space goes through on a later try. Naming Q
    again after each refusal would leave no page to come home, and the pins would fail."""
    bench = await new_bench(dut, SEED + 13, capacity=8, **QUIET)
    geometry = bench.geometry
    home = 0
    away = [bank for bank in range(geometry.num_banks) if bank != home]
    family = forward_set_family(bench, home, 10)
    anchor = family[0]
    guest = page_in_bank(bench, away[1], 500)
    for page in family + [guest]:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))

    # The anchor's counter entry is the least recently used of a full counter
    # table at its home, so the pin of the guest to that bank takes its frame
    counter_ways = 16
    fillers = [page_in_bank(bench, home, 600 + k) for k in range(counter_ways - 1)]
    await bench.access(0, "load", line_address(anchor, 3))
    for number, page in enumerate(fillers):
        await bench.access(number % len(bench.cores), "load", line_address(page, number % 64))
    await bench.drain()
    await bench.pin_checked(guest, home, expect="done")
    await bench.sync_maps([anchor, guest])
    answer = await bench.map_query(guest)
    if answer.frame != anchor or not answer.pinned:
        bench.fail(f"guest {guest:#x} answers frame {answer.frame:#x} pinned {answer.pinned}, expected the "
                   f"anchor's frame {anchor:#x}: the counter table did not give up the anchor's entry")
    anchor_frame = bench.model.pages.frame_of(anchor)

    # Fill the anchor's forward set, and the inverse set of its frame, with unpinned moves
    cancels_before = sum(await bank_counters(bench, regs.BANK_CANCELS))
    outcomes = []
    for number, page in enumerate(family[1:], 1):
        await bench.access(number % len(bench.cores), "store", line_address(page, number))
        status = await pin_until_done(bench, page, away[number % len(away)])
        outcomes.append(status)
        await bench.pin_checked(page, 0, unpin=True, expect="done")
    await bench.migration_idle()
    await bench.sync_maps(family + [guest])
    refused = [entry for entry in bench.pin_log if not entry["unpin"] and not is_done(entry["status"])]
    if not any(cause_of(entry["status"]) == regs.PIN_CAUSE_TABLE_FULL for entry in refused):
        bench.fail("no pin into the anchor's sets was refused for table space")
    answer = await bench.map_query(guest)
    if answer.frame != anchor or not answer.pinned:
        bench.fail(f"the pinned guest moved to frame {answer.frame:#x}")
    if bench.model.pages.frame_of(anchor) != anchor_frame:
        bench.fail(f"the anchor was sent home although its frame holds a pinned page")
    back = [page for page in family[1:] if bench.model.pages.frame_of(page) == page]
    if not back:
        bench.fail("no page of the full sets came home")
    # BANK_CANCELS also counts homing swaps whose permit was refused while a
    # pin held the bank, so it is recorded and not checked
    cancels = sum(await bank_counters(bench, regs.BANK_CANCELS)) - cancels_before

    await bench.pin_checked(guest, 0, unpin=True, expect="done")
    await flush_cores(bench)
    await bench.sync_maps(family + [guest])
    await bench.read_back([line_address(page, number) for number, page in enumerate(family[1:], 1)]
                          + [line_address(anchor, 3)])
    await bench.drain()
    record("homing_skips_remote_pin", {"build": geometry.parameters(), "refused": len(refused),
                                       "cancels": cancels, "back": len(back)})
    finish(bench, "homing_skips_remote_pin")
