"""Top-level tests of interface promises where requests, commands and events meet."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from bench import Bench
from maint import check_in_l2, describe, hold_write_responses, maint_start, maint_wait, settle
from model import LINES_PER_PAGE, E, I, M, S
from model import registers as regs
from swap_errors import BankRams
from zl2_gap_tests import pin_with_inverse_row
from zl2_top_tests import page_in_bank

SEED = int(os.environ.get("ZL2_SEED", "1"))

# Pages of these tests sit above those of the other top-level tests
BASE_INDEX = 2200

INFO_KEPT = regs.ERR_INFO_VALID | 0x1F << 16 | 0xF


async def new_bench(dut, **options):
    settings = {"capacity": 16}
    settings.update(options)
    bench = Bench(dut, SEED, **settings)
    await bench.start()
    bench.model.trace = []
    return bench


def fresh_line(bench, bank, index, line):
    """A line of a page homed at bank, with random data in memory."""
    address = page_in_bank(bench, bank, BASE_INDEX + index) << 12 | line << 6
    bench.memories[(address >> 12) & 1].write(address, bench.rng.randbytes(64))
    return address


def axi_reads(bench, line, mark=0):
    return [event for event in bench.model.trace[mark:] if event[1] == "read" and event[2] == line]


async def wait_reads(bench, lines, mark, limit=2000):
    """Wait until memory has taken a read address of every line."""
    start = bench.cycle
    while not all(axi_reads(bench, line, mark) for line in lines):
        await RisingEdge(bench.dut.clk)
        if bench.cycle - start > limit:
            missing = [line << 6 for line in lines if not axi_reads(bench, line, mark)]
            bench.fail(f"no AXI read of {len(missing)} lines within {limit} cycles, first {missing[0]:#x}")


async def wait_all(bench, accesses, limit=20000):
    for access in accesses:
        await bench.wait_access(access, limit)


def error_count(info):
    return (info & regs.ERR_INFO_COUNT_MASK) >> regs.ERR_INFO_COUNT_SHIFT


async def error_address(bench):
    low = await bench.reg_read(regs.ERR_ADDR_LO)
    high = await bench.reg_read(regs.ERR_ADDR_HI)
    return (high & 0xFFF) << 32 | (low & ~63 & 0xFFFFFFFF)


async def raw_write(bench, offset, value, error=False):
    """APB write that leaves the register model alone, for registers a write must not change."""
    await bench._apb_access(offset, True, value, error)


# AXI read error on a miss that others merged into

@cocotb.test()
async def test_read_error_reaches_merged_requests(dut):
    """Memory answers a miss with SLVERR while other cores' reads and stores of the line wait on it.
    Every request that was served by the failed read must carry m_rdat_err, a request served with good
    data must have been read again from memory, and the burst is one logged error."""
    bench = await new_bench(dut)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_AXI_READ)
    merged_total = 0

    for round_index in range(8):
        address = fresh_line(bench, round_index % banks, round_index, 5 + round_index)
        line = address >> 6
        mark = len(bench.model.trace)
        bench.memories[(address >> 12) & 1].armed_reads.add(line)

        # Open the miss and pile the others on it
        bench.hold_read_data()
        first_core = round_index % cores
        first = bench.cores[first_core].load(address)
        await wait_reads(bench, [line], mark)
        others = []
        followers = bench.rng.sample([core for core in range(cores) if core != first_core], 3)
        for step, core in enumerate(followers):
            kind = "store" if (round_index + step) % 3 == 0 else "load"
            access = bench.cores[core].store(address) if kind == "store" else bench.cores[core].load(address)
            others.append((core, access))
            await bench.clk_cycles(bench.rng.randint(0, 6))
        await bench.clk_cycles(20)
        bench.release_read_data()
        await wait_all(bench, [first] + [access for _, access in others])

        # Answers against the memory reads
        reads = axi_reads(bench, line, mark)
        failed_reads = [event for event in reads if event[4]]
        if len(failed_reads) != 1:
            bench.fail(f"line {address:#x}: {len(failed_reads)} failed AXI reads, expected the one armed")
        if not first.err:
            bench.fail(f"line {address:#x}: the miss whose AXI read failed was answered without m_rdat_err")
        erred = [core for core, access in others if access.err]
        merged_total += len(erred)
        if len(erred) < len(others) and len(reads) < 2:
            bench.fail(f"line {address:#x}: cores {[c for c, a in others if not a.err]} were served good data "
                       f"but memory was read only once, and that read failed")

        # One logged error per burst, at its bridge
        info = await bench.reg_read(regs.ERR_INFO)
        expected = regs.ERR_INFO_VALID | regs.bridge_source(address) << 16 | regs.IRQ_AXI_READ
        if info & INFO_KEPT != expected or error_count(info) != 1 or info & regs.ERR_INFO_MULTIPLE:
            bench.fail(f"line {address:#x}: ERR_INFO {info:#010x}, expected {expected:#010x} with a count of 1")
        if await error_address(bench) != address:
            bench.fail(f"line {address:#x}: ERR_ADDR {await error_address(bench):#x}")
        status = await bench.reg_read(regs.IRQ_STATUS)
        if not status >> regs.IRQ_AXI_READ & 1 or not int(bench.dut.irq.value):
            bench.fail(f"line {address:#x}: IRQ_STATUS {status:#x}, irq {int(bench.dut.irq.value)}")
        await bench.reg_write(regs.IRQ_STATUS, status)
        await bench.reg_write(regs.ERR_ADDR_HI, 0)

        # A line filled only by the failed read is not kept
        if not erred or len(erred) == len(others):
            if len(reads) == 1:
                spare = next(core for core in range(cores) if bench.cores[core].state(line) == I)
                await check_in_l2(bench, address, spare, f"line {address:#x}", expect_hit=False)
        for core in range(cores):
            if bench.cores[core].state(line) != I:
                await bench.access(core, "evict", address)

    bench.log.info("requests answered with the error flag beside the failed miss: %d", merged_total)
    if merged_total == 0:
        bench.fail("no request merged into a failed miss in eight rounds, so the case was not reached")
    await bench.drain()
    bench.finish("read_error_reaches_merged_requests")


# Error log under bursts of errors

@cocotb.test()
async def test_error_count_under_bursts(dut):
    """Bursts of AXI read errors on both bridges: ERR_INFO counts every burst once, saturates at 255,
    keeps the first error, and a write to ERR_ADDR_HI starts the log again."""
    bench = await new_bench(dut)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    index = 0

    async def burst(count):
        nonlocal index
        addresses = []
        for _ in range(count):
            address = fresh_line(bench, index % banks, 64 + index // 64, index % 64)
            bench.memories[(address >> 12) & 1].armed_reads.add(address >> 6)
            addresses.append(address)
            index += 1
        mark = len(bench.model.trace)
        bench.hold_read_data()
        accesses = [bench.cores[number % cores].load(address) for number, address in enumerate(addresses)]
        # Memory takes only as many reads as the bridges let out, so the rest follow the release
        await wait_reads(bench, [addresses[0] >> 6], mark)
        await bench.clk_cycles(150)
        bench.release_read_data()
        await wait_all(bench, accesses)
        for address, access in zip(addresses, accesses):
            if not access.err:
                bench.fail(f"load of {address:#x} after an AXI SLVERR answered without m_rdat_err")
        return addresses

    async def expect_log(count, addresses, what, first=None):
        info = await bench.reg_read(regs.ERR_INFO)
        logged = await error_address(bench)
        if first is not None and logged != first:
            bench.fail(f"{what}: ERR_ADDR {logged:#x}, expected the first error's line {first:#x}")
        if logged not in addresses:
            bench.fail(f"{what}: ERR_ADDR {logged:#x} is none of the failed lines")
        expected = regs.ERR_INFO_VALID | regs.bridge_source(logged) << 16 | regs.IRQ_AXI_READ
        if info & INFO_KEPT != expected:
            bench.fail(f"{what}: ERR_INFO {info:#010x}, expected source and cause {expected:#010x}")
        if error_count(info) != count:
            bench.fail(f"{what}: ERR_INFO {info:#010x} counts {error_count(info)} errors, expected {count}")
        if bool(info & regs.ERR_INFO_MULTIPLE) != (count > 1):
            bench.fail(f"{what}: ERR_INFO {info:#010x}, MULTIPLE expected {int(count > 1)}")

    # One error alone, then bursts behind it
    first = await burst(1)
    await expect_log(1, first, "one error")
    total = 1
    seen = list(first)
    for size in (40, 40):
        seen += await burst(size)
        total += size
        await expect_log(total, seen, f"{total} errors", first=first[0])

    # Saturation
    while total < 270:
        size = min(48, 270 - total)
        seen += await burst(size)
        total += size
    await expect_log(255, seen, f"{total} errors", first=first[0])
    status = await bench.reg_read(regs.IRQ_STATUS)
    if status & regs.IRQ_BITS != 1 << regs.IRQ_AXI_READ:
        bench.fail(f"IRQ_STATUS {status:#x} after AXI read errors only")

    # A write to ERR_ADDR_HI clears the log, and the next burst is logged afresh
    await bench.reg_write(regs.ERR_ADDR_HI, 0x5A5)
    info = await bench.reg_read(regs.ERR_INFO)
    if info:
        bench.fail(f"ERR_INFO {info:#010x} after a write to ERR_ADDR_HI, expected 0")
    last = await burst(24)
    await expect_log(24, last, "24 errors after the clear")
    await bench.drain()
    bench.finish("error_count_under_bursts")


# Maintenance command on a line whose miss is open

MAINT_CASES = (
    (regs.MAINT_CLEAN, "load"),
    (regs.MAINT_CLEAN, "store"),
    (regs.MAINT_INVALIDATE, "load"),
    (regs.MAINT_FLUSH, "load"),
    (regs.MAINT_FLUSH, "store"),
)
MAINT_NAMES = {regs.MAINT_CLEAN: "clean", regs.MAINT_INVALIDATE: "invalidate", regs.MAINT_FLUSH: "flush"}


@cocotb.test()
async def test_maint_waits_for_open_miss(dut):
    """A command by address written while the line's miss waits for memory acts on the line once the fill
    has been granted: FOUND is set, the requesting core's copy is snooped as the operation says, and the
    command stays BUSY while memory holds the data."""
    bench = await new_bench(dut)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_MAINT_DONE)
    number = 0
    for repeat in range(2):
        for op, kind in MAINT_CASES:
            address = fresh_line(bench, number % banks, 128 + number, 9 + number % 40)
            line = address >> 6
            core = (number * 3 + repeat) % cores
            what = f"{MAINT_NAMES[op]} of {address:#x} beside a {kind} miss of core {core}"
            number += 1
            mark = len(bench.model.trace)
            old_memory = bench.memory_line(address)

            bench.hold_read_data()
            access = bench.cores[core].store(address) if kind == "store" else bench.cores[core].load(address)
            await wait_reads(bench, [line], mark)
            bench.model.maint_lines.add(line)
            await maint_start(bench, op, address)
            await bench.clk_cycles(bench.rng.randint(40, 120))
            held = await bench.reg_read(regs.MAINT_STATUS)
            if not held & regs.MAINT_BUSY:
                bench.fail(f"{what}: MAINT_STATUS {describe(held)} while memory still holds the miss's data")
            bench.release_read_data()
            await bench.wait_access(access)
            if access.err:
                bench.fail(f"{what}: the miss was answered with m_rdat_err")
            latest = bench.model.value(line)
            status = await maint_wait(bench, what)
            bench.model.maint_lines.discard(line)

            # Flags
            written = kind == "store" and op != regs.MAINT_INVALIDATE
            expected = regs.MAINT_DONE | regs.MAINT_FOUND | (regs.MAINT_WRITTEN if written else 0)
            if status != expected:
                bench.fail(f"{what}: MAINT_STATUS {describe(status)}, expected {describe(expected)}")
            writes = [event for event in bench.model.trace[mark:] if event[1] == "write" and event[2] == line]
            if len(writes) != int(written):
                bench.fail(f"{what}: {len(writes)} AXI writes of the line, expected {int(written)}")

            # Copies and memory
            state = bench.cores[core].state(line)
            if op == regs.MAINT_CLEAN:
                if state != S:
                    bench.fail(f"{what}: core {core} holds {state} after the clean, expected S")
            elif state != I:
                bench.fail(f"{what}: core {core} holds {state} after the command, expected I")
            memory = bench.memory_line(address)
            if written and memory != latest:
                bench.fail(f"{what}: memory holds {memory.hex()}, expected {latest.hex()}")
            if not written and memory != old_memory:
                bench.fail(f"{what}: memory changed without a write")
            irq = await bench.reg_read(regs.IRQ_STATUS)
            if not irq >> regs.IRQ_MAINT_DONE & 1:
                bench.fail(f"{what}: IRQ_STATUS {irq:#x} lacks bit 7")
            await bench.reg_write(regs.IRQ_STATUS, irq)

            # The line stays in the L2 only after a clean
            spare = next(c for c in range(cores) if c != core and bench.cores[c].state(line) == I)
            await check_in_l2(bench, address, spare, what, expect_hit=op == regs.MAINT_CLEAN)
            if bench.cores[core].state(line) != I:
                await bench.access(core, "evict", address)
    await bench.drain()
    bench.finish("maint_waits_for_open_miss")


# Pins are forced swaps

@cocotb.test()
async def test_pins_ignore_enable_and_rate_cap(dut):
    """With migration disabled and the rate cap at its largest, pins still move pages one after another.
    PIN_CMD bank bits at and above log2(NUM_BANKS) are ignored, an unpin ignores the bank field, and
    every move counts once in BANK_MIGRATIONS of both banks."""
    bench = await new_bench(dut)
    banks = bench.geometry.num_banks
    cores = len(bench.cores)
    model_pages = bench.model.pages
    await bench.reg_write(regs.CTRL, 0)
    await bench.reg_write(regs.RATE_CAP, 0xFFFF)

    pages = [page_in_bank(bench, bank, 300 + bench.rng.randrange(64)) for bank in range(banks)]
    lines = []
    for page in pages:
        bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
        for line_index in bench.rng.sample(range(64), 6):
            address = page << 12 | line_index << 6
            lines.append(address)
            core = bench.rng.randrange(cores)
            await bench.access(core, "store" if line_index % 2 else "load", address)
    before = [await bench.reg_read(regs.bank_register(bank, regs.BANK_MIGRATIONS)) for bank in range(banks)]
    moves = [0] * banks

    async def pin(page, field, unpin=False):
        bank = field % banks
        home = model_pages.bank_of_frame(model_pages.frame_of(page))
        status, _, _ = await bench.pin(page, field, unpin)
        what = f"{'unpin' if unpin else 'pin'} of page {page:#x} with bank field {field:#x}"
        if status & (regs.PIN_DONE | regs.PIN_FAILED) != regs.PIN_DONE:
            cause = status >> regs.PIN_CAUSE_SHIFT & 0xF
            bench.fail(f"{what}: PIN_STATUS {status:#x} (cause {cause}), expected DONE")
        answer = await bench.map_query(page)
        if unpin:
            model_pages.unpinned(page, answer)
            if model_pages.bank_of_frame(answer.frame) != home:
                bench.fail(f"{what}: the page left bank {home}")
            return
        model_pages.pin_done(page, bank, answer)
        if home != bank:
            moves[home] += 1
            moves[bank] += 1

    # Every page to another bank, named with high bank bits set
    for number, page in enumerate(pages):
        target = (number + 1 + number % 2) % banks
        await pin(page, target | (0xF & ~(banks - 1)))
    for number, page in enumerate(pages):
        await pin(page, bench.rng.randrange(16), unpin=True)
    for number, page in enumerate(pages):
        await pin(page, number | ((number + 1) << bench.geometry.bank_bits) & 0xF)
    for page in pages:
        await pin(page, 0, unpin=True)

    await bench.migration_idle()
    after = [await bench.reg_read(regs.bank_register(bank, regs.BANK_MIGRATIONS)) for bank in range(banks)]
    for bank in range(banks):
        if after[bank] - before[bank] != moves[bank]:
            bench.fail(f"BANK_MIGRATIONS of bank {bank} rose by {after[bank] - before[bank]}, "
                       f"expected {moves[bank]}")
    await bench.read_back(lines, core_index=cores - 1)
    await bench.drain()
    bench.finish("pins_ignore_enable_and_rate_cap")


# Read-only and write-only registers

def read_only_offsets(bench):
    offsets = [offset for offset in regs.READ_ONLY if offset not in (regs.IRQ_STATUS, regs.ERR_ADDR_HI)]
    for bank in range(bench.geometry.num_banks):
        offsets += [regs.bank_register(bank, offset) for offset in regs.BANK_COUNTERS + (regs.BANK_STATUS,)]
    return offsets


@cocotb.test()
async def test_read_only_writes(dut):
    """After traffic, an AXI read error, a pin, a page query and a clean, writes to every read-only
    register change nothing and reads of the write-only ones give 0, both without PSLVERR. A write to
    ERR_ADDR_HI clears ERR_INFO and nothing else."""
    bench = await new_bench(dut)
    banks = bench.geometry.num_banks
    cores = len(bench.cores)
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)

    # State in every status register
    addresses = [fresh_line(bench, bank, 400 + bank, line) for bank in range(banks) for line in (3, 4, 5)]
    for number, address in enumerate(addresses):
        await bench.access(number % cores, "store" if number % 3 else "load", address)
        await bench.access((number + 1) % cores, "load", address)
    failing = fresh_line(bench, 1 % banks, 410, 7)
    bench.memories[(failing >> 12) & 1].armed_reads.add(failing >> 6)
    await bench.access(0, "load", failing)
    page = addresses[0] >> 12
    await bench.pin_checked(page, banks - 1, expect="done")
    await bench.map_query(page)
    await maint_start(bench, regs.MAINT_CLEAN, addresses[1])
    bench.model.maint_lines.add(addresses[1] >> 6)
    await maint_wait(bench, "clean")
    bench.model.maint_lines.discard(addresses[1] >> 6)
    await bench.drain()
    await bench.migration_idle()

    offsets = read_only_offsets(bench)
    before = {offset: await bench.reg_read(offset) for offset in offsets}
    irq_before = await bench.reg_read(regs.IRQ_STATUS)
    if not before[regs.ERR_INFO] >> 31 or not before[regs.PIN_STATUS] & regs.PIN_DONE:
        bench.fail(f"set-up left ERR_INFO {before[regs.ERR_INFO]:#x} PIN_STATUS {before[regs.PIN_STATUS]:#x}")
    for value in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5):
        for offset in offsets:
            await raw_write(bench, offset, value)
        for offset in offsets:
            seen = await bench.reg_read(offset)
            if seen != before[offset]:
                bench.fail(f"register {offset:#05x} read {before[offset]:#010x} and {seen:#010x} after a write "
                           f"of {value:#010x} to the read-only registers")

    # Write-only registers read 0 and start nothing
    for offset in regs.WRITE_ONLY:
        seen = await bench.reg_read(offset)
        if seen:
            bench.fail(f"read of write-only register {offset:#05x} gave {seen:#010x}")
    for offset in (regs.PIN_STATUS, regs.MAP_RESULT, regs.MAINT_STATUS):
        seen = await bench.reg_read(offset)
        if seen != before[offset]:
            bench.fail(f"register {offset:#05x} changed from {before[offset]:#x} to {seen:#x} after reads of "
                       f"the write-only registers")
    for offset in regs.READ_WRITE:
        await bench.reg_check(offset)

    # The clear by ERR_ADDR_HI
    await raw_write(bench, regs.ERR_ADDR_HI, 0xFFF)
    info = await bench.reg_read(regs.ERR_INFO)
    if info:
        bench.fail(f"ERR_INFO {info:#010x} after a write to ERR_ADDR_HI, expected 0")
    # ERR_ADDR is left out: whether it survives the clear is not specified
    for offset in offsets:
        if offset in (regs.ERR_INFO, regs.ERR_ADDR_LO):
            continue
        seen = await bench.reg_read(offset)
        if seen != before[offset]:
            bench.fail(f"register {offset:#05x} changed from {before[offset]:#010x} to {seen:#010x} with the "
                       f"ERR_INFO clear")
    irq = await bench.reg_read(regs.IRQ_STATUS)
    if irq != irq_before:
        bench.fail(f"IRQ_STATUS changed from {irq_before:#x} to {irq:#x} with the ERR_INFO clear")
    await bench.drain()
    bench.finish("read_only_writes")


# Byte strobes

STROBE_VALUES = {
    regs.CTRL: 0x00000005,
    regs.THRESH: 0x00001A05,
    regs.RATE_CAP: 0x0000C3A1,
    regs.IRQ_ENABLE: 0x000000A5,
    regs.PIN_PAGE: 0x9E3779B9,
    regs.MAINT_ADDR_LO: 0xDEADBEC0,
    regs.MAINT_ADDR_HI: 0x00000ABC,
}


@cocotb.test()
async def test_partial_strobes_write_whole(dut):
    """Writes with fewer than four strobes set are taken whole."""
    bench = await new_bench(dut)
    for offset, value in STROBE_VALUES.items():
        mask = regs.READ_WRITE[offset][1]
        for strobe in (0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x7, 0xE):
            pattern = bench.rng.getrandbits(32) & mask
            await bench.reg_write(offset, pattern)
            if pattern == value & mask:
                continue
            count = len(bench.apb_transfers)
            await bench.apb.write(offset, value, strb=strobe)
            while len(bench.apb_transfers) == count:
                await RisingEdge(bench.dut.pclk)
            if bench.apb_transfers[count][2]:
                bench.fail(f"write of {offset:#05x} with PSTRB {strobe:#x} completed with PSLVERR")
            seen = await bench.reg_read(offset)
            if seen & mask != value & mask:
                bench.fail(f"write of {value:#010x} to {offset:#05x} with PSTRB {strobe:#x} over {pattern:#010x} "
                           f"reads {seen:#010x}")
            bench.registers.write(offset, seen)
    await bench.reg_write(regs.CTRL, 0x0000000E)
    bench.finish("partial_strobes_write_whole")


# Page query cut by a pclk reset

@cocotb.test()
async def test_map_query_across_pclk_reset(dut):
    """A MAP_QUERY write abandoned by presetn while pready is low still completes its lookup, so the
    first reads after the reset give that page's frame and flags."""
    bench = await new_bench(dut)
    banks = bench.geometry.num_banks
    dut = bench.dut
    pages = [page_in_bank(bench, bank, 500 + bank) for bank in range(banks)]
    for number, page in enumerate(pages[:2]):
        await bench.pin_checked(page, (number + 2) % banks, expect="done")
    model_pages = bench.model.pages
    reached = 0
    lost = []

    for round_index in range(12):
        page = pages[round_index % len(pages)]
        other = pages[(round_index + 1) % len(pages)]
        await bench.map_query(other)

        # Cut the write of the query while it waits for pready
        bench.apb.write_nowait(regs.MAP_QUERY, page)
        delay = 2 + round_index % 3
        await bench.pclk_cycles(delay)
        in_access = int(dut.s_apb_penable.value) and not int(dut.s_apb_pready.value)
        dut.presetn.value = 0
        await bench.pclk_cycles(1)
        bench.apb.clear()
        bench.apb._restart()
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
            getattr(dut, f"s_apb_{name}").value = 0
        await bench.pclk_cycles(3 + bench.rng.randrange(4))
        dut.presetn.value = 1
        if not in_access:
            continue
        reached += 1

        # The lookup of the abandoned write
        start = bench.cycle
        while True:
            result = await bench.reg_read(regs.MAP_RESULT)
            if result & regs.MAP_DONE:
                break
            if bench.cycle - start > 2000:
                bench.fail(f"MAP_RESULT {result:#x} never showed DONE after a query of {page:#x} cut by presetn")
                break
        frame = (result >> regs.MAP_PHANTOM_SHIFT & 1) << 32 | await bench.reg_read(regs.MAP_FRAME)
        expected = model_pages.frame_of(page)
        moved = expected != page
        pinned = page in model_pages.pins
        if frame != expected or bool(result & regs.MAP_MOVED) != moved or bool(result & regs.MAP_PINNED) != pinned:
            lost.append(f"page {page:#x} cut {delay} pclk cycles after the write was queued: frame {frame:#x} "
                        f"result {result:#x}, expected frame {expected:#x} moved {int(moved)} pinned {int(pinned)}")
    if reached < 6:
        bench.fail(f"only {reached} of 12 resets fell while the MAP_QUERY write waited for pready")
    if lost:
        bench.fail(f"{len(lost)} of {reached} queries cut by presetn did not complete their lookup: {'; '.join(lost)}")
    bench.finish("map_query_across_pclk_reset")


# Register reads across the init sweep

@cocotb.test()
async def test_apb_during_init_sweep(dut):
    """Reads in a loop across a clk reset and its init sweep. ID and VERSION answer in every state, a
    clk-domain read that ends in the reset or before INIT_DONE rises gets PSLVERR and zero, and one that starts more than
    one clk and three pclk cycles after it is served normally."""
    bench = await new_bench(dut)
    dut = bench.dut
    # One clk and three pclk cycles, in clk cycles, rounded up
    late_cycles = 1 + (3 * 13 + 9) // 10
    for round_index in range(4):
        await bench.reg_write(regs.THRESH, 0x1000 | round_index + 3)
        dut.rst_n.value = 0
        await bench.clk_cycles(2)
        cocotb.start_soon(bench.clk_reset(bench.rng.randint(10, 30)))
        released = bench.cycle

        reads = []
        offsets = (regs.STATUS, regs.ID, regs.CONFIG, regs.VERSION, regs.THRESH)
        while bench.ports_ready is None or bench.cycle < bench.ports_ready + 80:
            offset = offsets[len(reads) % len(offsets)]
            count = len(bench.apb_transfers)
            started = bench.cycle
            await bench.apb.read(offset)
            while len(bench.apb_transfers) == count:
                await RisingEdge(dut.pclk)
            _, _, error, value = bench.apb_transfers[count]
            reads.append((offset, started, bench.cycle, error, value))
            if bench.cycle - released > bench.init_bound() + 200:
                bench.fail(f"cluster ports not ready {bench.cycle - released} cycles after rst_n rose")
                break
        ready = bench.ports_ready

        # INIT_DONE rises at least a cycle before the ports take requests
        early = late = 0
        for offset, started, ended, error, value in reads:
            what = f"read of {offset:#05x} from cycle {started} to {ended}, ports ready at {ready}"
            if offset in (regs.ID, regs.VERSION):
                want = regs.ID_VALUE if offset == regs.ID else regs.VERSION_VALUE
                if error or value != want:
                    bench.fail(f"{what}: PSLVERR {error} data {value:#x}, expected {want:#x}")
            elif ended < ready - 1:
                early += 1
                if not error or value:
                    bench.fail(f"{what}: PSLVERR {error} data {value:#x} in the init sweep, expected PSLVERR "
                               f"and zero")
            elif started > ready + late_cycles:
                late += 1
                if error:
                    bench.fail(f"{what}: PSLVERR after INIT_DONE")
                if offset == regs.STATUS and not value & 1:
                    bench.fail(f"{what}: STATUS {value:#x} lacks INIT_DONE")
                if offset == regs.THRESH and value != regs.READ_WRITE[regs.THRESH][0]:
                    bench.fail(f"{what}: THRESH {value:#x} after the clk reset, expected its reset value")
            elif error and value:
                bench.fail(f"{what}: PSLVERR with data {value:#x}")
        if early < 3 or late < 3:
            bench.fail(f"round {round_index}: {early} reads ended in the reset or the sweep and {late} started "
                       f"after it, expected at least three of each")
        bench.registers.reset_clk()
        await bench.reg_check(regs.THRESH)
    bench.finish("apb_during_init_sweep")


# An APB access right behind another one when a clk reset falls

# An access in flight at the reset edge ends within one clk and four pclk
# cycles (interface, Clocks and resets)
RESET_ANSWER_CLK = 1
RESET_ANSWER_PCLK = 4

BACK_TO_BACK_KINDS = ("map_query", "counter", "thresh", "pin_cmd")

# Reset edge in clk cycles from the first access cycle of the second access
BACK_TO_BACK_OFFSETS = (-2, -1, 0, 1, 2, 3)


def now_ps():
    return round(get_sim_time("ps"))


async def watch_apb_ends(dut, ends):
    edge = RisingEdge(dut.pclk)
    while True:
        await edge
        if int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) and int(dut.s_apb_pready.value):
            ends.append((now_ps(), int(dut.s_apb_paddr.value), int(dut.s_apb_pslverr.value),
                         int(dut.s_apb_prdata.value)))


async def read_any(bench, offset):
    """APB read that may end with PSLVERR; gives (PSLVERR, data)."""
    count = len(bench.apb_transfers)
    await bench.apb.read(offset)
    while len(bench.apb_transfers) == count:
        await RisingEdge(bench.dut.pclk)
    _, _, error, value = bench.apb_transfers[count]
    return error, value


def other_value(rng, offset):
    reset, mask = regs.READ_WRITE[offset]
    value = reset
    while value & mask == reset & mask:
        value = rng.getrandbits(32) & mask
    return value


async def back_to_back_setup(bench, kind, bank, number):
    """Registers away from their reset values and traffic in the bank; gives the second access."""
    rng = bench.rng
    banks = bench.geometry.num_banks
    cores = len(bench.cores)

    # Migration off, every other read-write register away from reset
    await bench.reg_write(regs.CTRL, 0)
    for offset in (regs.THRESH, regs.IRQ_ENABLE, regs.PIN_PAGE, regs.MAINT_ADDR_LO, regs.MAINT_ADDR_HI):
        await bench.reg_write(offset, other_value(rng, offset))

    # Misses in the bank, so its counters are not at zero
    lines = [fresh_line(bench, bank, 800 + 3 * number, line) for line in (1, 2, 9)]
    for index, address in enumerate(lines):
        await bench.access(index % cores, "store" if index == 1 else "load", address)
    misses = await bench.reg_read(regs.bank_register(bank, regs.BANK_MISSES))
    if not misses:
        bench.fail(f"BANK_MISSES of bank {bank} is 0 after three misses in it")

    page = page_in_bank(bench, bank, BASE_INDEX + 801 + 3 * number)
    if kind == "map_query":
        await bench.map_query(page_in_bank(bench, bank, BASE_INDEX + 802 + 3 * number))
        return {"offset": regs.MAP_QUERY, "write": True, "value": page, "page": page, "lines": lines}
    if kind == "counter":
        return {"offset": regs.bank_register(bank, regs.BANK_MISSES), "write": False, "value": misses,
                "lines": lines}
    if kind == "thresh":
        value = other_value(rng, regs.THRESH)
        while value == bench.registers.values[regs.THRESH]:
            value = other_value(rng, regs.THRESH)
        return {"offset": regs.THRESH, "write": True, "value": value, "lines": lines}
    await bench.reg_write(regs.PIN_PAGE, page)
    target = (bank + 1 + number % (banks - 1)) % banks
    return {"offset": regs.PIN_CMD, "write": True, "value": target, "page": page, "target": target,
            "lines": lines}


async def back_to_back_round(bench, kind, bank, number, offset, reset_cycles, problems):
    """One RATE_CAP write, the access of the kind right behind it, and a clk reset near its access phase.
    Gives when the access ended: before the reset, in flight at its edge, or begun in the reset."""
    dut = bench.dut
    clk_ps = round(bench.clk_ns * 1000)
    pclk_ps = round(bench.pclk_ns * 1000)
    second = await back_to_back_setup(bench, kind, bank, number)
    access = second["offset"]
    what = f"round {number} ({kind} at {access:#05x}, reset {offset:+d} clk from its access phase)"
    ends = []
    watcher = cocotb.start_soon(watch_apb_ends(dut, ends))

    # Both accesses queued, so the second one's setup phase follows the first one's last cycle
    bench.apb.write_nowait(regs.RATE_CAP, other_value(bench.rng, regs.RATE_CAP))
    if second["write"]:
        bench.apb.write_nowait(access, second["value"])
    else:
        bench.apb.read_nowait(access)

    # pready of the first access is seen half a pclk cycle before its last edge
    while True:
        await FallingEdge(dut.pclk)
        if (int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) and int(dut.s_apb_pready.value)
                and int(dut.s_apb_paddr.value) == regs.RATE_CAP):
            break
    first_end = now_ps() + pclk_ps // 2
    access_edge = first_end + 2 * pclk_ps
    target = access_edge + offset * clk_ps

    # rst_n changes on falling clk edges, so the rising edge after is the one that takes it
    while True:
        await FallingEdge(dut.clk)
        if now_ps() + clk_ps // 2 >= target:
            break
    dut.rst_n.value = 0
    fell = now_ps() + clk_ps // 2
    await bench.clk_cycles(reset_cycles)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    rose = now_ps() + clk_ps // 2

    # A held access is waited for, so that the failure can say when it ended
    waited = 0
    while not any(end[0] > first_end for end in ends) and waited < 400:
        await RisingEdge(dut.pclk)
        waited += 1
    watcher.cancel()
    first = [end for end in ends if end[0] == first_end]
    if not first or first[0][1] != regs.RATE_CAP or first[0][2]:
        bench.fail(f"{what}: the RATE_CAP write did not end cleanly at {first_end} ps as seen by the bench "
                   f"({first})")
    later = [end for end in ends if end[0] > first_end]
    if not later:
        bench.fail(f"{what}: no pready within 400 pclk cycles after rst_n rose")
    ended, address, error, data = later[0]
    if address != access:
        bench.fail(f"{what}: the access after RATE_CAP was {address:#05x}")
    if ended <= first_end + pclk_ps:
        bench.fail(f"{what}: the access ended {ended - first_end} ps after RATE_CAP, before its access phase")
    await bench.apb.wait()

    # The clk side cannot have served an access whose access phase began at or after the reset edge
    if ended <= fell:
        when = "before"
    elif access_edge < fell:
        when = "in_flight"
    else:
        when = "in_reset"
    cycles = -(-(ended - fell) // pclk_ps)
    bench.log.info(f"{what}: reset fell {fell - first_end} ps after RATE_CAP ended, access ended "
                   f"{ended - fell} ps ({cycles} pclk cycles) from the reset edge, PSLVERR {error}, {when}")
    limit = RESET_ANSWER_CLK * clk_ps + RESET_ANSWER_PCLK * pclk_ps
    if ended >= rose:
        problems.append(f"{what}: pready came {-(-(ended - rose) // pclk_ps)} pclk cycles after rst_n rose "
                        f"({cycles} after it fell, reset {reset_cycles} clk cycles)")
    elif ended - fell > limit:
        problems.append(f"{what}: pready came {ended - fell} ps after the reset edge, more than "
                        f"{RESET_ANSWER_CLK} clk and {RESET_ANSWER_PCLK} pclk cycles ({limit} ps)")
    if when == "in_reset" and not error:
        problems.append(f"{what}: its access phase began in the reset, yet it ended without PSLVERR")
    if error and data:
        problems.append(f"{what}: ended with PSLVERR and data {data:#x}, expected zero")
    if when == "before" and error:
        problems.append(f"{what}: ended before the reset with PSLVERR")
    if not error and not second["write"] and data != second["value"]:
        problems.append(f"{what}: ended without PSLVERR with {data:#x}, expected {second['value']:#x}")

    await back_to_back_after(bench, kind, bank, second, what, problems)
    return when


async def back_to_back_after(bench, kind, bank, second, what, problems):
    """INIT_DONE, the reset values, a normal access of the kind and a read-back of the round's lines."""
    start = bench.cycle
    while True:
        error, status = await read_any(bench, regs.STATUS)
        if not error and status & 1:
            break
        if error and status:
            problems.append(f"{what}: STATUS read in the init sweep gave PSLVERR with {status:#x}")
        if bench.cycle - start > bench.init_bound() + 200:
            bench.fail(f"{what}: INIT_DONE not set {bench.cycle - start} cycles after the reset")
    await bench.wait_init()

    # An access that starts within one clk and three pclk cycles of INIT_DONE may still fail
    await bench.clk_cycles(2)
    await bench.pclk_cycles(4)

    def expect(offset, seen, want, when):
        if seen != want:
            problems.append(f"{what}: register {offset:#05x} reads {seen:#010x} {when}, expected {want:#010x}")

    for offset, (reset, _) in regs.READ_WRITE.items():
        expect(offset, await bench.reg_read(offset), reset, "after the reset")
    for counter in regs.BANK_COUNTERS:
        offset = regs.bank_register(bank, counter)
        expect(offset, await bench.reg_read(offset), 0, "after the reset")

    # A dropped command that started late would show here
    await bench.clk_cycles(200)
    expect(regs.MAP_RESULT, await bench.reg_read(regs.MAP_RESULT), 0, "200 cycles after the reset")
    expect(regs.PIN_STATUS, await bench.reg_read(regs.PIN_STATUS), 0, "200 cycles after the reset")

    # A normal access of the same kind
    model_pages = bench.model.pages
    if kind == "map_query":
        page = second["page"]
        answer = await bench.map_query(page)
        if answer.frame != model_pages.frame_of(page) or answer.moved or answer.pinned:
            problems.append(f"{what}: query of page {page:#x} after the reset gave {answer}")
    elif kind == "counter":
        await bench.read_back(second["lines"][:1])
        expect(second["offset"], await bench.reg_read(second["offset"]), 1, "after one miss")
    elif kind == "thresh":
        await bench.reg_write(regs.THRESH, second["value"])
        await bench.reg_check(regs.THRESH)
    else:
        await bench.pin_checked(second["page"], second["target"], expect="done")
    await bench.read_back(second["lines"], core_index=len(bench.cores) - 1)
    await bench.drain()


@cocotb.test()
async def test_back_to_back_meets_clk_reset(dut):
    """A MAP_QUERY write, bank counter read, THRESH write or PIN_CMD write right behind a RATE_CAP write,
    with a clk reset falling a few clk cycles either side of its access phase. An access open at the
    reset edge must end within one clk and four pclk cycles, with PSLVERR and zero unless its access
    phase began before the reset edge, and after the init sweep every register reads its reset value."""
    bench = Bench(dut, SEED, capacity=16)
    await bench.start(clk_ns=2.5, pclk_ns=3.5)
    bench.model.trace = []
    # Our own checks catch a held access, and they say when it ended
    bench.apb.timeout_max = -1
    banks = bench.geometry.num_banks

    rounds = [(kind, offset) for offset in BACK_TO_BACK_OFFSETS for kind in BACK_TO_BACK_KINDS]
    problems = []
    met = {kind: 0 for kind in BACK_TO_BACK_KINDS}
    ends = {"before": 0, "in_flight": 0, "in_reset": 0}
    for number, (kind, offset) in enumerate(rounds):
        reset_cycles = 3000 if (kind, offset) == ("map_query", -1) else 300
        when = await back_to_back_round(bench, kind, number % banks, number, offset, reset_cycles, problems)
        ends[when] += 1
        if when != "before":
            met[kind] += 1
    total = sum(met.values())
    bench.log.info(f"{total} of {len(rounds)} accesses met the reset: {met}, {ends}")
    if problems:
        bench.fail(f"{len(problems)} problems in {len(rounds)} rounds, {total} of which met the reset: "
                   f"{'; '.join(problems)}")
    if 2 * total < len(rounds) or not all(met.values()):
        bench.fail(f"only {total} of {len(rounds)} accesses were still open when the reset fell ({met})")
    bench.finish("back_to_back_meets_clk_reset")


# A writeback that a downgrade overtook

@cocotb.test()
async def test_downgraded_writeback_keeps_sharer(dut):
    """Core 0 writes a line back while core 1 reads it. Where a downgrade took the data from the
    writeback buffer and the writeback was acknowledged, core 0 stays a sharer, so core 1 is granted S
    and is granted S again after it drops the line silently."""
    bench = await new_bench(dut)
    banks = bench.geometry.num_banks
    writer = bench.cores[0]
    acknowledged = []
    answer_ack = writer.writeback_ack

    def record_ack(tag):
        acknowledged.append(writer.requests[tag][0].line)
        answer_ack(tag)

    writer.writeback_ack = record_ack
    reached = 0
    for number in range(48):
        address = fresh_line(bench, number % banks, 600 + number, 11 + number % 40)
        line = address >> 6
        await bench.access(0, "store", address)
        mark = len(bench.model.trace)
        delay = number % 8
        if delay < 4:
            writeback = writer.evict(address)
            await bench.clk_cycles(delay)
            read = bench.cores[1].load(address)
        else:
            read = bench.cores[1].load(address)
            await bench.clk_cycles(delay - 4)
            writeback = writer.evict(address)
        await bench.wait_access(writeback)
        await bench.wait_access(read)

        downgraded = any(event[1] == "snoop" and event[2] == line and event[3] == 0 and event[4] == 1
                         for event in bench.model.trace[mark:])
        if not (downgraded and line in acknowledged):
            continue
        reached += 1
        what = f"line {address:#x} (delay {delay})"
        if read.state != 1:
            bench.fail(f"{what}: core 1 granted state code {read.state} after core 0's writeback was "
                       f"acknowledged, expected S")
        await bench.access(1, "evict", address)
        again = await bench.access(1, "load", address)
        if again.state != 1:
            bench.fail(f"{what}: core 1 granted state code {again.state} on a read after its silent drop, "
                       f"expected S while core 0 is still a sharer")
        await bench.access(1, "evict", address)
    bench.log.info("downgrades that took a writeback's data: %d of 48", reached)
    if reached < 4:
        bench.fail(f"only {reached} of 48 rounds had a downgrade take the writeback's data")
    await bench.drain()
    bench.finish("downgraded_writeback_keeps_sharer")


# A read error and a write error in one cycle at one bridge

# Cycles from releasing R to releasing B, so that B lands before, with, or after the failing last beat
RELEASE_DELAYS = (-1, 0, 1, 2)


def fail_last_beat_only(memory, lines):
    """Serve the first beat of a failing read of these lines, so that only the beat with RLAST fails."""
    read_if = memory.read_if
    failing_read = read_if._read

    async def read(address, length):
        if address >> 6 in lines and not address & 32:
            return read_if.read(address % read_if.size, length)
        return await failing_read(address, length)

    read_if._read = read


async def watch_responses(dut, bridge, log):
    """Every R beat and B response at one master, by edge, with its error and RLAST."""
    prefix = f"m_axi{bridge}_"
    signal = {name: getattr(dut, prefix + name) for name in
              ("rvalid", "rready", "rresp", "rlast", "bvalid", "bready", "bresp")}
    edge = 0
    while True:
        await RisingEdge(dut.clk)
        edge += 1
        if int(signal["rvalid"].value) and int(signal["rready"].value):
            log.append((edge, "r", int(signal["rresp"].value) != 0, int(signal["rlast"].value)))
        if int(signal["bvalid"].value) and int(signal["bready"].value):
            log.append((edge, "b", int(signal["bresp"].value) != 0, 1))


@cocotb.test()
async def test_read_and_write_error_same_cycle(dut):
    """A read burst whose last beat fails and a failed write meet at one bridge in 16 rounds, with B
    released before, with and after RLAST. Both are counted, and the read is logged unless the write
    came first."""
    bench = await new_bench(dut, axi_stall=0.0)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    await bench.reg_write(regs.IRQ_ENABLE, 1 << regs.IRQ_AXI_READ | 1 << regs.IRQ_AXI_WRITE)
    failing_lines = set()
    logs = []
    for bridge, memory in enumerate(bench.memories):
        fail_last_beat_only(memory, failing_lines)
        logs.append([])
        cocotb.start_soon(watch_responses(dut, bridge, logs[bridge]))
    same_cycle = 0

    for round_index in range(16):
        bridge = round_index % 2
        delay = RELEASE_DELAYS[round_index // 2 % len(RELEASE_DELAYS)]
        candidates = [bank for bank in range(banks) if page_in_bank(bench, bank, 0) & 1 == bridge]
        read_bank = candidates[round_index // 2 % len(candidates)]
        write_bank = candidates[(round_index // 2 + 1) % len(candidates)]
        read_address = fresh_line(bench, read_bank, 700 + round_index, 3 + round_index)
        write_address = fresh_line(bench, write_bank, 720 + round_index, 35 + round_index % 24)
        memory = bench.memories[bridge]
        read_channel = memory.read_if.r_channel
        write_channel = memory.write_if.b_channel
        what = f"round {round_index}: read of {read_address:#x} and clean of {write_address:#x}, B delay {delay}"

        # The written line dirty in the L2 alone
        owner = round_index % cores
        await bench.access(owner, "store", write_address, bench.rng.randbytes(64))
        await bench.access(owner, "evict", write_address)
        await bench.reg_write(regs.ERR_ADDR_HI, 0)
        await bench.reg_write(regs.IRQ_STATUS, regs.IRQ_BITS)

        # Both answers wait in memory
        read_channel.pause = True
        write_channel.pause = True
        read_line = read_address >> 6
        failing_lines.add(read_line)
        memory.read_if.failing[read_line] = 1
        memory.armed_reads.add(read_line)
        memory.armed_writes.add(write_address >> 6)
        load = bench.cores[(owner + 1) % cores].load(read_address)
        bench.model.maint_lines.add(write_address >> 6)
        await maint_start(bench, regs.MAINT_CLEAN, write_address)
        start = bench.cycle
        while read_channel.count() < 2 or write_channel.count() < 1:
            await RisingEdge(dut.clk)
            if bench.cycle - start > 2000:
                bench.fail(f"{what}: memory holds {read_channel.count()} R beats and {write_channel.count()} B "
                           f"responses after 2000 cycles, expected 2 and 1")
        mark = len(logs[bridge])

        # Release R and B with the round's spacing
        await FallingEdge(dut.clk)
        if delay < 0:
            write_channel.pause = False
            await FallingEdge(dut.clk)
            read_channel.pause = False
        else:
            read_channel.pause = False
            for _ in range(delay):
                await FallingEdge(dut.clk)
            write_channel.pause = False
        await bench.wait_access(load)
        status = await maint_wait(bench, what)
        bench.model.maint_lines.discard(write_address >> 6)
        failing_lines.discard(read_line)
        memory.read_if.failing.pop(read_line, None)

        # Answers at the ports
        if not load.err:
            bench.fail(f"{what}: the load was answered without m_rdat_err")
        expected_status = regs.MAINT_ERROR | regs.MAINT_FOUND | regs.MAINT_CAUSE_AXI_WRITE << regs.MAINT_CAUSE_SHIFT
        if status != expected_status:
            bench.fail(f"{what}: MAINT_STATUS {describe(status)}, expected {describe(expected_status)}")
        events = logs[bridge][mark:]
        read_errors = [edge for edge, kind, error, last in events if kind == "r" and error]
        read_last = [edge for edge, kind, error, last in events if kind == "r" and last]
        write_errors = [edge for edge, kind, error, last in events if kind == "b" and error]
        if len(read_errors) != 1 or read_errors != read_last or len(write_errors) != 1:
            bench.fail(f"{what}: memory answered {events}, expected one failing last R beat and one failing B")
        read_edge, write_edge = read_errors[0], write_errors[0]
        if read_edge == write_edge:
            same_cycle += 1

        # Both counted, the read logged unless the write came first
        info = await bench.reg_read(regs.ERR_INFO)
        if read_edge <= write_edge:
            cause, logged = regs.IRQ_AXI_READ, read_address
        else:
            cause, logged = regs.IRQ_AXI_WRITE, write_address
        expected = regs.ERR_INFO_VALID | regs.bridge_source(read_address) << 16 | cause
        timing = f"read error at edge {read_edge}, write error at edge {write_edge}"
        if info & INFO_KEPT != expected:
            bench.fail(f"{what}: {timing}, ERR_INFO {info:#010x}, expected source and cause {expected:#010x}")
        if error_count(info) != 2 or not info & regs.ERR_INFO_MULTIPLE:
            bench.fail(f"{what}: {timing}, ERR_INFO {info:#010x}, expected MULTIPLE and a count of 2")
        seen = await error_address(bench)
        if seen != logged:
            bench.fail(f"{what}: {timing}, ERR_ADDR {seen:#x}, expected {logged:#x}")
        irq = await bench.reg_read(regs.IRQ_STATUS)
        wanted = 1 << regs.IRQ_AXI_READ | 1 << regs.IRQ_AXI_WRITE
        if irq & wanted != wanted:
            bench.fail(f"{what}: IRQ_STATUS {irq:#x} lacks bit 3 or 4")

    bench.log.info("rounds with both errors in one cycle: %d of 16", same_cycle)
    if same_cycle < 3:
        bench.fail(f"only {same_cycle} of 16 rounds put the read and the write error in one cycle")
    await bench.drain()
    bench.finish("read_and_write_error_same_cycle")


# A victim lost to an inverse-table parity error

def cache_address(frame, address):
    # CPN[32] of a phantom frame would be PA bit 44, which ERR_ADDR does not have
    return (frame << 12 | address & 0xFC0) & (1 << 44) - 1


async def watch_writeback_answers(dut, cluster, log):
    """Every rsp transfer of one cluster as (core, tag, op, err)."""
    edge = RisingEdge(dut.clk)
    while True:
        await edge
        if int(dut.m_rsp_valid.value) >> cluster & 1 and int(dut.m_rsp_ready.value) >> cluster & 1:
            log.append((int(dut.m_rsp_core.value) >> cluster & 1, int(dut.m_rsp_id.value) >> 4 * cluster & 0xF,
                        int(dut.m_rsp_op.value) >> 2 * cluster & 3, int(dut.m_rsp_err.value) >> cluster & 1))


def native_fillers(bench, bank, skip_rows, count, first):
    """Pages that live in their own frame at the bank, outside the given inverse rows."""
    geometry = bench.geometry
    rows = geometry.remap_entries // 8
    pages = []
    index = first
    while len(pages) < count:
        page = page_in_bank(bench, bank, BASE_INDEX + index)
        index += 1
        if page >> geometry.bank_bits & rows - 1 not in skip_rows:
            pages.append(page)
    return pages


async def fill_set(bench, core, pages, line_index, stop=None):
    """Load and drop one line of each page, all in one set; stop(number) ends the walk early."""
    for number, page in enumerate(pages):
        address = page << 12 | line_index << 6
        bench.memories[page & 1].write(address, bench.rng.randbytes(64))
        await bench.access(core, "load", address)
        await bench.access(core, "evict", address)
        if stop is not None and await stop(number):
            return number + 1
    return len(pages)


@cocotb.test()
async def test_lost_victim_writeback_dropped(dut):
    """A moved page's dirty line is chosen as a victim after its inverse entry fails parity. It is lost
    without a write or a snoop and logged with its cache address, the owner's writeback is acknowledged
    with m_rsp_err and dropped, later reads of the page get m_rdat_err, and another line of the page is
    never chosen as a victim."""
    bench = await new_bench(dut)
    geometry = bench.geometry
    banks = geometry.num_banks
    rams = BankRams(bench)
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    home = SEED % banks
    dest = (home + 2) % banks
    page = page_in_bank(bench, home, 800)
    bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))
    frame, rows = await pin_with_inverse_row(bench, rams, page, dest)
    skip_rows = set(rows) | {frame >> geometry.bank_bits & geometry.remap_entries // 8 - 1}
    lost = page << 12 | 9 << 6
    kept = page << 12 | 21 << 6
    unread = page << 12 | 40 << 6
    old_memory = bench.memory_line(lost)
    answers = []
    cocotb.start_soon(watch_writeback_answers(dut, 0, answers))

    # Core 0 owns the line dirty, core 1 holds another line of the page
    await bench.access(0, "store", lost, bench.rng.randbytes(64))
    await bench.access(1, "load", kept)
    await settle(bench)
    await bench.reg_write(regs.ERR_ADDR_HI, 0)
    await bench.reg_write(regs.IRQ_STATUS, regs.IRQ_BITS)
    parity_before = [await bench.reg_read(regs.bank_register(bank, regs.BANK_PARITY)) for bank in range(banks)]
    rams.flip_inverse_rows(dest, rows)
    mark = len(bench.model.trace)

    # Fills of the set until one needs the lost line's way
    async def remap_error_seen(number):
        return await bench.reg_read(regs.IRQ_STATUS) >> regs.IRQ_REMAP_PARITY & 1

    fillers = native_fillers(bench, dest, skip_rows, 40, 0)
    used = await fill_set(bench, 2, fillers, 9, remap_error_seen)
    if not await remap_error_seen(0):
        bench.fail(f"{used} fills of set 9 of bank {dest} and no remap parity error: the line was never a victim")
    bench.log.info("remap parity error after %d fills of the set", used)
    await settle(bench, 60)

    # The line is lost: no write, no snoop, logged with its cache address
    what = f"line {lost:#x} in frame {frame:#x} of bank {dest}, inverse rows {rows} failing parity"
    events = [event for event in bench.model.trace[mark:] if event[2] == lost >> 6]
    if events:
        bench.fail(f"{what}: the lost line was written or snooped: {events}")
    if bench.cores[0].state(lost >> 6) != M:
        bench.fail(f"{what}: core 0 holds {bench.cores[0].state(lost >> 6)}, expected M left in place")
    info = await bench.reg_read(regs.ERR_INFO)
    cause = info & 0xF
    bench.log.info("ERR_INFO %#010x after the loss", info)
    if info & (regs.ERR_INFO_VALID | 0x1F << 16) != regs.ERR_INFO_VALID | dest << 16 or cause not in (0, 2):
        bench.fail(f"{what}: ERR_INFO {info:#010x}, expected bank {dest} with cause 0 or 2")
    if error_count(info) != 2 or not info & regs.ERR_INFO_MULTIPLE:
        bench.fail(f"{what}: ERR_INFO {info:#010x}, expected MULTIPLE and a count of 2 (loss and remap parity)")
    if cause == 0:
        low = await bench.reg_read(regs.ERR_ADDR_LO)
        high = await bench.reg_read(regs.ERR_ADDR_HI)
        seen = (high & 0xFFF) << 32 | low & ~63 & 0xFFFFFFFF
        if seen != cache_address(frame, lost):
            bench.fail(f"{what}: ERR_ADDR {seen:#x}, expected the cache address {cache_address(frame, lost):#x}")
    irq = await bench.reg_read(regs.IRQ_STATUS)
    wanted = 1 << regs.IRQ_ECC | 1 << regs.IRQ_REMAP_PARITY
    if irq & 0x7F != wanted:
        bench.fail(f"{what}: IRQ_STATUS {irq:#x}, expected bits 0 and 2")
    for bank in range(banks):
        parity = await bench.reg_read(regs.bank_register(bank, regs.BANK_PARITY))
        if parity - parity_before[bank] != int(bank == dest):
            bench.fail(f"{what}: BANK_PARITY of bank {bank} rose by {parity - parity_before[bank]}, "
                       f"expected {int(bank == dest)}")

    # The owner's writeback is acknowledged with the error flag and dropped
    for line_index in range(LINES_PER_PAGE):
        bench.model.quarantine(page << 6 | line_index)
    count = len(answers)
    writeback = await bench.access(0, "evict", lost)
    tag = writeback.request.ident
    mine = [answer for answer in answers[count:] if answer[0] == 0 and answer[1] == tag]
    if mine != [(0, tag, 2, 1)]:
        bench.fail(f"{what}: the writeback was answered {mine} as (core, tag, op, err), expected an "
                   f"acknowledgment (op 2) with m_rsp_err")
    await settle(bench, 60)
    if bench.memory_line(lost) != old_memory:
        bench.fail(f"{what}: memory changed after the writeback of the lost line")

    # Every later read of the page carries the error flag
    for address in (lost, unread):
        access = await bench.access(3, "load", address)
        if not access.err:
            bench.fail(f"{what}: a load of {address:#x} after the loss was answered without m_rdat_err")

    # No other line of the inverse set is a victim again
    await bench.reg_write(regs.ERR_ADDR_HI, 0)
    mark = len(bench.model.trace)
    fillers = native_fillers(bench, dest, skip_rows, 20, 100)
    await fill_set(bench, 2, fillers, 21)
    await settle(bench, 60)
    events = [event for event in bench.model.trace[mark:] if event[2] == kept >> 6]
    if events:
        bench.fail(f"line {kept:#x} of the quarantined inverse set was written or snooped by 20 fills of its "
                   f"set: {events}")
    info = await bench.reg_read(regs.ERR_INFO)
    if info & regs.ERR_INFO_VALID:
        bench.fail(f"20 fills beside line {kept:#x} of the quarantined inverse set logged ERR_INFO {info:#010x}")
    if bench.cores[1].state(kept >> 6) != E:
        bench.fail(f"core 1 holds line {kept:#x} in {bench.cores[1].state(kept >> 6)}, expected E")
    await bench.access(1, "evict", kept)
    await bench.drain()
    bench.finish("lost_victim_writeback_dropped")


# TLB-fill hints beside requests

HINT_QUIET = {"rdat_stall": 0.0, "rsp_stall": 0.0, "snp_stall": 0.0, "req_gap": 0.0, "wdat_gap": 0.0,
              "snoop_delay": 0, "data_delay": 0, "axi_stall": 0.0, "hints": 0.0, "capacity": 64}
HINT_STEPS = 240
HINT_SETTLE = 60


def flood_hints(bench, pages, rng):
    """Offer a hint on every cluster in every cycle, mostly for the script's pages. The hint is placed
    before the bench drives its inputs, because the bench takes a hint as sent once it has driven it."""
    drive = bench._drive

    def drive_with_hints():
        for cluster in bench.clusters:
            if cluster.hint is None:
                page = rng.choice(pages) if rng.random() < 0.8 else rng.getrandbits(32)
                cluster.hint = (rng.randrange(2), page)
        drive()

    bench._drive = drive_with_hints
    return drive


async def count_hints(dut, taken):
    while True:
        await RisingEdge(dut.clk)
        taken[0] += bin(int(dut.s_hint_valid.value) & int(dut.s_hint_ready.value)).count("1")


def hint_script_lines(bench):
    """Lines that overflow one set of bank 1, and lines of pages that pins move."""
    banks = bench.geometry.num_banks
    crowded = [page_in_bank(bench, 1 % banks, 1000 + index) << 12 | 5 << 6 for index in range(20)]
    moved_pages = [page_in_bank(bench, bank, 1040 + bank) for bank in range(banks)]
    moved = [page << 12 | line << 6 for page in moved_pages for line in (2, 5, 33)]
    return crowded + moved, moved_pages


async def hint_phase(bench, flood, script_seed):
    """Pins and one request at a time from a fixed script, each with the port events it caused."""
    model = bench.model
    banks = bench.geometry.num_banks
    cores = len(bench.cores)
    rng = random.Random(script_seed)
    addresses, moved_pages = hint_script_lines(bench)
    taken = [0]
    counter = cocotb.start_soon(count_hints(bench.dut, taken))
    drive = None
    if flood:
        pages = sorted({address >> 12 for address in addresses})
        drive = flood_hints(bench, pages, random.Random(script_seed + 1))
    await bench.reg_write(regs.CTRL, 0)
    record = []

    for number, page in enumerate(moved_pages):
        status = await bench.pin_checked(page, (number + 1 + number % 2) % banks, expect="done")
        frame = model.pages.frame_of(page)
        record.append(("pin", page, status, model.pages.bank_of_frame(frame)))
        bench.log.info("page %#x pinned in frame %#x", page, frame)

    for step in range(HINT_STEPS):
        core_index = rng.randrange(cores)
        address = rng.choice(addresses)
        data = rng.randbytes(64)
        held = bench.cores[core_index].state(address >> 6) != I
        choice = rng.random()
        kind = "evict" if held and choice < 0.3 else "store" if choice < 0.6 else "load"
        mark = len(model.trace)
        access = await bench.access(core_index, kind, address, data if kind == "store" else None)
        await bench.clk_cycles(HINT_SETTLE)
        # Snoops to different cores and accesses to different lines may come in any order
        events = sorted((event[1:] for event in model.trace[mark:]), key=repr)
        record.append((step, kind, core_index, address, access.state, access.err, events))

    counters = []
    for bank in range(banks):
        counters.append([await bench.reg_read(regs.bank_register(bank, offset)) for offset in regs.BANK_COUNTERS])
    record.append(("counters", counters))
    if drive is not None:
        bench._drive = drive
    counter.cancel()
    for core_index in range(cores):
        for line in bench.cores[core_index].held_lines():
            await bench.access(core_index, "evict", line << 6)
    await bench.drain()
    return record, taken[0]


@cocotb.test()
async def test_hints_change_nothing(dut):
    """The same script of pins and 240 requests runs without hints and, after a clk reset, with a hint
    offered on every cluster in every cycle. Every answer of each request, the snoops and memory accesses
    it caused (in any order) and every BANK counter must be the same in both runs."""
    bench = await new_bench(dut, **HINT_QUIET)
    script_seed = SEED * 7919
    quiet, _ = await hint_phase(bench, False, script_seed)

    await bench.clk_reset(10)
    await bench.wait_init()
    bench.model.trace = []
    hinted, taken = await hint_phase(bench, True, script_seed)

    bench.log.info("hints taken: %d", taken)
    if taken < 2000:
        bench.fail(f"only {taken} hints were taken in the hinted run")
    if len(quiet) != len(hinted):
        bench.fail(f"the runs recorded {len(quiet)} and {len(hinted)} steps")
    for without, beside in zip(quiet, hinted):
        if without != beside:
            bench.fail(f"without hints {without}, with hints {beside}")
    bench.finish("hints_change_nothing")


# Maintenance command on a line whose writeback is in flight

# Cycles from the writeback request to the MAINT_CMD write (negative: the command is written first)
WRITEBACK_OFFSETS = (-40, -28, -20, -12, -4, 4)


@cocotb.test()
async def test_maint_meets_writeback(dut):
    """A clean, flush or invalidate by address meets the owner's writeback of the dirty line, with the
    MAINT_CMD write begun from 40 cycles before to 4 cycles after the writeback request. Clean and flush must
    write the latest data once and end with WRITTEN, invalidate must write nothing, and the line stays in
    the L2 only after a clean."""
    bench = await new_bench(dut)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    operations = (regs.MAINT_CLEAN, regs.MAINT_FLUSH, regs.MAINT_INVALIDATE)
    number = 0
    snooped = 0
    for repeat in range(2):
        for offset in WRITEBACK_OFFSETS:
            for op in operations:
                address = fresh_line(bench, number % banks, 1100 + number, 6 + number % 50)
                line = address >> 6
                core = (number + repeat) % cores
                number += 1
                what = f"{MAINT_NAMES[op]} of {address:#x} at {offset} cycles from core {core}'s writeback"
                await bench.access(core, "store", address, bench.rng.randbytes(64))
                latest = bench.model.value(line)
                old_memory = bench.memory_line(address)
                mark = len(bench.model.trace)
                bench.model.maint_lines.add(line)
                await bench.reg_write(regs.MAINT_ADDR_LO, address & 0xFFFFFFC0)
                await bench.reg_write(regs.MAINT_ADDR_HI, address >> 32)

                # The two in the round's order
                if offset >= 0:
                    writeback = bench.cores[core].evict(address)
                    await bench.clk_cycles(offset)
                    await bench.reg_write(regs.MAINT_CMD, op)
                else:
                    command = cocotb.start_soon(bench.reg_write(regs.MAINT_CMD, op))
                    await bench.clk_cycles(-offset)
                    writeback = bench.cores[core].evict(address)
                    await command
                await bench.wait_access(writeback)
                status = await maint_wait(bench, what)
                bench.model.maint_lines.discard(line)

                # Flags, memory writes and memory
                if any(event[1] == "snoop" and event[2] == line and event[3] == core
                       for event in bench.model.trace[mark:]):
                    snooped += 1
                written = op != regs.MAINT_INVALIDATE
                expected = regs.MAINT_DONE | regs.MAINT_FOUND | (regs.MAINT_WRITTEN if written else 0)
                if status != expected:
                    bench.fail(f"{what}: MAINT_STATUS {describe(status)}, expected {describe(expected)}")
                writes = [event for event in bench.model.trace[mark:] if event[1] == "write" and event[2] == line]
                if len(writes) != int(written):
                    bench.fail(f"{what}: {len(writes)} AXI writes of the line, expected {int(written)}")
                memory = bench.memory_line(address)
                if memory != (latest if written else old_memory):
                    bench.fail(f"{what}: memory holds {memory.hex()}, expected "
                               f"{(latest if written else old_memory).hex()}")
                if not written:
                    # Invalidate drops the dirty data, so memory holds the line's value from now on
                    bench.model.forget(line)
                if bench.cores[core].state(line) != I:
                    bench.fail(f"{what}: core {core} holds {bench.cores[core].state(line)} after its writeback")
                irq = await bench.reg_read(regs.IRQ_STATUS)
                if not irq >> regs.IRQ_MAINT_DONE & 1:
                    bench.fail(f"{what}: IRQ_STATUS {irq:#x} lacks bit 7")
                await bench.reg_write(regs.IRQ_STATUS, irq)

                # The line stays in the L2 only after a clean
                spare = (core + 1) % cores
                await check_in_l2(bench, address, spare, what, expect_hit=op == regs.MAINT_CLEAN)

    # Both orders must have occurred
    bench.log.info("rounds in which the command snooped the writing core: %d of %d", snooped, number)
    if not 4 <= snooped <= number - 4:
        bench.fail(f"the command snooped the writing core in {snooped} of {number} rounds, expected at least "
                   f"4 with and 4 without")
    await bench.drain()
    bench.finish("maint_meets_writeback")


# A snoop held back by a grant that the cluster has not taken

# (first request, second request, second core in the first one's cluster)
GRANT_CASES = (
    ("load", "store", False),
    ("load", "store", True),
    ("store", "load", False),
    ("store", "store", True),
    ("upgrade", "load", False),
    ("upgrade", "store", True),
)
GRANT_HOLD = 300


@cocotb.test()
async def test_snoop_waits_for_taken_grant(dut):
    """A core's grant waits on rdat or rsp backpressure for 300 cycles while another core asks for the
    line. No snoop may reach the first core before it has taken the grant's last beat or its rsp, the
    second request must wait for that, and both must then end in the states their requests ask for."""
    bench = await new_bench(dut, rdat_stall=0.0, rsp_stall=0.0)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    for repeat in range(2):
        for number, (first_kind, second_kind, same_cluster) in enumerate(GRANT_CASES):
            index = repeat * len(GRANT_CASES) + number
            address = fresh_line(bench, index % banks, 1200 + index, 12 + index)
            line = address >> 6
            first = (index * 2 + repeat) % cores
            second = first ^ 1 if same_cluster else (first + 2) % cores
            what = f"{first_kind} by core {first} then {second_kind} by core {second} of {address:#x}"

            # An upgrade needs the line shared first
            if first_kind == "upgrade":
                helper = next(core for core in range(cores) if core not in (first, second))
                await bench.access(helper, "load", address)
                await bench.access(first, "load", address)
                await bench.access(helper, "evict", address)
            stall = "rsp_stall" if first_kind == "upgrade" else "rdat_stall"

            # The first grant waits for the cluster
            bench.options[stall] = 1.0
            mark = len(bench.model.trace)
            access = bench.cores[first].store(address) if first_kind != "load" else bench.cores[first].load(address)
            request = access.request
            start = bench.cycle
            while request.granted < 0:
                await RisingEdge(dut.clk)
                if bench.cycle - start > 2000:
                    bench.fail(f"{what}: the first request was not answered within 2000 cycles")
            other = bench.cores[second].store(address) if second_kind == "store" else bench.cores[second].load(address)
            held_until = bench.cycle + GRANT_HOLD
            await bench.clk_cycles(GRANT_HOLD)
            if other.request.accepted < 0:
                bench.fail(f"{what}: the second request was not taken while the first grant waited")
            if other.done.is_set():
                bench.fail(f"{what}: the second request completed while the first grant waited")
            bench.options[stall] = 0.0
            await bench.wait_access(access)
            taken = bench.cycle
            await bench.wait_access(other)

            # Snoops of the first core only after its grant
            snoops = [event for event in bench.model.trace[mark:] if event[1] == "snoop" and event[2] == line
                      and event[3] == first]
            if not snoops:
                bench.fail(f"{what}: core {first} was never snooped")
            early = [event for event in snoops if event[0] < held_until]
            if early:
                bench.fail(f"{what}: core {first} was snooped at cycle {early[0][0]}, before it took its grant "
                           f"(after cycle {held_until}, done by {taken})")
            if access.err or other.err:
                bench.fail(f"{what}: answered with an error flag")

            # States the requests ask for
            want_first = I if second_kind == "store" else S
            want_second = M if second_kind == "store" else S
            if bench.cores[first].state(line) != want_first or bench.cores[second].state(line) != want_second:
                bench.fail(f"{what}: cores hold {bench.cores[first].state(line)} and "
                           f"{bench.cores[second].state(line)}, expected {want_first} and {want_second}")
            for core in (first, second):
                if bench.cores[core].state(line) != I:
                    await bench.access(core, "evict", address)
    await bench.drain()
    bench.finish("snoop_waits_for_taken_grant")


# Counters beside merged requests

HIT_COUNTERS = (regs.BANK_LOCAL_HITS, regs.BANK_REMOTE_HITS, regs.BANK_MISSES)


async def hit_counters(bench):
    return [[await bench.reg_read(regs.bank_register(bank, offset)) for offset in HIT_COUNTERS]
            for bank in range(bench.geometry.num_banks)]


@cocotb.test()
async def test_merged_requests_not_counted(dut):
    """Every other core reads or stores a line while its miss waits for memory. The miss counts once in
    BANK_MISSES of its bank, the requests merged into it count nowhere, and a later hit by each core
    counts as local or remote by the core's stop."""
    bench = await new_bench(dut, hints=0.0)
    geometry = bench.geometry
    cores = len(bench.cores)
    banks = geometry.num_banks
    for round_index in range(12):
        bank = round_index % banks
        address = fresh_line(bench, bank, 1300 + round_index, 20 + round_index)
        line = address >> 6
        what = f"round {round_index}, line {address:#x} of bank {bank}"
        before = await hit_counters(bench)

        # One miss and three requests behind it
        mark = len(bench.model.trace)
        bench.hold_read_data()
        first_core = round_index % cores
        first = bench.cores[first_core].load(address)
        await wait_reads(bench, [line], mark)
        others = []
        for step, core in enumerate(core for core in range(cores) if core != first_core):
            kind = "store" if (round_index + step) % 4 == 0 else "load"
            others.append(bench.cores[core].store(address) if kind == "store" else bench.cores[core].load(address))
        start = bench.cycle
        while any(access.request.accepted < 0 for access in others):
            await RisingEdge(dut.clk)
            if bench.cycle - start > 500:
                bench.fail(f"{what}: requests behind the miss not taken within 500 cycles")
        await bench.clk_cycles(60)
        bench.release_read_data()
        await wait_all(bench, [first] + others)
        reads = axi_reads(bench, line, mark)
        if len(reads) != 1:
            bench.fail(f"{what}: {len(reads)} AXI reads of the line, expected the one miss")
        after = await hit_counters(bench)
        for number in range(banks):
            expected = [0, 0, int(number == bank)]
            seen = [(now - then) & 0xFFFFFFFF for then, now in zip(before[number], after[number])]
            if seen != expected:
                bench.fail(f"{what}: local hits, remote hits and misses of bank {number} rose by {seen}, "
                           f"expected {expected}")

        # Plain hits afterwards
        for core in range(cores):
            if bench.cores[core].state(line) != I:
                await bench.access(core, "evict", address)
        before = await hit_counters(bench)
        local = 0
        for core in range(cores):
            await bench.access(core, "load", address)
            await bench.access(core, "evict", address)
            local += geometry.is_local(core, bank)
        after = await hit_counters(bench)
        seen = [(now - then) & 0xFFFFFFFF for then, now in zip(before[bank], after[bank])]
        if seen != [local, cores - local, 0]:
            bench.fail(f"{what}: {cores} hits after the fill raised local hits, remote hits and misses by {seen}, "
                       f"expected {[local, cores - local, 0]}")
    await bench.drain()
    bench.finish("merged_requests_not_counted")


# A line read again while its write to memory waits for B

@cocotb.test()
async def test_reread_waits_for_write_response(dut):
    """Dirty lines leave the L2 through fills of their set while memory holds every B response, and
    other cores read them again at once. No line may be read from memory before its write has its
    response, and every read must return the written data."""
    bench = await new_bench(dut, capacity=24)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    reread_total = 0
    for round_index in range(4):
        bank = round_index % banks
        line_index = 44 + round_index
        dirty = [fresh_line(bench, bank, 1400 + 40 * round_index + number, line_index) for number in range(6)]
        fillers = [fresh_line(bench, bank, 1406 + 40 * round_index + number, line_index) for number in range(24)]
        what = f"round {round_index}, set {line_index} of bank {bank}"

        # Dirty lines in the L2 alone
        for number, address in enumerate(dirty):
            core = number % cores
            await bench.access(core, "store", address, bench.rng.randbytes(64))
            await bench.access(core, "evict", address)

        # Fills push them out while B waits
        mark = len(bench.model.trace)
        hold_write_responses(bench, True)
        fills = [bench.cores[number % cores].load(address) for number, address in enumerate(fillers)]
        start = bench.cycle
        written = []
        while bench.cycle - start < 1500 and len(written) < len(dirty):
            await RisingEdge(dut.clk)
            written = [address for address in dirty
                       if any(event[1] == "write" and event[2] == address >> 6 for event in bench.model.trace[mark:])]
        if len(written) < 2:
            bench.fail(f"{what}: only {len(written)} dirty lines were written out within 1500 cycles")

        # Read again at once, each by a core that did not write it
        rereads = []
        for number, address in enumerate(written):
            core = (dirty.index(address) + 1 + number % (cores - 1)) % cores
            while not bench.cores[core].can_start(address >> 6):
                core = (core + 1) % cores
            rereads.append((address, bench.cores[core].load(address)))
        await bench.clk_cycles(300)
        early = [address for address in written
                 if any(event[1] == "read" and event[2] == address >> 6 for event in bench.model.trace[mark:])]
        if early:
            bench.fail(f"{what}: lines {[hex(address) for address in early]} were read from memory while the "
                       f"write response was held")
        hold_write_responses(bench, False)
        await wait_all(bench, fills + [access for _, access in rereads])
        for address, access in rereads:
            if access.err or access.data != bench.model.value(address >> 6):
                bench.fail(f"{what}: the read of {address:#x} after its writeback returned "
                           f"{access.data.hex() if access.data else None} with err {int(access.err)}")
        reread_total += len(rereads)

        for core in range(cores):
            for line in bench.cores[core].held_lines():
                await bench.access(core, "evict", line << 6)
    bench.log.info("lines read again while their write waited: %d", reread_total)
    await bench.drain()
    bench.finish("reread_waits_for_write_response")


# Maintenance command on a line whose miss fails

@cocotb.test()
async def test_maint_waits_for_failed_miss(dut):
    """A clean, invalidate or flush by address written while the line's miss waits on a read that fails.
    The command stays BUSY until memory answers, then finds no line (DONE with FOUND clear) and writes
    nothing, and the miss is answered with m_rdat_err."""
    bench = await new_bench(dut)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    operations = (regs.MAINT_CLEAN, regs.MAINT_INVALIDATE, regs.MAINT_FLUSH)
    for number in range(12):
        op = operations[number % 3]
        kind = "store" if number % 2 else "load"
        address = fresh_line(bench, number % banks, 1500 + number, 30 + number)
        line = address >> 6
        core = (number * 3 + 1) % cores
        what = f"{MAINT_NAMES[op]} of {address:#x} beside a failing {kind} miss of core {core}"
        mark = len(bench.model.trace)
        bench.memories[(address >> 12) & 1].armed_reads.add(line)

        bench.hold_read_data()
        access = bench.cores[core].store(address) if kind == "store" else bench.cores[core].load(address)
        await wait_reads(bench, [line], mark)
        bench.model.maint_lines.add(line)
        await maint_start(bench, op, address)
        await bench.clk_cycles(bench.rng.randint(40, 120))
        held = await bench.reg_read(regs.MAINT_STATUS)
        if not held & regs.MAINT_BUSY:
            bench.fail(f"{what}: MAINT_STATUS {describe(held)} while memory still holds the miss's data")
        bench.release_read_data()
        await bench.wait_access(access)
        status = await maint_wait(bench, what)
        bench.model.maint_lines.discard(line)

        if not access.err:
            bench.fail(f"{what}: the miss was answered without m_rdat_err")
        if status != regs.MAINT_DONE:
            bench.fail(f"{what}: MAINT_STATUS {describe(status)}, expected {describe(regs.MAINT_DONE)}")
        writes = [event for event in bench.model.trace[mark:] if event[1] == "write" and event[2] == line]
        if writes:
            bench.fail(f"{what}: {len(writes)} AXI writes of a line that was never filled")
        irq = await bench.reg_read(regs.IRQ_STATUS)
        wanted = 1 << regs.IRQ_AXI_READ | 1 << regs.IRQ_MAINT_DONE
        if irq & wanted != wanted:
            bench.fail(f"{what}: IRQ_STATUS {irq:#x} lacks bit 3 or 7")
        await bench.reg_write(regs.IRQ_STATUS, irq)
        await bench.reg_write(regs.ERR_ADDR_HI, 0)

        # The next load reads memory again
        spare = (core + 1) % cores
        await check_in_l2(bench, address, spare, what, expect_hit=False)
    await bench.drain()
    bench.finish("maint_waits_for_failed_miss")


# A snoop that meets a request of the snooped core

@cocotb.test()
async def test_snoop_meets_pending_request(dut):
    """Core A dropped its E copy silently and asks for the line again as core B stores to it. Where B is
    served first, A is snooped while its request waits, answers as a core in I, and then gets the data
    B wrote."""
    bench = await new_bench(dut, rdat_stall=0.0, rsp_stall=0.0, snp_stall=0.0, req_gap=0.0)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    reached = 0
    for number in range(40):
        address = fresh_line(bench, number % banks, 1600 + number, number % 60)
        line = address >> 6
        dropper = number % cores
        writer = (dropper + 1 + number // cores % (cores - 1)) % cores
        await bench.access(dropper, "load", address)
        await bench.access(dropper, "evict", address)
        mark = len(bench.model.trace)
        delay = number % 5
        store = bench.cores[writer].store(address, bench.rng.randbytes(64))
        await bench.clk_cycles(delay)
        load = bench.cores[dropper].load(address)
        request = load.request
        await wait_all(bench, [store, load])

        snooped_pending = any(event[1] == "snoop" and event[2] == line and event[3] == dropper
                              and event[0] >= request.issued for event in bench.model.trace[mark:])
        if snooped_pending and load.data == store.data:
            reached += 1
        if load.err or store.err:
            bench.fail(f"line {address:#x}: answered with an error flag")
        for core in (dropper, writer):
            if bench.cores[core].state(line) != I:
                await bench.access(core, "evict", address)
    bench.log.info("rounds in which the waiting core was snooped and then got the stored data: %d of 40", reached)
    if reached < 4:
        bench.fail(f"only {reached} of 40 rounds snooped a core while its request for the line waited")
    await bench.drain()
    bench.finish("snoop_meets_pending_request")


# Read errors at both bridges in one cycle

@cocotb.test()
async def test_bridge_errors_same_cycle(dut):
    """Reads whose last beat fails are answered at both bridges, with bridge 1 released one cycle before,
    with or one cycle after bridge 0, in 12 rounds. Both errors are counted, and the earlier is logged,
    or bridge 0 (the lower source) when both fall in one cycle."""
    bench = await new_bench(dut, axi_stall=0.0)
    cores = len(bench.cores)
    banks = bench.geometry.num_banks
    failing_lines = set()
    logs = []
    for bridge, memory in enumerate(bench.memories):
        fail_last_beat_only(memory, failing_lines)
        logs.append([])
        cocotb.start_soon(watch_responses(dut, bridge, logs[bridge]))
    same_cycle = 0

    for round_index in range(12):
        delay = (-1, 0, 1)[round_index % 3]
        addresses = []
        for bridge in range(2):
            candidates = [bank for bank in range(banks) if page_in_bank(bench, bank, 0) & 1 == bridge]
            bank = candidates[round_index % len(candidates)]
            addresses.append(fresh_line(bench, bank, 1700 + 2 * round_index + bridge, 8 + round_index))
        what = f"round {round_index}: reads of {addresses[0]:#x} and {addresses[1]:#x}, bridge 1 delay {delay}"
        await bench.reg_write(regs.ERR_ADDR_HI, 0)
        await bench.reg_write(regs.IRQ_STATUS, regs.IRQ_BITS)

        # Both reads wait in memory
        channels = [memory.read_if.r_channel for memory in bench.memories]
        for channel in channels:
            channel.pause = True
        loads = []
        for bridge, address in enumerate(addresses):
            line = address >> 6
            failing_lines.add(line)
            bench.memories[bridge].read_if.failing[line] = 1
            bench.memories[bridge].armed_reads.add(line)
            loads.append(bench.cores[(round_index + bridge) % cores].load(address))
        start = bench.cycle
        while any(channel.count() < 2 for channel in channels):
            await RisingEdge(dut.clk)
            if bench.cycle - start > 2000:
                bench.fail(f"{what}: memory holds {[channel.count() for channel in channels]} R beats after "
                           f"2000 cycles, expected 2 at each bridge")
        marks = [len(log) for log in logs]

        # Release with the round's spacing
        await FallingEdge(dut.clk)
        first, second = (channels[1], channels[0]) if delay < 0 else (channels[0], channels[1])
        first.pause = False
        for _ in range(abs(delay)):
            await FallingEdge(dut.clk)
        second.pause = False
        await wait_all(bench, loads)
        for bridge, address in enumerate(addresses):
            failing_lines.discard(address >> 6)
            bench.memories[bridge].read_if.failing.pop(address >> 6, None)
            if not loads[bridge].err:
                bench.fail(f"{what}: the load of {address:#x} was answered without m_rdat_err")

        # Both counted, the earlier logged, bridge 0 on a tie
        edges = []
        for bridge in range(2):
            failed = [edge for edge, kind, error, last in logs[bridge][marks[bridge]:] if kind == "r" and error]
            if len(failed) != 1:
                bench.fail(f"{what}: bridge {bridge} answered {logs[bridge][marks[bridge]:]}, expected one "
                           f"failing R beat")
            edges.append(failed[0])
        same_cycle += edges[0] == edges[1]
        logged = 0 if edges[0] <= edges[1] else 1
        info = await bench.reg_read(regs.ERR_INFO)
        expected = regs.ERR_INFO_VALID | (regs.ERR_SOURCE_BRIDGE + logged) << 16 | regs.IRQ_AXI_READ
        timing = f"errors at edges {edges[0]} and {edges[1]}"
        if info & INFO_KEPT != expected or error_count(info) != 2 or not info & regs.ERR_INFO_MULTIPLE:
            bench.fail(f"{what}: {timing}, ERR_INFO {info:#010x}, expected {expected:#010x} with MULTIPLE and "
                       f"a count of 2")
        seen = await error_address(bench)
        if seen != addresses[logged]:
            bench.fail(f"{what}: {timing}, ERR_ADDR {seen:#x}, expected {addresses[logged]:#x}")

    bench.log.info("rounds with both errors in one cycle: %d of 12", same_cycle)
    if same_cycle < 3:
        bench.fail(f"only {same_cycle} of 12 rounds put both read errors in one cycle")
    await bench.drain()
    bench.finish("bridge_errors_same_cycle")
