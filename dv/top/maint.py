"""Maintenance commands, error injection and the outcome a command must have at the ports."""

import itertools

from cocotb.triggers import RisingEdge
from cocotb_coverage.coverage import CoverCross, CoverPoint

from bench import pause_pattern
from model import E, I, LINES_PER_PAGE, M, S, W
from model import registers as regs
from model.geometry import WAYS

MODES = ["address", "setway"]
STATES = ["absent", "l2_clean", "l2_dirty", "E", "M", "S3", "S3_dirty", "M_dirty", "poisoned", "ecc_found",
          "moved", "swapping", "traffic"]

MAINT_OP_NAMES = {regs.MAINT_CLEAN: "clean", regs.MAINT_INVALIDATE: "invalidate", regs.MAINT_FLUSH: "flush"}
IRQ_NAMES = {regs.IRQ_ECC: "ECC uncorrectable", regs.IRQ_TAG_PARITY: "tag parity",
             regs.IRQ_REMAP_PARITY: "remap parity", regs.IRQ_AXI_READ: "AXI read error",
             regs.IRQ_AXI_WRITE: "AXI write error", regs.IRQ_POISON_FLUSH: "poisoned line flushed",
             regs.IRQ_PIN_FAILED: "pin failed", regs.IRQ_MAINT_DONE: "maintenance command finished"}


def maint_command(op, setway=None):
    """MAINT_CMD value: by address, or by (bank, set, way)."""
    if setway is None:
        return op
    bank, set_index, way = setway
    return (op | regs.MAINT_CMD_SETWAY | way << regs.MAINT_CMD_WAY_SHIFT | bank << regs.MAINT_CMD_BANK_SHIFT
            | set_index << regs.MAINT_CMD_SET_SHIFT)


def maint_cause(status):
    return (status >> regs.MAINT_CAUSE_SHIFT) & 0xF


# Bits of code word 0 flipped for a double-bit error, and one for a single-bit error. A code
# word is 72 bits of the data RAM row, so both of these fall in the first word of the line.
DOUBLE_FLIP = (3, 10)
SINGLE_FLIP = (13,)
CODE_BITS = 72


@CoverPoint("top.maint.op", xf=lambda op, mode, state: MAINT_OP_NAMES[op],
            bins=list(MAINT_OP_NAMES.values()))
@CoverPoint("top.maint.mode", xf=lambda op, mode, state: mode, bins=MODES)
@CoverPoint("top.maint.state", xf=lambda op, mode, state: state, bins=STATES)
@CoverCross("top.maint.op_mode_state", items=["top.maint.op", "top.maint.mode", "top.maint.state"])
def sample_command(op, mode, state):
    pass


@CoverPoint("top.maint.outcome", bins=["done", "not_found", "written", "poisoned", "cause1", "cause2", "cause3",
                                       "cause4", "refused_busy", "refused_op0", "pclk_reset", "clk_reset"])
def sample_outcome(outcome):
    pass


def describe(status):
    names = [name for bit, name in ((regs.MAINT_BUSY, "BUSY"), (regs.MAINT_DONE, "DONE"),
                                    (regs.MAINT_ERROR, "ERROR"), (regs.MAINT_FOUND, "FOUND"),
                                    (regs.MAINT_WRITTEN, "WRITTEN"), (regs.MAINT_POISONED, "POISONED"))
             if status & bit]
    cause = maint_cause(status)
    if cause:
        names.append(f"cause {cause}")
    return f"{status:#x} ({' '.join(names) or 'none'})"


def command_text(op, address=None, setway=None):
    name = MAINT_OP_NAMES.get(op, f"op {op}")
    if setway is None:
        return f"{name} of {address:#x}"
    bank, set_index, way = setway
    return f"{name} of bank {bank} set {set_index:#x} way {way}"


async def maint_start(bench, op, address=None, setway=None, error=False):
    """Write MAINT_ADDR (by address) and MAINT_CMD; PSLVERR is expected only where error is set."""
    if address is not None:
        await bench.reg_write(regs.MAINT_ADDR_LO, address & 0xFFFFFFC0)
        await bench.reg_write(regs.MAINT_ADDR_HI, address >> 32)
    await bench.reg_write(regs.MAINT_CMD, maint_command(op, setway), error=error)
    return bench.cycle


async def maint_wait(bench, what, limit=6000):
    """Poll MAINT_STATUS until BUSY falls and give the final status."""
    start = bench.cycle
    while True:
        status = await bench.reg_read(regs.MAINT_STATUS)
        if not status & regs.MAINT_BUSY:
            break
        if bench.cycle - start > limit:
            bench.fail(f"{what}: MAINT_STATUS still BUSY {limit} cycles after polling began ({describe(status)})")
    if not status & (regs.MAINT_DONE | regs.MAINT_ERROR):
        bench.fail(f"{what}: MAINT_STATUS {describe(status)} after BUSY fell, neither DONE nor ERROR")
    return status


async def maint(bench, op, address=None, setway=None, limit=6000):
    """Run one command and give its final MAINT_STATUS."""
    what = command_text(op, address, setway)
    await maint_start(bench, op, address, setway)
    return await maint_wait(bench, what, limit)


# AXI write responses held back, which keeps a writing command BUSY

def hold_write_responses(bench, hold):
    for memory in bench.memories:
        channel = memory.write_if.b_channel
        if hold:
            channel.set_pause_generator(itertools.repeat(True))
        elif bench.options["axi_stall"] > 0:
            channel.set_pause_generator(pause_pattern(bench.rng, bench.options["axi_stall"]))
        else:
            # Clearing the generator leaves the channel paused at its last value
            channel.clear_pause_generator()
            channel.pause = False


# Error injection through the bank RAMs, at the rows the bank bench uses

def bank_handle(bench, bank):
    return bench.dut.g_bank[bank].u_bank


def flip_data(bench, bank, set_index, bits, ways=range(WAYS)):
    """Flip bits of the data RAM rows of a set. Only the ways that hold a line matter, so every
    way of a set that holds one line is flipped and the others are rewritten by their next fill."""
    ram = bank_handle(bench, bank).u_data.g_sub[set_index & 3].u_ram
    for way in ways:
        row = ram.mem[(set_index >> 2) * WAYS + way]
        value = row.value.to_unsigned()
        for bit in bits:
            value ^= 1 << bit
        row.value = value


def tag_entry_width(geometry):
    tag_w = 33 - geometry.bank_bits - geometry.page_set_bits
    return tag_w, 1 + tag_w + geometry.num_cores + 4


def flip_tag(bench, bank, set_index, frame):
    """Flip one tag bit of the way that holds the frame's line in the set; fails if none does."""
    geometry = bench.geometry
    tag_w, entry_w = tag_entry_width(geometry)
    tag = frame >> (geometry.bank_bits + geometry.page_set_bits)
    ram = bank_handle(bench, bank).u_tagdir.u_array.g_sub[set_index & 3].u_ram
    row = ram.mem[set_index >> 2]
    word = row.value.to_unsigned()
    for way in range(WAYS):
        entry = (word >> (way * entry_w)) & ((1 << entry_w) - 1)
        if entry & 1 and ((entry >> 1) & ((1 << tag_w) - 1)) == tag:
            row.value = word ^ (1 << (way * entry_w + 3))
            return way
    bench.fail(f"no valid tag entry of frame {frame:#x} in set {set_index:#x} of bank {bank}: "
               f"the error cannot be placed")
    return None


def flip_forward_set(bench, bank, page, bit=1):
    """Flip one bit of every entry of the forward table row that holds the page's set at its home bank.
    The row's entries are equal slices of the RAM word, as the remap bench lays them out."""
    ram = bank_handle(bench, bank).u_remap.u_fwd_ram
    rows = len(ram.mem)
    row = ram.mem[(page >> bench.geometry.bank_bits) & (rows - 1)]
    width = len(row)
    entry_w = width // 8
    value = row.value.to_unsigned()
    for entry in range(8):
        value ^= 1 << (entry * entry_w + bit)
    row.value = value


async def settle(bench, cycles=24):
    """Let the last array writes reach the RAM rows before a flip."""
    await bench.clk_cycles(cycles)


# Line placement

def line_place(bench, address):
    """(live bank, set, frame) of a line from the model's page maps."""
    pages = bench.model.pages
    frame = pages.frame_of(address >> 12)
    return pages.bank_of_frame(frame), pages.cache_set(address), frame


class Slots:
    """Hands out lines that sit alone in their set of their bank, from pages above the test's base."""

    def __init__(self, bench, base_page):
        self.bench = bench
        self.base_page = base_page
        self.used = set()
        self.count = 0

    def line(self, bank=None, line_in_page=None):
        geometry = self.bench.geometry
        while True:
            self.count += 1
            target = self.count % geometry.num_banks if bank is None else bank
            index = line_in_page if line_in_page is not None else (self.count * 7) % LINES_PER_PAGE
            page = self.base_page + self.count * geometry.num_banks * geometry.page_sets + target
            set_index = self.bench.model.pages.cache_set(page << 12 | index << 6)
            if (target, set_index) in self.used:
                if line_in_page is not None:
                    raise ValueError(f"set {set_index:#x} of bank {target} already used")
                continue
            self.used.add((target, set_index))
            return page << 12 | index << 6


async def prepare(bench, address, state, cores):
    """Bring a line into one of the named states; cores gives the order in which cores take part."""
    a, b, c, d = cores
    if state == "absent":
        return
    if state in ("l2_clean", "E", "S3"):
        await bench.access(a, "load", address)
        if state == "l2_clean":
            await bench.access(a, "evict", address)
        if state == "S3":
            await bench.access(b, "load", address)
            await bench.access(c, "load", address)
        return
    if state in ("l2_dirty", "S3_dirty", "M_dirty", "poisoned", "ecc_found"):
        await bench.access(d, "store", address, bench.rng.randbytes(64))
        await bench.access(d, "evict", address)
        if state == "S3_dirty":
            for core in (a, b, c):
                await bench.access(core, "load", address)
        if state == "M_dirty":
            await bench.access(a, "store", address, bench.rng.randbytes(64))
        return
    if state == "M":
        await bench.access(a, "store", address, bench.rng.randbytes(64))
        return
    raise ValueError(state)


def holders(bench, line):
    return {core: state for core, state in bench.model.states.get(line, {}).items() if state != I}


def memory_value(bench, line):
    return bench.memory_line(line << 6)


class Check:
    """What the ports showed of one command on one line, compared with what the specification asks."""

    def __init__(self, bench, op, line, what):
        self.bench = bench
        self.op = op
        self.line = line
        self.what = what
        model = bench.model
        self.holders = holders(bench, line) if line is not None else {}
        self.may_write = line is not None and model.may_be_dirty(line)
        self.must_write = line is not None and model.value(line) != memory_value(bench, line)
        self.poisoned = line is not None and line in model.poisoned
        self.mark = len(model.trace)
        if line is not None:
            model.maint_lines.add(line)

    def events(self, kind=None):
        return [event for event in self.bench.model.trace[self.mark:]
                if event[2] == self.line and (kind is None or event[1] == kind)]

    def fail(self, message):
        self.bench.fail(f"{self.what}: {message}")

    def status(self, status, found=True, error_cause=None, written=None, poisoned=None):
        """Check MAINT_STATUS. written None takes the rule from the line's dirtiness, and "any" for
        found, written or poisoned leaves the flag unchecked (for written, one AXI write is then
        still required)."""
        if error_cause is None:
            if status & regs.MAINT_ERROR or not status & regs.MAINT_DONE:
                self.fail(f"MAINT_STATUS {describe(status)}, expected DONE without ERROR")
            if maint_cause(status):
                self.fail(f"MAINT_STATUS {describe(status)} gives a cause without an error")
        else:
            if not status & regs.MAINT_ERROR or maint_cause(status) != error_cause:
                self.fail(f"MAINT_STATUS {describe(status)}, expected ERROR with cause {error_cause}")
        if found != "any" and bool(status & regs.MAINT_FOUND) != found:
            self.fail(f"MAINT_STATUS {describe(status)}, expected FOUND {int(found)}")
        is_written = bool(status & regs.MAINT_WRITTEN)
        writes = self.events("write")
        if written == "any":
            if len(writes) != 1:
                self.fail(f"{len(writes)} AXI writes of the line during the command, expected 1")
        elif written is None:
            if self.must_write and not is_written:
                self.fail(f"MAINT_STATUS {describe(status)}: the line held data memory lacks, WRITTEN expected")
            if is_written and not self.may_write:
                self.fail(f"MAINT_STATUS {describe(status)}: WRITTEN for a line no copy of which was dirty")
        elif is_written != written:
            self.fail(f"MAINT_STATUS {describe(status)}, expected WRITTEN {int(written)}")
        expect_poisoned = self.poisoned if poisoned is None else poisoned
        if expect_poisoned != "any" and bool(status & regs.MAINT_POISONED) != expect_poisoned:
            self.fail(f"MAINT_STATUS {describe(status)}, expected POISONED {int(expect_poisoned)}")
        if written != "any" and len(writes) != int(is_written):
            self.fail(f"{len(writes)} AXI writes of the line during the command, MAINT_STATUS {describe(status)}")
        if self.events("read"):
            self.fail("the command read the line from memory")
        if status & regs.MAINT_ERROR:
            sample_outcome(f"cause{maint_cause(status)}")
        elif not found:
            sample_outcome("not_found")
        elif status & regs.MAINT_POISONED:
            sample_outcome("poisoned")
        elif is_written:
            sample_outcome("written")
        else:
            sample_outcome("done")

    def snoops(self, keep):
        """Every L1 copy after the command: kept as S (clean) or invalidated, with the snoops that did it."""
        snoops = self.events("snoop")
        after = holders(self.bench, self.line)
        for _, _, _, core, op in snoops:
            if op == 0 and keep:
                self.fail(f"core {core} was sent an invalidate snoop by a clean")
        snooped = {core: op for _, _, _, core, op in snoops}
        for core, state in self.holders.items():
            if keep:
                if after.get(core) != S:
                    self.fail(f"core {core} held {state} and holds {after.get(core, I)} after a clean, expected S")
                if state in (E, M) and snooped.get(core) != 1:
                    self.fail(f"core {core} held {state} and was not sent a downgrade snoop")
            else:
                if core in after:
                    self.fail(f"core {core} held {state} and still holds {after[core]}")
                if snooped.get(core) != 0:
                    self.fail(f"core {core} held {state} and was not sent an invalidate snoop")
        if not keep:
            for core in after:
                self.fail(f"core {core} holds the line in {after[core]} after the command")

    def memory_holds_latest(self):
        expected = self.bench.model.value(self.line)
        seen = memory_value(self.bench, self.line)
        if seen != expected:
            self.fail(f"memory holds {seen.hex()}, expected the latest value {expected.hex()}")

    def done(self):
        self.bench.model.maint_lines.discard(self.line)


async def expect_irq(bench, bits, what, enable=None, limit=32):
    """IRQ_STATUS must have the bits, and irq must follow IRQ_ENABLE; then the bits are cleared."""
    status = await bench.reg_read(regs.IRQ_STATUS)
    for bit in bits:
        if not (status >> bit) & 1:
            bench.fail(f"{what}: IRQ_STATUS {status:#x} lacks bit {bit} ({IRQ_NAMES[bit]})")
    if enable is None:
        enable = bench.registers.values[regs.IRQ_ENABLE]
    start = bench.cycle
    want = bool(status & enable)
    while bool(int(bench.dut.irq.value)) != want:
        await RisingEdge(bench.dut.clk)
        if bench.cycle - start > limit:
            bench.fail(f"{what}: irq {int(bench.dut.irq.value)} with IRQ_STATUS {status:#x} and IRQ_ENABLE "
                       f"{enable:#x}")
    await bench.reg_write(regs.IRQ_STATUS, status)
    await bench.clk_cycles(4)
    left = await bench.reg_read(regs.IRQ_STATUS)
    if left & status:
        bench.fail(f"{what}: IRQ_STATUS {left:#x} after writing {status:#x} to clear it")
    return status


async def expect_no_irq_bits(bench, bits, what):
    status = await bench.reg_read(regs.IRQ_STATUS)
    for bit in bits:
        if (status >> bit) & 1:
            bench.fail(f"{what}: IRQ_STATUS {status:#x} has bit {bit} ({IRQ_NAMES[bit]}) set")
    return status


async def expect_error_log(bench, cause, source, address, what):
    """ERR_INFO and ERR_ADDR hold the first error since the last clear; the log is then cleared."""
    info = await bench.reg_read(regs.ERR_INFO)
    expected = (1 << 31) | (source << 16) | cause
    if info & 0x801F000F != expected:
        bench.fail(f"{what}: ERR_INFO {info:#010x}, expected {expected:#010x} (source {source}, cause {cause})")
    if address is not None:
        low = await bench.reg_read(regs.ERR_ADDR_LO)
        high = await bench.reg_read(regs.ERR_ADDR_HI)
        line_address = address & ~63
        if low & ~63 & 0xFFFFFFFF != line_address & 0xFFFFFFFF or high & 0xFFF != line_address >> 32:
            bench.fail(f"{what}: ERR_ADDR {high & 0xFFF:#x}_{low:08x}, expected {line_address:#x}")
    await clear_error_log(bench)


async def clear_error_log(bench):
    await bench.reg_write(regs.ERR_ADDR_HI, 0)
    info = await bench.reg_read(regs.ERR_INFO)
    if info >> 31:
        bench.fail(f"ERR_INFO {info:#010x} still valid after a write to ERR_ADDR_HI")


async def expect_no_error_log(bench, what):
    info = await bench.reg_read(regs.ERR_INFO)
    if info >> 31:
        bench.fail(f"{what}: ERR_INFO {info:#010x} logged an error where none was expected")


async def counter(bench, bank, offset):
    return await bench.reg_read(regs.bank_register(bank, offset))


async def check_in_l2(bench, address, core, what, expect_hit, limit=5000):
    """Load the line on a core that does not hold it: a hit makes no AXI read, a miss exactly one."""
    line = address >> 6
    mark = len(bench.model.trace)
    access = await bench.access(core, "load", address, limit=limit)
    reads = [event for event in bench.model.trace[mark:] if event[1] == "read" and event[2] == line]
    if expect_hit and reads:
        bench.fail(f"{what}: a later load of {address:#x} went to memory, the line should have stayed in the L2")
    if not expect_hit and len(reads) != 1:
        bench.fail(f"{what}: a later load of {address:#x} made {len(reads)} AXI reads, the line should "
                   f"have left the L2")
    await bench.access(core, "evict", address)
    return access


def spare_core(bench, line, avoid=()):
    """A core that does not hold the line."""
    for core in range(len(bench.cores)):
        if core not in avoid and bench.cores[core].state(line) == I and not bench.cores[core].busy(line):
            return core
    return None


def owning(states):
    return {core: state for core, state in states.items() if state in (E, M, W)}

