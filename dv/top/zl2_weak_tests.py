"""Top-level tests of cases that the other top-level tests leave unreached."""

import itertools
import os

import cocotb
from cocotb.triggers import RisingEdge

from bench import Bench, bank_probe, bank_probes, pause_pattern
from maint import Check, describe, expect_irq, maint_command, maint_start, maint_wait
from model import LINES_PER_PAGE, E, I, S
from model import registers as regs
from swap_errors import BankRams, PlacementError, frame_set, wait_stream
from zl2_gap_tests import all_counters, check_first_taken, first_request
from zl2_latency_tests import XF_OPS
from zl2_mig_tests import QUIET, far_bank, finish, flush_cores, is_done, line_address, log_pin
from zl2_swap_error_tests import (CLASSES, SwapCase, capture, clear_causes, compare_counters, finish_case, flip_bits,
                                  judge_irq, judge_log, new_bench, read_counters, start_watch)
from zl2_top_tests import page_in_bank, record

SEED = int(os.environ.get("ZL2_SEED", "1"))
FLUSH = regs.MAINT_FLUSH

# Pages of these tests sit above those of the swap error tests
BASE_INDEX = 1400


def error_count(info):
    return (info >> 8) & 0xFF


# Lane E and lane D finding ECC errors in the same cycles

# Lines of the demand readers' pages, away from the marker and class lines of the swapped pages
READER_LINES = (4, 6, 8, 10, 12, 14)
POISON_READER_LINES = (17, 19)


async def prepare_readers(bench, pages, lines, dirty):
    """Lines that only the L2 holds, clean or dirty."""
    addresses = []
    for number, page in enumerate(pages):
        for line in lines:
            address = line_address(page, line)
            core = (number + line) % len(bench.cores)
            if dirty:
                await bench.access(core, "store", address, bench.rng.randbytes(64))
            else:
                await bench.access(core, "load", address)
            await bench.access(core, "evict", address)
            addresses.append(address)
    return addresses


def reader_core(bench, line, turn=0):
    """A core that does not hold the line and can start a request, trying from core turn onwards."""
    cores = len(bench.cores)
    for step in range(cores):
        core = (turn + step) % cores
        if bench.cores[core].state(line) == I and bench.cores[core].can_start(line):
            return core
    bench.fail(f"no core can read line {line << 6:#x}")
    return None


@cocotb.test()
async def test_ecc_lanes_same_cycles(dut):
    """Double-bit errors in the lines that leave the source bank and single-bit errors in those that leave
    the destination, while demand reads lines of both banks with single-bit errors and dirty lines of the
    source with double-bit errors. Each bank's corrected and uncorrectable counts must be exact, and the
    error log must count every uncorrectable event."""
    bench = await new_bench(dut, SEED)
    rams = BankRams(bench)
    geometry = bench.geometry
    case = SwapCase(bench, 20, list(CLASSES), rich_fillers=True)
    await case.prepare()
    source_pages = [page_in_bank(bench, case.source, BASE_INDEX + k) for k in range(2)]
    for page in source_pages:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    source_readers = await prepare_readers(bench, source_pages, READER_LINES, dirty=False)
    poison_readers = await prepare_readers(bench, source_pages[:1], POISON_READER_LINES, dirty=True)
    before = await read_counters(bench)
    await clear_causes(bench)

    flipped = {}
    readers = {}
    window = {}

    def flip(bank, page, line, count, what):
        frame = case.frame(page)
        set_index = frame_set(geometry, frame, line)
        address = line_address(page, line)
        try:
            rams.flip_data(bank, set_index, frame, flip_bits(line, count))
        except PlacementError as error:
            bench.fail(f"{what} {address:#x}: {error}")
        return address

    async def side(name, watch):
        await watch
        if name == "source":
            page, bank, count = case.page, case.source, 2
        else:
            page, bank, count = case.partner, case.dest, 1
        window.setdefault("start", bench.cycle)

        # Moving lines first, then the demand readers of the same bank
        for class_name in CLASSES:
            line = case.class_line(page, class_name)
            address = flip(bank, page, line, count, f"{class_name} line")
            dirty = class_name in ("l2_dirty", "shared_dirty")
            flipped[address] = {"bank": bank, "count": count, "class": class_name, "dirty": dirty,
                                "holders": case.holders(address >> 6)}
            if count == 2 and dirty:
                bench.model.poison(address >> 6, count)
        if name == "source":
            demand = [(address, 1) for address in source_readers] + [(address, 2) for address in poison_readers]
        else:
            # Marker lines of the fillers that stay, which only the L2 holds
            demand = [(line_address(filler, case.marker[filler]), 1) for filler in case.fillers
                      if filler != case.partner][:len(source_readers)]
        for turn, (address, count) in enumerate(demand):
            line = address >> 6
            frame = case.frame(address >> 12)
            set_index = frame_set(geometry, frame, (address >> 6) & 63)
            rams.flip_data(bank, set_index, frame, flip_bits(line, count))
            if count == 2:
                bench.model.poison(line, count)
            access = bench.cores[reader_core(bench, line, turn)].load(address)
            readers[address] = {"bank": bank, "count": count, "access": access}
        bench.log.info("cycle %d: %s side: errors placed in %d moving lines and %d demand lines of bank %d",
                       bench.cycle, name, len(CLASSES), len(demand), bank)

    async def inject():
        source_task, partner_task = start_watch(bench, rams, case)
        tasks = [cocotb.start_soon(side("source", source_task)), cocotb.start_soon(side("partner", partner_task))]
        partner_frame = await partner_task
        await source_task
        for task in tasks:
            await task
        return partner_frame

    task = cocotb.start_soon(inject())
    written = await bench.pin_start(case.page, case.dest)
    status = await bench.pin_wait()
    window["end"] = bench.cycle
    log_pin(bench, case.page, case.dest, status, written)
    if not task.done():
        task.cancel()
        bench.fail(f"pin of page {case.page:#x} ended (PIN_STATUS {status:#x}) before the errors were placed")
    partner_frame = task.result()
    what = f"swap of page {case.page:#x} (bank {case.source}) with page {case.partner:#x} (bank {case.dest}) " \
           f"beside demand reads with ECC errors"
    if not is_done(status):
        bench.fail(f"{what}: PIN_STATUS {status:#x}, expected DONE")
    answer = await bench.map_query(case.page)
    bench.model.pages.pin_done(case.page, case.dest, answer)
    if answer.frame != partner_frame:
        bench.fail(f"{what}: the page took frame {answer.frame:#x}, but frame {partner_frame:#x} streamed")
    for entry in readers.values():
        await bench.wait_access(entry["access"])
    await bench.drain()

    # The demand reads must have been taken while both lanes ran
    late = [hex(address) for address, entry in readers.items()
            if not window["start"] <= entry["access"].request.accepted <= window["end"]]
    if late:
        bench.fail(f"{what}: demand reads {late} were not taken between the first stream at cycle "
                   f"{window['start']} and the end of the pin at cycle {window['end']}")
    for address, entry in readers.items():
        if bool(entry["access"].err) != (entry["count"] == 2):
            bench.fail(f"{what}: demand read of {address:#x} with a {entry['count']}-bit error came back with "
                       f"m_rdat_err {int(entry['access'].err)}")

    # Counters, interrupt and log
    after = await read_counters(bench)
    expected = {(case.source, regs.BANK_MIGRATIONS): 1, (case.dest, regs.BANK_MIGRATIONS): 1}
    uncorrectable = 0
    for entry in list(flipped.values()) + list(readers.values()):
        offset = regs.BANK_ECC_CORRECTED if entry["count"] == 1 else regs.BANK_ECC_UNCORRECTABLE
        expected[(entry["bank"], offset)] = expected.get((entry["bank"], offset), 0) + 1
        uncorrectable += entry["count"] == 2
    compare_counters(bench, what, before, after, expected)
    seen = await capture(bench)
    judge_irq(bench, seen, [regs.IRQ_ECC], what)
    info = seen["info"]
    if not info >> 31 or info & 0xF != regs.IRQ_ECC or (info >> 16) & 0x1F != case.source:
        bench.fail(f"{what}: ERR_INFO {info:#010x}, expected cause {regs.IRQ_ECC} from bank {case.source}")
    if error_count(info) != uncorrectable or not info >> 30 & 1:
        bench.fail(f"{what}: ERR_INFO {info:#010x} counts {error_count(info)} errors, expected {uncorrectable} "
                   f"with MULTIPLE set")
    bad = {address for address, entry in list(flipped.items()) + list(readers.items()) if entry["count"] == 2}
    if seen["address"] not in bad:
        bench.fail(f"{what}: ERR_ADDR {seen['address']:#x} is none of the lines with a double-bit error")
    await clear_causes(bench)

    # Moving lines: poisoned if dirty, dropped if clean, corrected with a single-bit error
    for address, entry in flipped.items():
        line = address >> 6
        if entry["count"] == 2 and not entry["dirty"] and case.holders(line):
            bench.fail(f"{what}: clean {entry['class']} line {address:#x} with an uncorrectable error is still "
                       f"held by {case.holders(line)}")
        if entry["count"] == 1 and case.holders(line) != entry["holders"]:
            bench.fail(f"{what}: L1 copies of {entry['class']} line {address:#x} went from {entry['holders']} "
                       f"to {case.holders(line)}")
        reader = reader_core(bench, line)
        mark = len(bench.model.trace)
        access = await bench.access(reader, "load", address)
        reads = [event for event in bench.model.trace[mark:] if event[1] == "read" and event[2] == line]
        if entry["count"] == 2 and entry["dirty"]:
            if not access.err or reads:
                bench.fail(f"{what}: read of poisoned {entry['class']} line {address:#x}: m_rdat_err "
                           f"{int(access.err)}, {len(reads)} AXI reads, expected the error flag from the L2")
        elif entry["count"] == 2:
            if len(reads) != 1:
                bench.fail(f"{what}: read of clean {entry['class']} line {address:#x} made {len(reads)} AXI "
                           f"reads, expected one")
        elif reads:
            bench.fail(f"{what}: read of {entry['class']} line {address:#x} after a corrected error went to memory")
        if bench.cores[reader].state(line) in (S, E):
            await bench.access(reader, "evict", address)
    await clear_causes(bench)

    skip = {address for address, entry in list(flipped.items()) + list(readers.items())
            if entry["count"] == 2 and (address in poison_readers or entry.get("dirty"))}
    await finish_case(bench, case, what, skip=skip)
    await flush_cores(bench)
    await bench.read_back([address for address in source_readers])
    await bench.drain()
    finish(bench, "weak_ecc_lanes")


# Lane-E corrections beside a burst of demand corrections in one bank

DENSE_READER_PAGES = 3
DENSE_READER_LINES = 16
# Lines below this index may already be in the pipeline when the first line leaves, so they keep no error.
# The mover keeps at most eight operations outstanding, so 16 leaves a margin.
DENSE_FIRST_LINE = 16


@cocotb.test()
async def test_ecc_lanes_dense(dut):
    """Every line of a page that streams out of the source bank gets a single-bit error as the stream starts,
    and at the same time every core reads lines of other pages of that bank with single-bit errors, about
    one demand correction a cycle. BANK_ECC_CORRECTED of the source must rise by exactly the number of
    errors, and no bank may count anything else."""
    bench = Bench(dut, SEED + 70, capacity=64, **QUIET)
    await bench.start()
    bench.model.history = []
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    rams = BankRams(bench)
    geometry = bench.geometry
    cores = len(bench.cores)
    source = 0
    dest = far_bank(bench, source)
    page = page_in_bank(bench, source, BASE_INDEX + 500)
    reader_pages = [page_in_bank(bench, source, BASE_INDEX + 501 + k) for k in range(DENSE_READER_PAGES)]
    for number in [page] + reader_pages:
        bench.memories[number & 1].write(number << 12, bench.rng.randbytes(4096))
    moving = [line_address(page, line) for line in range(LINES_PER_PAGE)]
    readers = [line_address(each, line) for each in reader_pages for line in range(DENSE_READER_LINES)]
    for number, address in enumerate(moving + readers):
        await bench.access(number % cores, "load", address)
        await bench.access(number % cores, "evict", address)
    before = await read_counters(bench)
    await clear_causes(bench)
    what = f"swap of page {page:#x} from bank {source} to bank {dest} with single-bit errors in its lines " \
           f"beside {len(readers)} demand reads with single-bit errors"

    written = await bench.pin_start(page, dest)
    await wait_stream(bench, rams, source, {page: 0})
    start = bench.cycle
    flipped = []
    for line in range(DENSE_FIRST_LINE, LINES_PER_PAGE):
        set_index = frame_set(geometry, page, line)
        if rams.way_of(source, set_index, page) is not None:
            rams.flip_data(source, set_index, page, flip_bits(line, 1))
            flipped.append(line)
    accesses = []
    for number, address in enumerate(readers):
        set_index = frame_set(geometry, address >> 12, (address >> 6) & 63)
        rams.flip_data(source, set_index, address >> 12, flip_bits(address >> 6, 1))
        accesses.append(bench.cores[number % cores].load(address))
    bench.log.info("cycle %d: %d moving lines and %d demand lines flipped", bench.cycle, len(flipped), len(readers))
    if len(flipped) < LINES_PER_PAGE // 2:
        bench.fail(f"{what}: only {len(flipped)} lines of the page were still in bank {source} when it started "
                   f"to stream")
    for access in accesses:
        await bench.wait_access(access)
    reads_end = bench.cycle
    status = await bench.pin_wait()
    log_pin(bench, page, dest, status, written)
    if not is_done(status):
        bench.fail(f"{what}: PIN_STATUS {status:#x}, expected DONE")
    bench.model.pages.pin_done(page, dest, await bench.map_query(page))
    await bench.drain()
    taken = sorted(access.request.accepted for access in accesses)
    bench.log.info("%s: demand reads taken from cycle %d to %d and answered by %d; stream from %d, pin over at %d",
                   what, taken[0], taken[-1], reads_end, start, bench.cycle)

    after = await read_counters(bench)
    seen = await capture(bench)

    # The data first, and whether a read of a moved line finds its error again
    await flush_cores(bench)
    await bench.read_back(moving + readers)
    await bench.drain()
    again = await read_counters(bench)
    rises = {bank: (after[(bank, regs.BANK_ECC_CORRECTED)] - before[(bank, regs.BANK_ECC_CORRECTED)],
                    again[(bank, regs.BANK_ECC_CORRECTED)] - after[(bank, regs.BANK_ECC_CORRECTED)])
             for bank in range(geometry.num_banks)}
    bench.log.info("%s: BANK_ECC_CORRECTED rose by (swap, read-back) %s, expected %d at bank %d in the swap",
                   what, rises, len(flipped) + len(readers), source)
    expected = {(source, regs.BANK_MIGRATIONS): 1, (dest, regs.BANK_MIGRATIONS): 1,
                (source, regs.BANK_ECC_CORRECTED): len(flipped) + len(readers)}
    compare_counters(bench, what, before, after, expected)
    if any(later for _, later in rises.values()):
        bench.fail(f"{what}: reads after the swap found errors again, BANK_ECC_CORRECTED rises {rises}")
    judge_irq(bench, seen, [], what)
    judge_log(bench, seen, what)
    finish(bench, "weak_ecc_lanes_dense")

# Each reset alone while a swap streams

RESET_THRESH = 0x1205
PCLK_NS = 13
CLK_NS = 10


async def wait_both_streaming(bench, banks, flits, limit=4000):
    """Wait until both banks hold their locks and the first bank's mover has sent flits MIG flits."""
    locks = [bank_probe(bench, bank, "lock_valid") for bank in banks]
    valid = bank_probe(bench, banks[0], "mover_tx_valid")
    ready = bank_probe(bench, banks[0], "mover_tx_ready")
    start = bench.cycle
    sent = 0
    while sent < flits or not all(int(lock.value) for lock in locks):
        await RisingEdge(bench.dut.clk)
        if int(valid.value) and int(ready.value):
            sent += 1
        if bench.cycle - start > limit:
            bench.fail(f"banks {banks} did not both hold a lock with {flits} MIG flits sent within {limit} cycles")
    return bench.cycle


async def apb_reads_through_init(bench, what):
    """Read STATUS back to back from the cycle rst_n rises until well after init. Every read with PSLVERR
    must give zero, every read without it INIT_DONE, and every read that starts more than one clk cycle and
    three pclk cycles after the cluster ports show ready must complete without PSLVERR."""
    grace = 1 + (3 * PCLK_NS + CLK_NS - 1) // CLK_NS + 1
    failed = done = 0
    while True:
        started = bench.cycle
        count = len(bench.apb_transfers)
        await bench.apb.read(regs.STATUS)
        while len(bench.apb_transfers) == count:
            await RisingEdge(bench.dut.pclk)
        _, _, slverr, data = bench.apb_transfers[count]
        ready = bench.ports_ready
        if slverr:
            failed += 1
            if data:
                bench.fail(f"{what}: STATUS read with PSLVERR gave {data:#x}, expected zero")
            if ready is not None and started > ready + grace:
                bench.fail(f"{what}: STATUS read started at cycle {started}, {started - ready} cycles after the "
                           f"cluster ports showed ready, completed with PSLVERR")
        else:
            done += 1
            if not data & 1:
                bench.fail(f"{what}: STATUS read without PSLVERR gave {data:#x}, INIT_DONE clear")
            if ready is None:
                bench.fail(f"{what}: STATUS read without PSLVERR ({data:#x}) while the cluster ports were not ready")
        if ready is not None and started > ready + grace:
            break
    if not failed:
        bench.fail(f"{what}: no STATUS read during the init sweep completed with PSLVERR")
    return failed, done


async def apb_read_as_reset_ends(bench, offset):
    """Release presetn and present an APB read in the same pclk cycle, driving the bus by hand."""
    dut = bench.dut
    count = len(bench.apb_transfers)
    dut.presetn.value = 1
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = offset
    await RisingEdge(dut.pclk)
    dut.s_apb_penable.value = 1
    while len(bench.apb_transfers) == count:
        await RisingEdge(dut.pclk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    return bench.apb_transfers[count]


async def reset_case_setup(bench, page, others, round_number):
    """Every line of the page dirty, in an L1 or in the L2 alone, and traffic on the other pages."""
    cores = len(bench.cores)
    lines = [line_address(page, line) for line in range(LINES_PER_PAGE)]
    for number, address in enumerate(lines):
        await bench.access((number + round_number) % cores, "store", address)
        if number % 3:
            await bench.access((number + round_number) % cores, "evict", address)
    traffic = [line_address(other, line) for other in others for line in (0, 9, 63)]
    bench.random_traffic(traffic, rate=0.2, stores=0.45, evictions=0.1)
    return lines, traffic


@cocotb.test()
async def test_resets_mid_swap(dut):
    """A clk reset alone and then a pclk reset alone, each while both banks of a pin hold their locks and
    the lines stream, under traffic. After the clk reset a load held at the port is taken in the first
    ready cycle and STATUS is read back to back through the init sweep. The pclk reset ends with an APB
    read presented in the first pclk cycle out of reset, and the swap must run to its end meanwhile."""
    bench = Bench(dut, SEED + 40, capacity=8)
    geometry = bench.geometry
    source = 0
    dest = far_bank(bench, source)
    page = page_in_bank(bench, source, BASE_INDEX + 40)
    others = [page_in_bank(bench, bank, BASE_INDEX + 44 + k) for bank in range(geometry.num_banks) for k in range(2)]
    await bench.start(memory_pages=[page] + others)
    bench.model.history = []
    await bench.reg_write(regs.THRESH, RESET_THRESH)

    # clk reset alone
    what = "clk reset alone while a swap streams"
    lines, traffic = await reset_case_setup(bench, page, others, 0)
    await bench.pin_start(page, dest)
    reset_at = await wait_both_streaming(bench, (source, dest), 8)
    bench.stop_traffic()
    held = traffic[1]
    bench.dut.rst_n.value = 0
    await bench.clk_cycles(3)
    for offset, name in ((regs.PIN_STATUS, "PIN_STATUS"), (regs.THRESH, "THRESH")):
        value = await bench.reg_read(offset, error=True)
        if value:
            bench.fail(f"{what}: {name} read during the reset gave {value:#x}, expected 0 with PSLVERR")
    identity = await bench.reg_read(regs.ID)
    if identity != regs.ID_VALUE:
        bench.fail(f"{what}: ID read during the reset gave {identity:#x}")
    access = await first_request(bench, held)
    await bench.clk_cycles(2)
    bench.dut.rst_n.value = 1
    failed, done = await apb_reads_through_init(bench, what)
    ready_cycle = bench.ports_ready
    await bench.wait_access(access)
    check_first_taken(bench, access, ready_cycle, what)
    bench.options["req_gap"] = 0.2
    bench.log.info("cycle %d: %s at cycle %d; ports ready at %d; %d STATUS reads with PSLVERR, %d without",
                   bench.cycle, what, reset_at, ready_cycle, failed, done)
    for offset, name in ((regs.PIN_STATUS, "PIN_STATUS"), (regs.MAP_RESULT, "MAP_RESULT"),
                         (regs.IRQ_STATUS, "IRQ_STATUS"), (regs.ERR_INFO, "ERR_INFO")):
        value = await bench.reg_read(offset)
        if value:
            bench.fail(f"{what}: {name} {value:#x} after the reset, expected 0")
    await bench.reg_check(regs.THRESH)
    migrations = await all_counters(bench, regs.BANK_MIGRATIONS)
    if any(migrations):
        bench.fail(f"{what}: BANK_MIGRATIONS {migrations} after the reset, expected zero")
    pages = bench.model.pages
    exact = pages.exact
    pages.exact = True
    for checked in [page] + others:
        pages.check_answer(checked, await bench.map_query(checked))
    pages.exact = exact
    await bench.drain()
    await bench.read_back(lines[::5], core_index=1)
    await flush_cores(bench)

    # pclk reset alone
    what = "pclk reset alone while a swap streams"
    await bench.reg_write(regs.THRESH, RESET_THRESH)
    lines, traffic = await reset_case_setup(bench, page, others, 1)
    before = await all_counters(bench, regs.BANK_MIGRATIONS)
    await bench.pin_start(page, dest)
    await wait_both_streaming(bench, (source, dest), 8)
    bench.apb.read_nowait(regs.PIN_STATUS)
    await bench.pclk_cycles(2)
    bench.dut.presetn.value = 0
    reset_start = bench.cycle
    await bench.pclk_cycles(1)
    bench.apb.clear()
    bench.apb._restart()
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
        getattr(bench.dut, f"s_apb_{name}").value = 0
    await bench.pclk_cycles(8)
    reset_end = bench.cycle
    _, _, slverr, data = await apb_read_as_reset_ends(bench, regs.THRESH)
    if slverr or data != RESET_THRESH:
        bench.fail(f"{what}: THRESH read presented as presetn rose gave {data:#x} with PSLVERR {slverr}, "
                   f"expected {RESET_THRESH:#x} without PSLVERR")
    status = await bench.pin_wait()
    log_pin(bench, page, dest, status)
    if not is_done(status):
        bench.fail(f"{what}: the pin of page {page:#x} to bank {dest} ended with PIN_STATUS {status:#x}, "
                   f"expected DONE")
    answer = await bench.map_query(page)
    pages.pin_done(page, dest, answer)
    after = await all_counters(bench, regs.BANK_MIGRATIONS)
    for bank in range(geometry.num_banks):
        want = before[bank] + (bank in (source, dest))
        if after[bank] != want:
            bench.fail(f"{what}: BANK_MIGRATIONS of bank {bank} went from {before[bank]} to {after[bank]}, "
                       f"expected {want}")
    requests = list(bench.model.history) + list(bench.model.requests.values())
    taken = sum(1 for request in requests if reset_start <= request.accepted <= reset_end)
    if not taken:
        bench.fail(f"{what}: no request was taken on the cluster ports during the reset")
    bench.stop_traffic()
    await bench.drain()
    await flush_cores(bench)
    await bench.sync_maps([page] + others)
    await bench.read_back(lines + traffic, core_index=2)
    await bench.drain()
    finish(bench, "weak_resets_mid_swap")


# A maintenance command refused for a full eviction buffer while fills take the freed entries

PRESSURE_BANK = 2
PRESSURE_SETS = (20, 21, 22, 23)
PRESSURE_CYCLES = 4000
# One write beat in DRIP_PERIOD cycles, so eviction entries free one at a time
DRIP_PERIOD = 25


def write_channels(bench, pattern):
    """Set the AW and W channels of both memories: "stop", "drip" or back to the bench's backpressure."""
    for memory in bench.memories:
        for channel in (memory.write_if.aw_channel, memory.write_if.w_channel):
            if pattern == "stop":
                channel.set_pause_generator(itertools.repeat(True))
            elif pattern == "drip":
                channel.set_pause_generator(itertools.cycle([False] + [True] * (DRIP_PERIOD - 1)))
            else:
                channel.set_pause_generator(pause_pattern(bench.rng, bench.options["axi_stall"]))


def answered_at_bank(bench, bank, since, until=None, misses=False):
    """Requests to lines of the bank answered from cycle since, only those that missed with misses set."""
    pages = bench.model.pages
    return sum(1 for request in bench.model.history
               if request.granted >= since and (until is None or request.granted <= until)
               and pages.live_bank(request.line << 6) == bank and (request.miss or not misses))


class EvictionKeep:
    """Allocations of one bank's eviction buffer from the first entry that frees after start until the
    maintenance command takes an entry, and those that took the last free entry before it did."""

    def __init__(self, bench, bank):
        self.bench = bench
        self.handles = bank_probes(bench, bank, ("evict_busy", "evict_alloc", "evict_alloc_maint"))
        self.entries = len(self.handles["evict_busy"].value)
        self.first_free = None
        self.command_alloc = None
        self.taken = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while self.command_alloc is None:
            await RisingEdge(self.bench.dut.clk)
            free = self.entries - bin(int(self.handles["evict_busy"].value)).count("1")
            if self.first_free is None and free:
                self.first_free = self.bench.cycle
            if self.first_free is None or not int(self.handles["evict_alloc"].value):
                continue
            if int(self.handles["evict_alloc_maint"].value):
                self.command_alloc = self.bench.cycle
            elif free == 1:
                self.taken.append(self.bench.cycle)


@cocotb.test()
async def test_maint_refused_under_fills(dut):
    """A flush refused for a full eviction buffer while fills with dirty victims wait for the freed entries.
    The first entry that frees after the refusal must go to the flush: no other operation may take the last
    free entry before the flush takes one. The flush must then end with its specified outcome."""
    bench = Bench(dut, SEED + 50, capacity=8, hints=0.0)
    await bench.start()
    bench.model.history = []
    bench.model.trace = []
    bank = PRESSURE_BANK
    pages = [page_in_bank(bench, bank, BASE_INDEX + 100 + k) for k in range(160)]
    for page in pages:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    cores = len(bench.cores)

    # Sets full of lines that only the L2 holds, dirty
    for number, page in enumerate(pages[:16]):
        for line in PRESSURE_SETS:
            core = (number + line) % cores
            await bench.access(core, "store", line_address(page, line), bench.rng.randbytes(64))
            await bench.access(core, "evict", line_address(page, line))
    target = line_address(pages[16], 40)
    await bench.access(0, "store", target, bench.rng.randbytes(64))
    await bench.access(0, "evict", target)
    what = f"flush of dirty line {target:#x} of bank {bank} refused for a full eviction buffer"

    # Misses with dirty victims, with no write leaving for memory
    fresh = [line_address(page, line) for page in pages[17:] for line in PRESSURE_SETS]
    bench.random_traffic(fresh, rate=0.3, stores=0.6, evictions=0.3)
    write_channels(bench, "stop")
    await bench.clk_cycles(1500)
    stalled_since = bench.cycle - 300
    if answered_at_bank(bench, bank, stalled_since):
        bench.fail(f"{what}: bank {bank} still answered requests 1,200 cycles after AXI writes stopped, so "
                   f"its eviction buffer is not full")

    check = Check(bench, FLUSH, target >> 6, what)
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_MAINT_DONE)
    result = {}
    cocotb.start_soon(irq_edge(bench, bench.cycle, result))
    issued = await maint_start(bench, FLUSH, address=target)
    keep = EvictionKeep(bench, bank)
    await bench.clk_cycles(200)
    status = await bench.reg_read(regs.MAINT_STATUS)
    if not status & regs.MAINT_BUSY:
        bench.fail(f"{what}: MAINT_STATUS {describe(status)} with every AXI write held, expected BUSY")

    # Writes leave one beat at a time while the fills go on
    write_channels(bench, "drip")
    drip_start = bench.cycle
    while bench.cycle - drip_start < PRESSURE_CYCLES and "end" not in result:
        await bench.clk_cycles(10)
    ended = result.get("end")
    fills = answered_at_bank(bench, bank, drip_start, ended, misses=True)
    bench.stop_traffic()
    write_channels(bench, "normal")
    status = await maint_wait(bench, what, limit=20000)
    finished = result.get("end", bench.cycle)
    check.status(status)
    check.snoops(keep=False)
    check.memory_holds_latest()
    check.done()
    await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)
    record("maint_refused_under_fills", {
        "drip_period": DRIP_PERIOD, "pressure_cycles": PRESSURE_CYCLES,
        "misses_answered_before_the_flush_ended": fills,
        "ended_during_pressure_after": None if ended is None else ended - issued,
        "ended_after": finished - issued,
        "first_entry_freed_after": None if keep.first_free is None else keep.first_free - issued,
        "entry_taken_after": None if keep.command_alloc is None else keep.command_alloc - issued,
        "last_free_entry_taken_by_others": len(keep.taken)})
    bench.log.info("%s: %d misses answered at bank %d under the pressure before the flush ended; the flush %s, "
                   "%d cycles after MAINT_CMD", what, fills, bank,
                   "ended under the pressure" if ended is not None else "outlasted the pressure",
                   finished - issued)
    if not fills:
        bench.fail(f"{what}: no miss was answered at bank {bank} while writes dripped and the flush waited, so "
                   f"no fill took a freed eviction entry")
    if keep.first_free is None or keep.command_alloc is None:
        bench.fail(f"{what}: no eviction entry freed after the command ({keep.first_free}), or the flush took "
                   f"none ({keep.command_alloc})")
    bench.log.info("%s: first entry freed at cycle %d, taken by the flush at cycle %d", what, keep.first_free,
                   keep.command_alloc)
    if keep.taken:
        bench.fail(f"{what}: other operations took the last free eviction entry {len(keep.taken)} times (cycles "
                   f"{keep.taken[:8]}) between the first release at cycle {keep.first_free} and the flush's "
                   f"allocation at cycle {keep.command_alloc}")
    await bench.drain()
    await flush_cores(bench)
    await bench.read_back([target] + fresh[::9])
    await bench.drain()
    finish(bench, "weak_maint_refused")


# A dirty line that meets an uncorrectable error while it moves and finds no way at the destination

class MoverPhases:
    """Cycles at which each bank's line mover took and finished its commands, and set or dropped a lock."""

    NAMES = ("xf_cmd_valid", "xf_cmd_ready", "xf_cmd_op", "xf_done_valid", "lock_valid")

    def __init__(self, bench, banks):
        self.bench = bench
        self.handles = {bank: bank_probes(bench, bank, self.NAMES) for bank in banks}
        self.events = {bank: {} for bank in banks}
        self.op = dict.fromkeys(banks)
        self.locked = dict.fromkeys(banks, 0)
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while self.running:
            await RisingEdge(self.bench.dut.clk)
            for bank, handle in self.handles.items():
                events = self.events[bank]
                if int(handle["xf_cmd_valid"].value) and int(handle["xf_cmd_ready"].value):
                    self.op[bank] = XF_OPS[int(handle["xf_cmd_op"].value)]
                    events.setdefault(f"{self.op[bank]}_start", self.bench.cycle)
                if int(handle["xf_done_valid"].value) and self.op[bank] is not None:
                    events.setdefault(f"{self.op[bank]}_done", self.bench.cycle)
                lock = int(handle["lock_valid"].value)
                if lock != self.locked[bank]:
                    events.setdefault("lock" if lock else "unlock", self.bench.cycle)
                    self.locked[bank] = lock

    async def wait_for(self, bank, name, limit=4000):
        start = self.bench.cycle
        while name not in self.events[bank]:
            await RisingEdge(self.bench.dut.clk)
            if self.bench.cycle - start > limit:
                self.bench.fail(f"bank {bank}: no {name} of the line mover within {limit} cycles")
        return self.events[bank][name]

    def stop(self):
        self.running = False


# Every even line of the page is in the L2 before the pin, so the destination reserves 32 ways. The
# moving line's index is odd and high, so it leaves late in the stream.
MOVING_LINE = 61
SET_FILLERS = 15


@cocotb.test()
@cocotb.parametrize(found=["moving", "before"])
async def test_poisoned_line_without_way(dut, found):
    """A dirty line enters the source frame after its presence scan, so the destination reserves no way for
    it, and the destination set fills up meanwhile. With found "moving" its double-bit error is found by
    the extraction, with "before" by a demand read before the lock. The line must be evicted at the
    destination as a flush would: written to memory as it is, IRQ_STATUS bit 5 and cause 5 with its PA,
    and read again from memory without the error flag."""
    bench = Bench(dut, SEED + 30 + (found == "before"), capacity=64, **QUIET)
    await bench.start()
    bench.model.trace = []
    bench.model.history = []
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    rams = BankRams(bench)
    geometry = bench.geometry
    source = 0
    dest = far_bank(bench, source)
    page = page_in_bank(bench, source, BASE_INDEX + 200)
    fillers = [page_in_bank(bench, dest, BASE_INDEX + 201 + k) for k in range(SET_FILLERS + 1)]
    for number in [page] + fillers:
        bench.memories[number & 1].write(number << 12, bench.rng.randbytes(4096))
    cores = len(bench.cores)
    for line in range(0, LINES_PER_PAGE, 2):
        await bench.access(line % cores, "load", line_address(page, line))
        await bench.access(line % cores, "evict", line_address(page, line))

    # The destination's set of the moving line holds one line of each of 15 pages, so its counter table
    # keeps an invalid entry and the swap takes a phantom frame with no line
    for number, filler in enumerate(fillers[:SET_FILLERS]):
        address = line_address(filler, MOVING_LINE)
        await bench.access(number % cores, "load", address)
        await bench.access(number % cores, "evict", address)
    before = await read_counters(bench)
    await clear_causes(bench)

    moving = line_address(page, MOVING_LINE)
    last_filler = line_address(fillers[SET_FILLERS], MOVING_LINE)
    what = f"dirty line {moving:#x} with a double-bit error found {found} the swap of page {page:#x} " \
           f"from bank {source} to bank {dest}"
    phases = MoverPhases(bench, (source, dest))
    written = await bench.pin_start(page, dest)
    scanned = await phases.wait_for(source, "scan_done")

    # After the scan: the line enters the source frame dirty, and the destination set fills up
    filling = bench.cores[2 % cores].load(last_filler)
    await bench.access(0, "store", moving, bench.rng.randbytes(64))
    await bench.access(0, "evict", moving)
    await bench.wait_access(filling)
    await bench.access(2 % cores, "evict", last_filler)
    await bench.clk_cycles(24)
    frame = bench.model.pages.frame_of(page)
    set_index = frame_set(geometry, frame, MOVING_LINE)
    try:
        way = rams.flip_data(source, set_index, frame, flip_bits(MOVING_LINE, 2))
    except PlacementError as error:
        bench.fail(f"{what}: {error}")
    bench.model.poison(moving >> 6, 2)
    if found == "before":
        read = await bench.access(1, "load", moving)
        if not read.err:
            bench.fail(f"{what}: the read before the lock came back without m_rdat_err")
        read_taken = read.request.granted
        seen = await capture(bench)
        judge_irq(bench, seen, [regs.IRQ_ECC], f"{what}, read before the lock")
        judge_log(bench, seen, f"{what}, read before the lock", regs.IRQ_ECC, (source,), {moving})
        await clear_causes(bench)
    lock = await phases.wait_for(source, "lock")
    bench.log.info("cycle %d: %s: scan done at %d, way %d of set %#x flipped, lock at %d", bench.cycle, what,
                   scanned, way, set_index, lock)
    if found == "before" and read_taken > lock:
        bench.fail(f"{what}: the poisoning read was answered at cycle {read_taken}, after the lock at {lock}")
    missing = [hex(line_address(filler, MOVING_LINE)) for filler in fillers
               if rams.way_of(dest, set_index, bench.model.pages.frame_of(filler)) is None]
    if missing or rams.invalid_ways(dest, set_index):
        bench.fail(f"{what}: set {set_index:#x} of bank {dest} is not full at the lock, lines {missing} missing")

    status = await bench.pin_wait()
    phases.stop()
    log_pin(bench, page, dest, status, written)
    if not is_done(status):
        bench.fail(f"{what}: PIN_STATUS {status:#x}, expected DONE")
    answer = await bench.map_query(page)
    bench.model.pages.pin_done(page, dest, answer)
    await bench.drain()

    # Written to memory as it is, once
    writes = [event for event in bench.model.trace if event[1] == "write" and event[2] == moving >> 6]
    if len(writes) != 1:
        bench.fail(f"{what}: {len(writes)} AXI writes of the line, expected one for its eviction")
    after = await read_counters(bench)
    # The error is counted once, by the extraction or by the read before the lock
    expected = {(source, regs.BANK_MIGRATIONS): 1, (dest, regs.BANK_MIGRATIONS): 1,
                (source, regs.BANK_ECC_UNCORRECTABLE): 1}
    compare_counters(bench, what, before, after, expected)
    seen = await capture(bench)
    if found == "moving":
        judge_irq(bench, seen, [regs.IRQ_ECC, regs.IRQ_POISON_FLUSH], what)
        judge_log(bench, seen, what, regs.IRQ_ECC, (source,), {moving})
        events = 2
    else:
        judge_irq(bench, seen, [regs.IRQ_POISON_FLUSH], what)
        judge_log(bench, seen, what, regs.IRQ_POISON_FLUSH, (dest,), {moving})
        events = 1
    if error_count(seen["info"]) != events or bool(seen["info"] >> 30 & 1) != (events > 1):
        bench.fail(f"{what}: ERR_INFO {seen['info']:#010x} counts {error_count(seen['info'])} errors, "
                   f"expected {events}")
    await clear_causes(bench)

    # Read again from memory, with the data as written and without the error flag
    bench.model.unpoison(moving >> 6)
    mark = len(bench.model.trace)
    access = await bench.access(3 % cores, "load", moving)
    reads = [event for event in bench.model.trace[mark:] if event[1] == "read" and event[2] == moving >> 6]
    if access.err or len(reads) != 1:
        bench.fail(f"{what}: a later read gave m_rdat_err {int(access.err)} with {len(reads)} AXI reads, "
                   f"expected the written data from one AXI read")
    await flush_cores(bench)
    addresses = [line_address(page, line) for line in range(0, LINES_PER_PAGE, 2)]
    addresses += [line_address(filler, MOVING_LINE) for filler in fillers]
    await bench.read_back(addresses)
    await bench.drain()
    finish(bench, f"weak_poisoned_without_way_{found}")


# A command by set and way on the way that a swap reserved at the destination

RESERVED_LINE = 61
PINNED_FILLERS = 15
# Cycles after the destination's lock at which the load of the leaving page's line and the command are
# written, one round each
SETWAY_ROUNDS = ((0, 12), (0, 40), (10, 0), (30, 0), (60, 0), (0, 90))


async def irq_edge(bench, start_cycle, result):
    """The first cycle from start_cycle in which irq is high, with only IRQ_STATUS bit 7 enabled."""
    while True:
        await RisingEdge(bench.dut.clk)
        if bench.cycle >= start_cycle and int(bench.dut.irq.value):
            result["end"] = bench.cycle
            return


async def reserved_way_round(bench, rams, number, load_at, command_at):
    geometry = bench.geometry
    cores = len(bench.cores)
    source = 0
    dest = far_bank(bench, source)
    page = page_in_bank(bench, source, BASE_INDEX + 300 + number * 20)
    leaving = page_in_bank(bench, dest, BASE_INDEX + 301 + number * 20)
    pinned = [page_in_bank(bench, dest, BASE_INDEX + 302 + number * 20 + k) for k in range(PINNED_FILLERS)]
    for each in [page, leaving] + pinned:
        bench.memories[each & 1].write(each << 12, bench.rng.randbytes(4096))

    # The leaving page has lines but none at the reserved index. The destination's set of that index holds a
    # line of each of 15 pages pinned in place, so the leaving page is the only frame the destination can
    # give up and the set has one invalid way, which the swap reserves for the arriving line.
    for line in (0, 2):
        await bench.access(line % cores, "load", line_address(leaving, line))
        await bench.access(line % cores, "evict", line_address(leaving, line))
    for k, other in enumerate(pinned):
        address = line_address(other, RESERVED_LINE)
        await bench.access(k % cores, "load", address)
        await bench.access(k % cores, "evict", address)
        await bench.pin_checked(other, dest, expect="done")
    arriving = line_address(page, RESERVED_LINE)
    await bench.access(1, "store", arriving, bench.rng.randbytes(64))
    await bench.access(1, "evict", arriving)
    await bench.access(1, "load", line_address(page, 5))
    await bench.access(1, "evict", line_address(page, 5))
    set_index = frame_set(geometry, leaving, RESERVED_LINE)
    await bench.clk_cycles(24)
    free = rams.invalid_ways(dest, set_index)
    if len(free) != 1:
        bench.fail(f"round {number}: set {set_index:#x} of bank {dest} has invalid ways {free}, expected exactly one")
    way = free[0]
    target = line_address(leaving, RESERVED_LINE)
    what = (f"round {number}: flush of bank {dest} set {set_index:#x} way {way}, the way reserved for line "
            f"{arriving:#x} of page {page:#x}, with a load of {target:#x} of the leaving page {leaving:#x} "
            f"{load_at} and the command {command_at} cycles after the lock")

    phases = MoverPhases(bench, (source, dest))
    await bench.pin_start(page, dest)
    lock = await phases.wait_for(dest, "lock")
    reader = 2 % cores
    mark = len(bench.model.trace)
    result = {}
    load = None
    for delay, action in sorted(((load_at, "load"), (command_at, "command"))):
        await bench.clk_cycles(max(0, lock + delay - bench.cycle))
        if action == "load":
            load = bench.cores[reader].load(target)
        else:
            issued = bench.cycle
            cocotb.start_soon(irq_edge(bench, issued, result))
            await bench.reg_write(regs.MAINT_CMD, maint_command(FLUSH, (dest, set_index, way)))
    status = await maint_wait(bench, what, limit=20000)
    pin_status = await bench.pin_wait()
    phases.stop()
    if not is_done(pin_status):
        bench.fail(f"{what}: PIN_STATUS {pin_status:#x}, expected DONE")
    bench.model.pages.pin_done(page, dest, await bench.map_query(page))
    await bench.wait_access(load)
    await bench.drain()
    await expect_irq(bench, [regs.IRQ_MAINT_DONE], what)

    trace = bench.model.trace[mark:]
    target_reads = [event[0] for event in trace if event[1] == "read" and event[2] == target >> 6]
    snoops = [event for event in trace if event[1] == "snoop" and event[2] == target >> 6]
    arriving_writes = [event[0] for event in trace if event[1] == "write" and event[2] == arriving >> 6]
    ended = result.get("end")
    unlock = phases.events[dest].get("unlock")
    reached = bool(target_reads) and ended is not None and target_reads[0] < ended
    under_lock = ended is not None and unlock is not None and ended < unlock
    outcome = {"round": number, "load_at": load_at, "command_at": command_at, "lock": lock, "unlock": unlock,
               "status": describe(status), "target_read": target_reads[0] if target_reads else None,
               "command_end": ended, "reached": reached, "under_lock": under_lock}
    bench.log.info("%s: %s", what, outcome)
    if status & regs.MAINT_ERROR or not status & regs.MAINT_DONE:
        bench.fail(f"{what}: MAINT_STATUS {describe(status)}, expected DONE")

    # The way held no line when the lock was set. The command may act on nothing, or on the line that
    # arrived in the way, but never on the leaving page's line, which never sat there.
    wrong = []
    if snoops or bench.cores[reader].state(target >> 6) == I:
        wrong.append(f"line {target:#x} of the leaving page was snooped at cycles {[event[0] for event in snoops]} "
                     f"and core {reader} holds {bench.cores[reader].state(target >> 6)}")
    if status & regs.MAINT_FOUND and len(arriving_writes) != 1:
        wrong.append(f"FOUND set, but the dirty arriving line {arriving:#x} was written {len(arriving_writes)} "
                     f"times")
    if not status & regs.MAINT_FOUND and arriving_writes:
        wrong.append(f"FOUND clear, but the arriving line {arriving:#x} was written to memory")
    outcome["wrong"] = wrong
    return outcome


@cocotb.test()
async def test_setway_on_reserved_way(dut):
    """A flush by set and way of the way that a swap reserved at the destination, written during the lock
    beside a load of the line of the same index of the page that leaves the destination's frame. Each
    round starts from a clk reset. Every round must reach the case: either the load's fill comes before
    the command ends, so a command that followed the leaving page's line would meet it, or the command
    ends while the destination's frame is still locked, decided on the way as it stood under the lock."""
    bench = Bench(dut, SEED + 60, capacity=32, **QUIET)
    await bench.start()
    bench.model.history = []
    bench.model.trace = []
    rams = BankRams(bench)
    outcomes = []
    for number, (load_at, command_at) in enumerate(SETWAY_ROUNDS):
        if number:
            await bench.clk_reset()
            await bench.wait_init()
            bench.model.trace = []
        await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_MAINT_DONE)
        outcomes.append(await reserved_way_round(bench, rams, number, load_at, command_at))
        await flush_cores(bench)
    record("setway_on_reserved_way", {"rounds": outcomes})
    wrong = [f"round {outcome['round']}: {'; '.join(outcome['wrong'])}" for outcome in outcomes if outcome["wrong"]]
    if wrong:
        bench.fail(f"{len(wrong)} of {len(outcomes)} commands on a reserved way acted on the wrong line: "
                   f"{' | '.join(wrong)}")
    missed = [outcome["round"] for outcome in outcomes if not (outcome["reached"] or outcome["under_lock"])]
    if missed:
        bench.fail(f"rounds {missed} had the leaving page's line filled after the command ended, and the "
                   f"command ended after the unlock: {outcomes}")
    finish(bench, "weak_setway_reserved")

