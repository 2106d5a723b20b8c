"""Top-level cocotb tests of data and parity errors met by a swap, checked against the reference model."""

import os

import cocotb

from bench import Bench
from maint import CODE_BITS, IRQ_NAMES, clear_error_log, counter
from model import LINES_PER_PAGE, E, I, S
from model import registers as regs
from swap_errors import BankRams, PlacementError, frame_set, wait_stream
from zl2_mig_tests import cause_of, far_bank, finish, flush_cores, is_done, line_address, log_pin
from zl2_top_tests import page_in_bank

SEED = int(os.environ.get("ZL2_SEED", "1"))

BASE_INDEX = 700
SOURCE_BANK = 0

# Lines of every page, as offsets from its marker line, by what holds them before the swap. A frame's
# lines leave in index order, so the errors placed when its marker leaves reach these lines first, and
# the last filler's marker (line 15) plus the largest offset stays within the page.
CLASSES = {
    "l2_dirty": 18,
    "shared": 24,
    "modified": 30,
    "exclusive": 36,
    "l2_clean": 42,
    "shared_dirty": 48,
}
PLAIN = ("l2_dirty", "l2_clean")
# Further lines of the pin's page, and the lines of the pages that take traffic during the swap, in no set
# that an error here can quarantine
SOURCE_EXTRA = (2, 5, 9, 13)
BYSTANDER_LINES = (1, 3, 7, 11, 15, 62)

COUNTERS = (regs.BANK_MIGRATIONS, regs.BANK_ECC_CORRECTED, regs.BANK_ECC_UNCORRECTABLE, regs.BANK_PARITY)
COUNTER_NAMES = {regs.BANK_MIGRATIONS: "BANK_MIGRATIONS", regs.BANK_ECC_CORRECTED: "BANK_ECC_CORRECTED",
                 regs.BANK_ECC_UNCORRECTABLE: "BANK_ECC_UNCORRECTABLE", regs.BANK_PARITY: "BANK_PARITY"}


def flip_bits(line, count):
    """Bits of one code word of the data row, the word chosen by the line."""
    word = (line * 5) % 8
    return tuple(word * CODE_BITS + bit for bit in ((3, 10) if count == 2 else (13,)))


class SwapCase:
    """A pin of one page from the source bank to a far bank whose every counter entry is valid, so the
    destination gives up the frame of one of its 16 filler pages and both directions carry lines."""

    def __init__(self, bench, index, classes, rich_fillers):
        self.bench = bench
        geometry = bench.geometry
        self.source = SOURCE_BANK
        self.dest = far_bank(bench, self.source)
        self.third = next(bank for bank in range(geometry.num_banks) if bank not in (self.source, self.dest))
        base = BASE_INDEX + index * 64
        self.page = page_in_bank(bench, self.source, base)
        self.fillers = [page_in_bank(bench, self.dest, base + 1 + j) for j in range(16)]
        self.bystanders = [page_in_bank(bench, bank, base + 20 + k) for bank in range(geometry.num_banks)
                           if bank != self.dest for k in range(2)]
        self.classes = classes
        self.rich_fillers = rich_fillers
        self.lines = {}
        self.partner = None
        self.marker = {}
        for page in [self.page] + self.fillers + self.bystanders:
            bench.memories[page & 1].write(page << 12, bench.rng.randbytes(4096))

    def class_line(self, page, name):
        return (self.marker[page] + CLASSES[name]) % LINES_PER_PAGE

    async def prepare_line(self, address, name, cores):
        bench = self.bench
        a, b, c = cores
        if name == "l2_clean":
            await bench.access(a, "load", address)
            await bench.access(a, "evict", address)
        elif name == "l2_dirty":
            await bench.access(a, "store", address, bench.rng.randbytes(64))
            await bench.access(a, "evict", address)
        elif name == "shared":
            await bench.access(a, "load", address)
            await bench.access(b, "load", address)
        elif name == "exclusive":
            await bench.access(a, "load", address)
        elif name == "modified":
            await bench.access(a, "store", address, bench.rng.randbytes(64))
        elif name == "shared_dirty":
            await bench.access(c, "store", address, bench.rng.randbytes(64))
            await bench.access(c, "evict", address)
            await bench.access(a, "load", address)
            await bench.access(b, "load", address)
        else:
            raise ValueError(name)

    async def prepare(self):
        bench = self.bench
        cores = len(bench.cores)
        self.marker[self.page] = 0
        for j, page in enumerate(self.fillers):
            self.marker[page] = j
        for number, page in enumerate([self.page] + self.fillers):
            names = self.classes if page == self.page or self.rich_fillers else PLAIN
            rotation = [(number + k) % cores for k in range(3)]
            await self.prepare_line(line_address(page, self.marker[page]), "l2_clean", rotation)
            self.lines[page] = [self.marker[page]]
            for name in names:
                line = self.class_line(page, name)
                await self.prepare_line(line_address(page, line), name, rotation)
                self.lines[page].append(line)
        for number, line in enumerate(SOURCE_EXTRA):
            rotation = [(number + k) % cores for k in range(3)]
            await self.prepare_line(line_address(self.page, line), "shared" if number % 2 else "l2_dirty", rotation)
            self.lines[self.page].append(line)
        self.traffic = [line_address(page, line) for page in self.bystanders for line in BYSTANDER_LINES]
        for address in self.traffic[::3]:
            await bench.access(0, "load", address)

    def frame(self, page):
        return self.bench.model.pages.frame_of(page)

    def holders(self, line):
        return {core: state for core, state in self.bench.model.states.get(line, {}).items() if state != I}


async def new_bench(dut, seed):
    bench = Bench(dut, seed, capacity=96)
    await bench.start()
    bench.model.trace = []
    bench.model.history = []
    await bench.reg_write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    return bench


async def read_counters(bench):
    return {(bank, offset): await counter(bench, bank, offset)
            for bank in range(bench.geometry.num_banks) for offset in COUNTERS}


async def bank_status(bench):
    return [await counter(bench, bank, regs.BANK_STATUS) for bank in range(bench.geometry.num_banks)]


def compare_counters(bench, what, before, after, expected):
    for key, value in after.items():
        want = (before[key] + expected.get(key, 0)) & 0xFFFFFFFF
        if value != want:
            bank, offset = key
            bench.fail(f"{what}: {COUNTER_NAMES[offset]} of bank {bank} went from {before[key]} to {value}, "
                       f"expected {want}")


async def capture(bench):
    """IRQ_STATUS, ERR_INFO and the logged line as they are now; irq must follow IRQ_STATUS, every cause
    being enabled."""
    status = await bench.reg_read(regs.IRQ_STATUS)
    await bench.clk_cycles(8)
    if int(bench.dut.irq.value) != bool(status):
        bench.fail(f"irq {int(bench.dut.irq.value)} with IRQ_STATUS {status:#x} and every cause enabled")
    info = await bench.reg_read(regs.ERR_INFO)
    low = await bench.reg_read(regs.ERR_ADDR_LO)
    high = await bench.reg_read(regs.ERR_ADDR_HI)
    return {"irq": status, "info": info, "address": (high & 0xFFF) << 32 | (low & ~63 & 0xFFFFFFFF)}


def judge_irq(bench, seen, bits, what):
    """IRQ_STATUS must have held exactly the bits."""
    want = 0
    for bit in bits:
        want |= 1 << bit
    if seen["irq"] != want:
        names = ", ".join(IRQ_NAMES[bit] for bit in range(8) if (seen["irq"] >> bit) & 1) or "none"
        bench.fail(f"{what}: IRQ_STATUS {seen['irq']:#x} ({names}), expected {want:#x}")


def judge_log(bench, seen, what, cause=None, sources=(), addresses=None):
    """ERR_INFO (and ERR_ADDR when addresses is given) must have held the first error, or nothing."""
    info = seen["info"]
    if cause is None:
        if info >> 31:
            bench.fail(f"{what}: ERR_INFO {info:#010x} logged an error where none was expected")
        return
    source = (info >> 16) & 0x1F
    if not info >> 31 or info & 0xF != cause or source not in sources:
        bench.fail(f"{what}: ERR_INFO {info:#010x}, expected valid with cause {cause} from bank "
                   f"{' or '.join(str(s) for s in sources)}")
    if addresses is not None and seen["address"] not in addresses:
        listing = ", ".join(f"{address:#x}" for address in sorted(addresses))
        bench.fail(f"{what}: ERR_ADDR {seen['address']:#x}, expected one of the lines with the error ({listing})")


async def clear_causes(bench):
    await bench.reg_write(regs.IRQ_STATUS, regs.IRQ_BITS)
    await clear_error_log(bench)


async def run_pin(bench, case, inject, limit=20000):
    """Pin the case's page to the destination while inject() places the errors, and check that the pin
    moved the page into the frame that streamed."""
    page = case.page
    task = cocotb.start_soon(inject())
    bench.random_traffic(case.traffic, rate=0.1, evictions=0.0, max_outstanding=2)
    written = await bench.pin_start(page, case.dest)
    bench.log.info("cycle %d: PIN_CMD written, page %#x to bank %d", written, page, case.dest)
    status = await bench.pin_wait(limit)
    log_pin(bench, page, case.dest, status, written)
    bench.stop_traffic()
    if not task.done():
        task.cancel()
        bench.fail(f"pin of page {page:#x} ended (PIN_STATUS {status:#x}) before the errors were placed")
    placed = task.result()
    if not is_done(status):
        bench.fail(f"pin of page {page:#x} to bank {case.dest} with {placed['what']}: PIN_STATUS {status:#x}, "
                   f"FAILED with cause {cause_of(status)}, expected DONE because a swap completes once both "
                   f"frames are locked")
    answer = await bench.map_query(page)
    bench.model.pages.pin_done(page, case.dest, answer)
    if answer.frame != placed["partner"]:
        bench.fail(f"pin of page {page:#x} took frame {answer.frame:#x}, but frame {placed['partner']:#x} "
                   f"streamed its lines")
    await bench.drain()
    return placed


def start_watch(bench, rams, case):
    """Tasks that wait for the two directions of the swap to start streaming: the source frame, and the
    partner frame, which also names the partner page."""
    async def partner():
        markers = {case.frame(page): case.marker[page] for page in case.fillers}
        frame = await wait_stream(bench, rams, case.dest, markers)
        case.partner = bench.model.pages.occupant_of(frame)
        return frame

    frame = case.frame(case.page)
    own = cocotb.start_soon(wait_stream(bench, rams, bench.model.pages.bank_of_frame(frame),
                                        {frame: case.marker[case.page]}))
    return own, cocotb.start_soon(partner())


# ECC

async def ecc_case(dut, seed, index, sides, count):
    """Single-bit (count 1) or double-bit (count 2) errors in every class of line of the named sides."""
    bench = await new_bench(dut, seed)
    rams = BankRams(bench)
    case = SwapCase(bench, index, list(CLASSES), rich_fillers=True)
    await case.prepare()
    before = await read_counters(bench)
    await clear_causes(bench)
    geometry = bench.geometry
    flipped = {}

    async def place(side, watch):
        # Each side is placed as soon as its own frame starts to stream, because the two frames' streams
        # start at their own drains and move ahead of the other side
        await watch
        page = case.page if side == "source" else case.partner
        bank = case.source if side == "source" else case.dest
        frame = case.frame(page)
        for name in CLASSES:
            line = case.class_line(page, name)
            set_index = frame_set(geometry, frame, line)
            address = line_address(page, line)
            try:
                way = rams.flip_data(bank, set_index, frame, flip_bits(line, count))
            except PlacementError as error:
                bench.fail(f"{name} line {address:#x}: {error}, it left before the error could be placed")
            bench.log.info("cycle %d: bits %s flipped in the data row of %s line %#x, way %d of set %#x of "
                           "bank %d", bench.cycle, flip_bits(line, count), name, address, way, set_index, bank)
            flipped[address] = {"class": name, "bank": bank, "holders": case.holders(address >> 6),
                                "dirty": name in ("l2_dirty", "shared_dirty")}
            if count == 2 and flipped[address]["dirty"]:
                bench.model.poison(address >> 6, count)

    async def inject():
        source_task, partner_task = start_watch(bench, rams, case)
        placing = [cocotb.start_soon(place(side, source_task if side == "source" else partner_task))
                   for side in sides]
        partner_frame = await partner_task
        await source_task
        for task in placing:
            await task
        return {"partner": partner_frame, "what": f"{count}-bit errors in {' and '.join(sides)} lines"}

    await run_pin(bench, case, inject)
    what = f"swap of page {case.page:#x} (bank {case.source}) with page {case.partner:#x} (bank {case.dest}), " \
           f"{count}-bit errors in {' and '.join(sides)} lines"
    bench.log.info("cycle %d: %s done", bench.cycle, what)

    # Counters, interrupt and log right after the swap
    after = await read_counters(bench)
    expected = {(case.source, regs.BANK_MIGRATIONS): 1, (case.dest, regs.BANK_MIGRATIONS): 1}
    offset = regs.BANK_ECC_CORRECTED if count == 1 else regs.BANK_ECC_UNCORRECTABLE
    for entry in flipped.values():
        expected[(entry["bank"], offset)] = expected.get((entry["bank"], offset), 0) + 1
    compare_counters(bench, what, before, after, expected)
    seen = await capture(bench)

    # L1 copies: kept, except that a clean line with an uncorrectable error is invalidated everywhere
    for address, entry in flipped.items():
        line = address >> 6
        now = case.holders(line)
        name = entry["class"]
        if count == 2 and not entry["dirty"]:
            if now:
                bench.fail(f"{what}: clean {name} line {address:#x} with an uncorrectable error is still held "
                           f"by {now}, expected invalidated in every L1")
            snooped = {event[3] for event in bench.model.trace if event[1] == "snoop" and event[2] == line
                       and event[4] == 0}
            missed = set(entry["holders"]) - snooped
            if missed:
                bench.fail(f"{what}: cores {sorted(missed)} held clean {name} line {address:#x} and were not sent "
                           f"an invalidate snoop")
        elif now != entry["holders"]:
            bench.fail(f"{what}: L1 copies of {name} line {address:#x} went from {entry['holders']} to {now}")

    # Reads of the lines with errors from a core that does not hold them
    for address, entry in flipped.items():
        line = address >> 6
        reader = next(core for core in range(len(bench.cores)) if bench.cores[core].state(line) == I
                      and not bench.cores[core].busy(line))
        mark = len(bench.model.trace)
        access = await bench.access(reader, "load", address)
        reads = [event for event in bench.model.trace[mark:] if event[1] == "read" and event[2] == line]
        name = entry["class"]
        if count == 2 and entry["dirty"]:
            if not access.err:
                bench.fail(f"{what}: read of dirty {name} line {address:#x} that moved with an uncorrectable "
                           f"error came back without m_rdat_err, expected poisoned")
            if reads:
                bench.fail(f"{what}: read of poisoned {name} line {address:#x} went to memory")
        elif count == 2:
            if len(reads) != 1:
                bench.fail(f"{what}: read of clean {name} line {address:#x} made {len(reads)} AXI reads, "
                           f"expected one because the line was dropped")
        elif reads:
            bench.fail(f"{what}: read of {name} line {address:#x} after a corrected error went to memory")
        if bench.cores[reader].state(line) in (S, E):
            await bench.access(reader, "evict", address)

    if count == 1:
        # The partner wrote the corrected line, so nothing is corrected again
        again = await read_counters(bench)
        for bank in (case.source, case.dest):
            key = (bank, regs.BANK_ECC_CORRECTED)
            if again[key] != after[key]:
                bench.fail(f"{what}: BANK_ECC_CORRECTED of bank {bank} rose from {after[key]} to {again[key]} "
                           f"on reads after the swap, so the moved lines kept their error")

    # Interrupt and log as they were right after the swap, judged once the data is known to be right
    if count == 1:
        judge_irq(bench, seen, [], what)
        judge_log(bench, seen, what)
        judge_irq(bench, await capture(bench), [], f"{what}, later reads")
    else:
        judge_irq(bench, seen, [regs.IRQ_ECC], what)
        banks = {entry["bank"] for entry in flipped.values()}
        judge_log(bench, seen, what, regs.IRQ_ECC, banks, set(flipped))
    # Whether a read of a poisoned line raises the cause again is left open, so the causes are only cleared
    await clear_causes(bench)

    poisoned = {address for address, entry in flipped.items() if count == 2 and entry["dirty"]}
    await finish_case(bench, case, what, skip=poisoned)
    finish(bench, f"swap_errors_ecc_{count}_{'_'.join(sides)}")


def case_addresses(case):
    addresses = []
    for page in [case.page] + case.fillers + case.bystanders:
        lines = case.lines.get(page, []) + (list(BYSTANDER_LINES) if page in case.bystanders else [])
        addresses.extend(line_address(page, line) for line in sorted(set(lines)))
    return addresses


async def finish_case(bench, case, what, skip=(), quarantined=(), sync=True):
    """Every line of every page of the case: the error flag in a quarantined set, the latest value elsewhere."""
    await flush_cores(bench)
    if sync:
        await bench.sync_maps([case.page] + case.fillers)
    model_pages = bench.model.pages
    checked = []
    for address in case_addresses(case):
        if address in skip:
            continue
        if (model_pages.live_bank(address), model_pages.cache_set(address)) in quarantined:
            bench.model.poison(address >> 6, 0)
            access = await bench.access(len(bench.cores) - 1, "load", address)
            if not access.err:
                bench.fail(f"{what}: read of {address:#x}, whose set in bank {model_pages.live_bank(address)} "
                           f"is quarantined, came back without m_rdat_err")
            continue
        checked.append(address)
    await bench.read_back(checked, core_index=len(bench.cores) - 1)
    await bench.drain()


@cocotb.test()
async def test_corrected_both_banks(dut):
    """Single-bit errors in every kind of line of both frames: corrected, counted where found, silent."""
    await ecc_case(dut, SEED, 0, ("source", "partner"), 1)


@cocotb.test()
async def test_uncorrectable_source(dut):
    """Double-bit errors in every kind of line of the pinned page, found by its own bank's extractions."""
    await ecc_case(dut, SEED + 1, 1, ("source",), 2)


@cocotb.test()
async def test_uncorrectable_partner(dut):
    """Double-bit errors in every kind of line of the frame the destination gives up."""
    await ecc_case(dut, SEED + 2, 2, ("partner",), 2)


# Tag and directory parity

async def parity_case(dut, seed, index, side, field):
    """One bit of the tag entry (field "tag") or of its sharer bits ("directory") of a line in transfer."""
    bench = await new_bench(dut, seed)
    rams = BankRams(bench)
    case = SwapCase(bench, index, list(CLASSES), rich_fillers=False)
    await case.prepare()
    geometry = bench.geometry
    before = await read_counters(bench)
    status_before = await bank_status(bench)
    if any(value & 2 for value in status_before):
        bench.fail(f"BANK_STATUS {[hex(value) for value in status_before]} shows a quarantined set before any error")
    await clear_causes(bench)

    async def inject():
        source_task, partner_task = start_watch(bench, rams, case)
        # The side's own frame starting to stream is the cue, as in ecc_case
        if side == "source":
            await source_task
            partner_frame = None
        else:
            partner_frame = await partner_task
        page = case.page if side == "source" else case.partner
        bank = case.source if side == "source" else case.dest
        frame = case.frame(page)
        line = case.class_line(page, "l2_dirty")
        set_index = frame_set(geometry, frame, line)
        bit = rams.tag_bit() if field == "tag" else rams.sharer_bit(0)
        try:
            way = rams.flip_entry_bit(bank, set_index, frame, bit)
        except PlacementError as error:
            bench.fail(f"line {line_address(page, line):#x}: {error}, it left before the error could be placed")
        bench.log.info("cycle %d: %s bit %d flipped in way %d of set %#x of bank %d (%s), line %#x", bench.cycle,
                       field, bit, way, set_index, bank, rams.path("tag", bank, set_index & 3),
                       line_address(page, line))
        if partner_frame is None:
            partner_frame = await partner_task
        await source_task
        return {"partner": partner_frame, "what": f"{field} parity error in a {side} line", "bank": bank,
                "line": line, "set": set_index, "address": line_address(page, line)}

    placed = await run_pin(bench, case, inject)
    bank = placed["bank"]
    line = placed["line"]
    what = f"swap of page {case.page:#x} (bank {case.source}) with page {case.partner:#x} (bank {case.dest}), " \
           f"{field} parity error in line {placed['address']:#x} of bank {bank}"
    bench.log.info("cycle %d: %s done", bench.cycle, what)

    after = await read_counters(bench)
    compare_counters(bench, what, before, after, {(case.source, regs.BANK_MIGRATIONS): 1,
                                                  (case.dest, regs.BANK_MIGRATIONS): 1,
                                                  (bank, regs.BANK_PARITY): 1})
    seen = await capture(bench)
    judge_irq(bench, seen, [regs.IRQ_TAG_PARITY], what)
    judge_log(bench, seen, what, regs.IRQ_TAG_PARITY, (bank,))
    await clear_causes(bench)

    # The set of the same index is quarantined in both banks, and nowhere else
    status_after = await bank_status(bench)
    for number, value in enumerate(status_after):
        want = number in (case.source, case.dest)
        if bool(value & 2) != want:
            bench.fail(f"{what}: BANK_STATUS of bank {number} is {value:#x}, expected bit 1 "
                       f"{'set' if want else 'clear'}")

    # The partner of the bad line is evicted into memory, so memory holds its latest value
    other = case.partner if side == "source" else case.page
    moved = line_address(other, line)
    await bench.clk_cycles(50)
    if bench.memory_line(moved) != bench.model.value(moved >> 6):
        bench.fail(f"{what}: memory holds {bench.memory_line(moved).hex()} for line {moved:#x}, which arrived "
                   f"in the quarantined set, expected its latest value {bench.model.value(moved >> 6).hex()}")
    for core, state in case.holders(moved >> 6).items():
        bench.fail(f"{what}: core {core} still holds line {moved:#x} in {state} after it was evicted")

    quarantined = {(case.source, placed["set"]), (case.dest, placed["set"])}
    await finish_case(bench, case, what, quarantined=quarantined)

    # A frame with a quarantined set is never swapped again, so a pin of the page out of it fails
    await bench.pin_checked(case.page, case.dest, unpin=True, expect="done")
    await bench.reg_write(regs.IRQ_STATUS, regs.IRQ_BITS)
    status = await bench.pin_checked(case.page, case.third, expect="failed")
    if cause_of(status) != regs.PIN_CAUSE_QUARANTINE:
        bench.fail(f"{what}: pin of page {case.page:#x} out of its frame with a quarantined set to bank "
                   f"{case.third}: cause {cause_of(status)}, expected {regs.PIN_CAUSE_QUARANTINE}")
    await bench.drain()
    finish(bench, f"swap_errors_{field}_{side}")


@cocotb.test()
async def test_tag_parity_source(dut):
    """A tag bit of a dirty line of the pinned page, flipped after its frame started to stream."""
    await parity_case(dut, SEED + 3, 3, "source", "tag")


@cocotb.test()
async def test_directory_parity_partner(dut):
    """A sharer bit of a dirty line of the frame the destination gives up, flipped while it streams."""
    await parity_case(dut, SEED + 4, 4, "partner", "directory")


# Remap parity

async def remap_case(dut, index):
    """A case whose page already has a forward entry at its home: a first pin gives it one and the unpin
    keeps it there. Returns the bench, its RAMs, the case, the home bank and the counters before."""
    bench = await new_bench(dut, SEED + index)
    rams = BankRams(bench)
    case = SwapCase(bench, index, list(PLAIN), rich_fillers=False)
    await case.prepare()
    home = bench.geometry.home_bank(case.page << 12)
    await bench.pin_checked(case.page, case.third, expect="done")
    await bench.pin_checked(case.page, case.third, unpin=True, expect="done")
    await flush_cores(bench)
    before = await read_counters(bench)
    await clear_causes(bench)
    return bench, rams, case, home, before

@cocotb.test()
async def test_remap_parity_before_lock(dut):
    """A forward-table row at the page's home bank fails parity once the pin has started: the swap is
    cancelled before the lock and the pin fails with cause 4 or 6."""
    bench, rams, case, home, before = await remap_case(dut, 5)
    what = f"pin of page {case.page:#x} to bank {case.dest} with a forward-table parity error at bank {home}"

    bench.random_traffic(case.traffic, rate=0.1, evictions=0.0, max_outstanding=2)
    await bench.pin_start(case.page, case.dest)
    rams.flip_forward_row(home, case.page)
    status = await bench.pin_wait()
    log_pin(bench, case.page, case.dest, status)
    bench.stop_traffic()
    await bench.drain()
    bench.log.info("cycle %d: %s ended with PIN_STATUS %#x", bench.cycle, what, status)
    if is_done(status) or cause_of(status) not in (regs.PIN_CAUSE_TABLE_FULL, regs.PIN_CAUSE_ERROR):
        bench.fail(f"{what}: PIN_STATUS {status:#x}, expected FAILED with cause 4 or 6")
    after = await read_counters(bench)
    compare_counters(bench, what, before, after, {(home, regs.BANK_PARITY): 1})
    seen = await capture(bench)
    judge_irq(bench, seen, [regs.IRQ_REMAP_PARITY, regs.IRQ_PIN_FAILED], what)
    judge_log(bench, seen, what, regs.IRQ_REMAP_PARITY, (home,))
    await clear_causes(bench)
    status_after = await bank_status(bench)
    if not status_after[home] & 2:
        bench.fail(f"{what}: BANK_STATUS of bank {home} is {status_after[home]:#x}, expected a quarantined set")
    answer = await bench.map_query(case.page)
    if not answer.parity:
        bench.fail(f"{what}: MAP_QUERY of the page after the error answers without the parity flag")

    # Nothing was swapped: the fillers stay in their own frames with their data. The page itself is not
    # read again, because a request that reaches its home meets the bad row and one that an agent sends
    # straight to its frame does not.
    for page in case.fillers:
        answer = await bench.map_query(page)
        if answer.frame != page or answer.moved:
            bench.fail(f"{what}: page {page:#x} answers frame {answer.frame:#x} after the cancelled swap")
    await finish_case(bench, case, what, skip={line_address(case.page, line) for line in case.lines[case.page]},
                      sync=False)
    finish(bench, "swap_errors_remap")


@cocotb.test()
async def test_remap_parity_after_lock(dut):
    """The page's forward row at its home fails parity once both frames stream. The specification says that
    a swap always completes once both frames are locked and no more about this error, so the test checks
    the completion, the partner page's new place and the data of every other page."""
    bench, rams, case, home, before = await remap_case(dut, 6)
    old = case.frame(case.page)
    holder = bench.model.pages.bank_of_frame(old)

    async def inject():
        own_task, partner_task = start_watch(bench, rams, case)
        partner_frame = await partner_task
        await own_task
        rams.flip_forward_row(home, case.page)
        bench.log.info("cycle %d: forward row of page %#x at bank %d flipped (%s)", bench.cycle, case.page, home,
                       rams.path("forward", home))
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
    partner_frame = task.result()
    what = f"pin of page {case.page:#x} from bank {holder} to bank {case.dest} with a forward-table parity error " \
           f"at bank {home} after the lock"
    bench.log.info("cycle %d: %s ended with PIN_STATUS %#x", bench.cycle, what, status)
    if not is_done(status):
        bench.fail(f"{what}: PIN_STATUS {status:#x}, FAILED with cause {cause_of(status)}, expected DONE because "
                   f"a swap completes once both frames are locked")

    # The page's own map cannot be read through its bad row, so the model takes the swap as done
    bench.model.pages.swap_frames(old, partner_frame)
    bench.model.pages.pins[case.page] = partner_frame
    answer = await bench.map_query(case.partner)
    if answer.frame != old or not answer.moved:
        bench.fail(f"{what}: partner page {case.partner:#x} answers frame {answer.frame:#x}, expected {old:#x}")
    for page in case.fillers:
        if page != case.partner:
            answer = await bench.map_query(page)
            if answer.frame != page or answer.moved:
                bench.fail(f"{what}: page {page:#x} answers frame {answer.frame:#x}, expected its own frame")

    # The row's error may or may not be found by the commit, and only at the home bank
    after = await read_counters(bench)
    expected = {(holder, regs.BANK_MIGRATIONS): 1, (case.dest, regs.BANK_MIGRATIONS): 1}
    if after[(home, regs.BANK_PARITY)] == before[(home, regs.BANK_PARITY)] + 1:
        expected[(home, regs.BANK_PARITY)] = 1
    compare_counters(bench, what, before, after, expected)
    seen = await capture(bench)
    bench.log.info("%s: BANK_PARITY of bank %d rose by %d, IRQ_STATUS %#x, ERR_INFO %#010x", what, home,
                   expected.get((home, regs.BANK_PARITY), 0), seen["irq"], seen["info"])
    if seen["irq"] & ~(1 << regs.IRQ_REMAP_PARITY):
        judge_irq(bench, seen, [regs.IRQ_REMAP_PARITY], what)
    if seen["info"] >> 31:
        judge_log(bench, seen, what, regs.IRQ_REMAP_PARITY, (home,))
    await clear_causes(bench)
    await finish_case(bench, case, what, skip={line_address(case.page, line) for line in case.lines[case.page]},
                      sync=False)
    finish(bench, "swap_errors_remap_after_lock")
