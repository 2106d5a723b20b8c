"""Top-level tests of interface promises where requests, commands and events meet."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from bench import Bench
from maint import check_in_l2, describe, maint_start, maint_wait
from model import I, S
from model import registers as regs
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
