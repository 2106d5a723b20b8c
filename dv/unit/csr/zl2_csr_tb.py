"""cocotb testbench for zl2_csr: APB on pclk, a side-band model of the banks on clk."""

import bisect
import collections
import logging
import math
import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
from model import Geometry  # noqa: E402
from model import registers as regs  # noqa: E402

LINE_ADDR_W = 38
IRQ_BITS = 8
ERR_COUNT_W = 3
WATCHDOG_PCLK = 2000

# Register offsets, from the interface specification (Registers)
ID = 0x000
VERSION = 0x004
CONFIG = 0x008
STATUS = 0x00C
CTRL = 0x010
THRESH = 0x014
RATE_CAP = 0x018
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
ERR_INFO = 0x028
ERR_ADDR_LO = 0x02C
ERR_ADDR_HI = 0x030
PIN_PAGE = 0x040
PIN_CMD = 0x044
PIN_STATUS = 0x048
MAP_QUERY = 0x04C
MAP_RESULT = 0x050
MAP_FRAME = 0x054
BANK_BASE = 0x100
BANK_STRIDE = 0x40
BANK_WORDS = 9

ID_VALUE = 0x5A4C3200
VERSION_VALUE = 0x00010000
WRITABLE = {CTRL: 0xF, THRESH: 0xFF3F, RATE_CAP: 0xFFFF, IRQ_ENABLE: 0xFF, PIN_PAGE: 0xFFFFFFFF}
MAINT_REGISTERS = (regs.MAINT_ADDR_LO, regs.MAINT_ADDR_HI, regs.MAINT_CMD, regs.MAINT_STATUS)
# Read as zero until a pin or a query has run; the random tests never start one
PIN_QUERY_READS = {PIN_CMD, PIN_STATUS, MAP_QUERY, MAP_RESULT, MAP_FRAME}


class LateService(AssertionError):
    """Accesses got PSLVERR after a clk reset's window, each with presetn pulsed after that reset fell."""


class RegisterModel:
    """Reference model of the registers in the interface specification."""

    def __init__(self, banks, bank_bytes, ring_width, remap_entries):
        self.banks = banks
        self.config = ((banks.bit_length() - 1) | ((bank_bytes.bit_length() - 1) << 8)
                       | ((1 << 16) if ring_width == 512 else 0)
                       | ((remap_entries // 8) << 20))
        self.bank_values = [[0] * BANK_WORDS for _ in range(banks)]
        self.maint = regs.MaintModel(Geometry(banks, bank_bytes, ring_width, remap_entries))
        self.reset()

    def reset(self):
        self.regs = {CTRL: 0xE, THRESH: (32 << 8) | 8, RATE_CAP: 256, IRQ_ENABLE: 0, PIN_PAGE: 0}
        self.maint.reset_clk()
        self.irq_status = 0
        self.err_valid = False
        self.err_multiple = False
        self.err_total = 0
        self.err_source = 0
        self.err_cause = 0
        self.err_line = 0

    def mapped(self, addr):
        addr &= 0xFFFC
        if addr in (ID, VERSION, CONFIG, STATUS, IRQ_STATUS, ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI):
            return True
        if addr in WRITABLE or addr in PIN_QUERY_READS or addr in MAINT_REGISTERS:
            return True
        return self.bank_of(addr) is not None

    def bank_of(self, addr):
        if addr < BANK_BASE:
            return None
        bank, offset = divmod(addr - BANK_BASE, BANK_STRIDE)
        if bank >= self.banks or offset // 4 >= BANK_WORDS:
            return None
        return bank, offset // 4

    def read(self, addr):
        addr &= 0xFFFC
        if addr == ID:
            return ID_VALUE
        if addr == VERSION:
            return VERSION_VALUE
        if addr == CONFIG:
            return self.config
        if addr == STATUS:
            return 1
        if addr in WRITABLE:
            return self.regs[addr]
        if addr == IRQ_STATUS:
            return self.irq_status
        if addr == ERR_INFO:
            return ((int(self.err_valid) << 31) | (int(self.err_multiple) << 30) | (self.err_source << 16)
                    | (self.err_total << 8) | self.err_cause)
        if addr == ERR_ADDR_LO:
            return (self.err_line << 6) & 0xFFFFFFFF
        if addr == ERR_ADDR_HI:
            return (self.err_line << 6) >> 32
        if addr in PIN_QUERY_READS:
            return 0
        if addr in MAINT_REGISTERS:
            return self.maint.read(addr)
        bank, word = self.bank_of(addr)
        return self.bank_values[bank][word]

    def write(self, addr, data):
        addr &= 0xFFFC
        if addr in WRITABLE:
            self.regs[addr] = data & WRITABLE[addr]
        elif addr == IRQ_STATUS:
            self.irq_status &= ~data
        elif addr == ERR_ADDR_HI:
            self.err_valid = self.err_multiple = False
            self.err_source = self.err_cause = self.err_line = self.err_total = 0
        elif addr in (regs.MAINT_ADDR_LO, regs.MAINT_ADDR_HI):
            self.maint.write(addr, data)

    def maint_finished(self, flags, cause):
        self.irq_status |= self.maint.finish(flags, cause)

    def error_events(self, events):
        """events: (source, cause, line, more) raised in one clk cycle, where more holds the causes of
        the bank's other events of that cycle."""
        count = 0
        for source, cause, line, more in sorted(events):
            for each in [cause] + list(more):
                if each < IRQ_BITS:
                    self.irq_status |= 1 << each
            count += 1 + len(more)
        if not events:
            return
        if not self.err_valid:
            source, cause, line, _ = min(events)
            self.err_valid = True
            self.err_source = source if source < self.banks else 16 + source - self.banks
            self.err_cause = cause
            self.err_line = line
            self.err_total = min(count, 255)
            self.err_multiple = count > 1
        else:
            self.err_total = min(self.err_total + count, 255)
            self.err_multiple = True

    def irq(self):
        return int(bool(self.irq_status & self.regs[IRQ_ENABLE]))


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.banks = int(dut.NUM_BANKS.value)
        self.model = RegisterModel(self.banks, int(dut.BANK_BYTES.value),
                                   int(dut.RING_DATA_W.value), int(dut.REMAP_ENTRIES.value))
        for bank in range(self.banks):
            for word in range(BANK_WORDS):
                self.model.bank_values[bank][word] = self.rng.getrandbits(32)
        self.bank_delay = (2, 12)
        self.sideband_log = []
        # Time-stamped requests (time, bank, word, write, data) and answers (time, bank)
        self.sideband_requests = []
        self.sideband_answers = []
        self.sideband_driven = True
        self.pending = {}
        self.maint_sent = []
        self.maint_answers = []

    async def sideband(self):
        """Bank side of the star: one answer per access, after a random delay."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if dut.rst_n.value == 0:
                self.pending = {}
                dut.s_sb_valid.value = 0
                self.sideband_driven = True
                continue
            requests = int(dut.m_sb_valid.value)
            if not requests and not self.pending:
                if self.sideband_driven:
                    dut.s_sb_valid.value = 0
                    dut.s_sb_rdata.value = 0
                    self.sideband_driven = False
                continue
            self.sideband_driven = True
            writes = int(dut.m_sb_write.value)
            addrs = int(dut.m_sb_addr.value)
            wdata = int(dut.m_sb_wdata.value)
            for bank in range(self.banks):
                if requests >> bank & 1:
                    assert bank not in self.pending, f"second side-band access to bank {bank}"
                    word = (addrs >> (6 * bank)) & 0x3F
                    assert word < BANK_WORDS, f"side-band word {word} outside the bank window"
                    delay = self.rng.randint(*self.bank_delay)
                    value = 0 if writes >> bank & 1 else self.model.bank_values[bank][word]
                    self.pending[bank] = [delay, value]
                    self.sideband_log.append((bank, word, writes >> bank & 1))
                    self.sideband_requests.append((get_sim_time("ps"), bank, word, writes >> bank & 1,
                                                   wdata >> (32 * bank) & 0xFFFFFFFF))
            valid = 0
            rdata = 0
            for bank in list(self.pending):
                self.pending[bank][0] -= 1
                if self.pending[bank][0] <= 0:
                    valid |= 1 << bank
                    self.sideband_answers.append((get_sim_time("ps"), bank))
                    rdata |= self.pending[bank][1] << (32 * bank)
                    del self.pending[bank]
                else:
                    rdata |= self.rng.getrandbits(32) << (32 * bank)
            dut.s_sb_valid.value = valid
            dut.s_sb_rdata.value = rdata

    async def maint_banks(self):
        """Banks on the maintenance side-band: record every command, drive queued answers."""
        dut = self.dut
        flag_bits = 3 * self.banks
        cause_bits = 4 * self.banks
        while True:
            await FallingEdge(dut.clk)
            valid = int(dut.m_maint_valid.value)
            if valid:
                self.maint_sent.append((valid, int(dut.m_maint_op.value), int(dut.m_maint_setway.value),
                                        int(dut.m_maint_addr.value), int(dut.m_maint_set.value),
                                        int(dut.m_maint_way.value)))
            # Fields of the banks that do not answer carry noise
            flags = self.rng.getrandbits(flag_bits)
            causes = self.rng.getrandbits(cause_bits)
            answer = 0
            if self.maint_answers:
                bank, flag, cause = self.maint_answers.pop(0)
                answer = 1 << bank
                flags = (flags & ~(7 << (3 * bank))) | (flag << (3 * bank))
                causes = (causes & ~(0xF << (4 * bank))) | (cause << (4 * bank))
            dut.s_maint_done_valid.value = answer
            dut.s_maint_done_flags.value = flags
            dut.s_maint_done_cause.value = causes

    async def maint_answer(self, bank, flags, cause, settle=True):
        """One answer from a bank; the model takes it once it has been driven."""
        self.maint_answers.append((bank, flags, cause))
        while self.maint_answers:
            await FallingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        if self.dut.rst_n.value == 1:
            self.model.maint_finished(flags, cause)
        if settle:
            await self.settle()

    def check_maint_sent(self, command, before):
        """The command reached its bank exactly once, with the fields of the model."""
        sent = self.maint_sent[before:]
        if command is None:
            assert not sent, f"a refused MAINT_CMD sent {sent}"
            return
        assert len(sent) == 1, f"MAINT_CMD sent {len(sent)} commands: {sent}"
        valid, op, setway, addr, set_index, way = sent[0]
        assert valid == 1 << command.bank, f"command to banks {valid:#x}, expected bank {command.bank}"
        assert (op, setway) == (command.op, int(command.setway)), f"op {op} setway {setway}"
        if command.setway:
            assert (set_index, way) == (command.set, command.way), \
                f"set {set_index} way {way}, expected {command.set} {command.way}"
        else:
            assert addr == command.line, f"line {addr:#x}, expected {command.line:#x}"

    async def inject(self, events):
        """Raise error events in one clk cycle and let them settle. An event is (source, cause, line)
        or (source, cause, line, more) with the causes of the source's other events."""
        dut = self.dut
        sources = self.banks + 2
        events = [event if len(event) == 4 else (*event, ()) for event in events]
        await FallingEdge(dut.clk)
        valid = cause_bits = addr_bits = causes_bits = count_bits = 0
        for source, cause, line, more in events:
            valid |= 1 << source
            cause_bits |= cause << (4 * source)
            addr_bits |= line << (LINE_ADDR_W * source)
            mask = 0
            for each in [cause] + list(more):
                if each < IRQ_BITS:
                    mask |= 1 << each
            causes_bits |= mask << (IRQ_BITS * source)
            count_bits |= (1 + len(more)) << (ERR_COUNT_W * source)
        dut.s_err_valid.value = valid
        dut.s_err_cause.value = cause_bits
        dut.s_err_addr.value = addr_bits
        dut.s_err_causes.value = causes_bits
        dut.s_err_count.value = count_bits
        await FallingEdge(dut.clk)
        dut.s_err_valid.value = 0
        dut.s_err_cause.value = self.rng.getrandbits(4 * sources)
        dut.s_err_addr.value = self.rng.getrandbits(LINE_ADDR_W * sources)
        dut.s_err_causes.value = self.rng.getrandbits(IRQ_BITS * sources)
        dut.s_err_count.value = self.rng.getrandbits(ERR_COUNT_W * sources)
        self.model.error_events(events)
        await self.settle()

    async def settle(self):
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    def random_events(self):
        events = []
        for source in self.rng.sample(range(self.banks + 2), self.rng.randint(1, 3)):
            more = ()
            cause = self.rng.randrange(regs.IRQ_MAINT_DONE)
            if source < self.banks and self.rng.random() < 0.3:
                more = tuple(self.rng.randrange(regs.IRQ_PIN_FAILED) for _ in range(self.rng.randint(1, 3)))
            elif source >= self.banks:
                # A bridge meets a read error, a write error or both
                cause = self.rng.choice((regs.IRQ_AXI_READ, regs.IRQ_AXI_WRITE))
                if cause == regs.IRQ_AXI_READ and self.rng.random() < 0.5:
                    more = (regs.IRQ_AXI_WRITE,)
            events.append((source, cause, self.rng.getrandbits(LINE_ADDR_W), more))
        return events

    def check_config_outputs(self):
        dut = self.dut
        regs = self.model.regs
        assert int(dut.cfg_ctrl.value) == regs[CTRL], "cfg_ctrl differs from CTRL"
        assert int(dut.cfg_thresh.value) == regs[THRESH], "cfg_thresh differs from THRESH"
        assert int(dut.cfg_rate_cap.value) == regs[RATE_CAP], "cfg_rate_cap differs"
        assert int(dut.irq.value) == self.model.irq(), "irq differs from IRQ_STATUS & IRQ_ENABLE"


async def raw_access(dut, addr, write=False, data=0, abandon=None, times=None, watchdog=WATCHDOG_PCLK):
    """One APB transfer driven by hand; returns (pslverr, prdata) or None if abandoned. times, if
    given, gets the time in ps of the first access cycle and of the pready that ends it."""
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = int(write)
    dut.s_apb_paddr.value = addr
    dut.s_apb_pwdata.value = data
    dut.s_apb_pstrb.value = 0xF
    await RisingEdge(dut.pclk)
    dut.s_apb_penable.value = 1
    if times is not None:
        times["access"] = get_sim_time("ps")
    for _ in range(watchdog):
        await FallingEdge(dut.pclk)
        if abandon is not None and abandon():
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            return None
        if dut.s_apb_pready.value == 1:
            if times is not None:
                times["end"] = get_sim_time("ps")
            result = (int(dut.s_apb_pslverr.value), int(dut.s_apb_prdata.value))
            await RisingEdge(dut.pclk)
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            return result
    raise AssertionError(f"APB access to {addr:#x} never completed (watchdog)")


async def check_read(bench, addr, expect_error=None):
    model = bench.model
    error = (not model.mapped(addr)) if expect_error is None else expect_error
    result = await raw_access(bench.dut, addr)
    expected = (1, 0) if error else (0, model.read(addr))
    assert result == expected, f"read {addr:#x}: got {result}, expected {expected}"


async def check_write(bench, addr, data, expect_error=None):
    model = bench.model
    if addr & 0xFFFC == regs.MAINT_CMD and expect_error is None:
        await maint_command(bench, data)
        return
    error = (not model.mapped(addr)) if expect_error is None else expect_error
    result = await raw_access(bench.dut, addr, True, data)
    assert result[0] == int(error), f"write {addr:#x}: PSLVERR {result[0]}, expected {int(error)}"
    if not error:
        model.write(addr, data)


async def maint_command(bench, value):
    """A MAINT_CMD write, its PSLVERR and the command it sends, against the model."""
    before = len(bench.maint_sent)
    error, command = bench.model.maint.write(regs.MAINT_CMD, value)
    result = await raw_access(bench.dut, regs.MAINT_CMD, True, value)
    assert result == (int(error), 0), f"MAINT_CMD {value:#x}: got {result}, expected PSLVERR {int(error)}"
    bench.check_maint_sent(command, before)
    return command


async def start(dut, seed, init_delay=20, maintenance=True):
    clk_ps = int(os.environ.get("ZL2_CLK_PS", "2500"))
    pclk_ps = int(os.environ.get("ZL2_PCLK_PS", "7300"))
    bench = Bench(dut, seed)
    dut.rst_n.value = 0
    dut.presetn.value = 0
    dut.init_done.value = 0
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = 0
    dut.s_apb_pwdata.value = 0
    dut.s_apb_pstrb.value = 0
    dut.s_apb_pprot.value = 0
    dut.s_sb_valid.value = 0
    dut.s_sb_rdata.value = 0
    dut.s_err_valid.value = 0
    dut.s_err_cause.value = 0
    dut.s_err_addr.value = 0
    dut.s_err_causes.value = 0
    dut.s_err_count.value = 0
    for name in ("s_pin_done_valid", "s_pin_done_ok", "s_pin_done_cause", "s_query_valid", "s_query_cpn",
                 "s_query_pin", "s_query_err", "mig_running", "s_maint_done_valid", "s_maint_done_flags",
                 "s_maint_done_cause"):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, clk_ps, unit="ps").start())
    cocotb.start_soon(Clock(dut.pclk, pclk_ps, unit="ps").start())
    cocotb.start_soon(bench.sideband())
    if maintenance:
        cocotb.start_soon(bench.maint_banks())
    for _ in range(5):
        await RisingEdge(dut.clk)
        await RisingEdge(dut.pclk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    rise = get_sim_time("ps")
    await FallingEdge(dut.pclk)
    dut.presetn.value = 1
    await release_init(bench, init_delay)
    await wait_for_service(dut, rise)
    return bench


async def release_init(bench, cycles):
    for _ in range(cycles):
        await FallingEdge(bench.dut.clk)
    bench.dut.init_done.value = 1
    for _ in range(4):
        await RisingEdge(bench.dut.pclk)
        await RisingEdge(bench.dut.clk)


def service_delay(clk_ps, pclk_ps):
    """Time from the rise of rst_n after which an access no longer fails for that clk reset."""
    # Twelve pclk and eight clk cycles, a pclk cycle more for the setup phase, and a clk cycle more
    # because the bench drives rst_n half a clk cycle before the edge that takes it
    return 13 * pclk_ps + 9 * clk_ps


async def wait_for_service(dut, rise):
    clk_ps, pclk_ps = clock_periods()
    while get_sim_time("ps") < rise + service_delay(clk_ps, pclk_ps):
        await FallingEdge(dut.pclk)


@cocotb.test()
async def test_registers_through_apb_master(dut):
    """Reset values, read/write registers and bank registers through cocotbext-apb."""
    bench = await start(dut, 1)
    master = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.pclk)
    logging.getLogger(f"cocotb.{dut._name}.s_apb").setLevel(logging.WARNING)
    model = bench.model

    async def read(addr):
        error = not model.mapped(addr)
        value = int.from_bytes(await master.read(addr, error_expected=error), "little")
        expected = 0 if error else model.read(addr)
        assert value == expected, f"read {addr:#x}: {value:#x}, expected {expected:#x}"

    for addr in (ID, VERSION, CONFIG, STATUS, CTRL, THRESH, RATE_CAP, IRQ_STATUS, IRQ_ENABLE,
                 ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI):
        await read(addr)
    bench.check_config_outputs()

    for addr in WRITABLE:
        for _ in range(3):
            data = bench.rng.getrandbits(32)
            await master.write(addr, data)
            model.write(addr, data)
            await read(addr)
    await bench.settle()
    bench.check_config_outputs()

    # Read-only registers ignore writes
    for addr in (ID, VERSION, CONFIG, STATUS, ERR_INFO, ERR_ADDR_LO):
        await master.write(addr, bench.rng.getrandbits(32))
        await read(addr)

    for bank in range(bench.banks):
        for word in range(BANK_WORDS):
            await read(BANK_BASE + BANK_STRIDE * bank + 4 * word)
    assert len(bench.sideband_log) == bench.banks * BANK_WORDS


@cocotb.test()
async def test_unmapped_addresses(dut):
    """Every address that is not listed completes with PSLVERR and read data 0."""
    bench = await start(dut, 2)
    holes = [0x01C, 0x034, 0x03C, 0x0FC, 0xFFFC, BANK_BASE + BANK_STRIDE * bench.banks,
             BANK_BASE + BANK_STRIDE * bench.banks + 8]
    for bank in range(bench.banks):
        holes.append(BANK_BASE + BANK_STRIDE * bank + 4 * bench.rng.randrange(BANK_WORDS, 16))
    for _ in range(20):
        addr = bench.rng.randrange(0x10000) & 0xFFFC
        if not bench.model.mapped(addr):
            holes.append(addr)
    for addr in holes:
        assert not bench.model.mapped(addr)
        await check_read(bench, addr)
        await check_write(bench, addr, bench.rng.getrandbits(32))
    assert not bench.sideband_log, "an unmapped access reached a bank"
    await check_read(bench, CTRL)


@cocotb.test()
async def test_error_log_and_irq(dut):
    """Error events set IRQ_STATUS, the first is logged, RW1C and the ERR_INFO clear."""
    bench = await start(dut, 3)
    model = bench.model
    await check_write(bench, IRQ_ENABLE, 0x7F)
    for round_index in range(12):
        events = bench.random_events()
        if round_index == 3:
            # bridge errors only, both bridges at once
            events = [(bench.banks + 1, 4, 0x123), (bench.banks, 3, 0x3FFFFFFFFF)]
        await bench.inject(events)
        bench.check_config_outputs()
        for addr in (IRQ_STATUS, ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI):
            await check_read(bench, addr)
        if round_index % 3 == 2:
            await check_write(bench, ERR_ADDR_HI, 0)
            await check_read(bench, ERR_INFO)
        mask = bench.rng.getrandbits(IRQ_BITS)
        await check_write(bench, IRQ_STATUS, mask)
        await check_write(bench, IRQ_ENABLE, bench.rng.getrandbits(IRQ_BITS))
        await bench.settle()
        bench.check_config_outputs()
        await check_read(bench, IRQ_STATUS)

    # Cause outside IRQ_STATUS is logged but sets no bit
    await check_write(bench, ERR_ADDR_HI, 0)
    await check_write(bench, IRQ_STATUS, 0x7F)
    await bench.inject([(1, 9, 0x55)])
    await check_read(bench, IRQ_STATUS)
    await check_read(bench, ERR_INFO)


@cocotb.test()
async def test_two_events_of_one_bank(dut):
    """Two events of one bank in one cycle: the first is logged, both are counted and raise their bits."""
    bench = await start(dut, 5)
    await check_write(bench, IRQ_ENABLE, 0x07)
    # Tag parity and an uncorrectable data error, then a remap parity error alone
    await bench.inject([(1, regs.IRQ_TAG_PARITY, 0x1234, (regs.IRQ_ECC,))])
    for addr in (IRQ_STATUS, ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI):
        await check_read(bench, addr)
    bench.check_config_outputs()
    await bench.inject([(0, regs.IRQ_REMAP_PARITY, 0x77)])
    await check_read(bench, ERR_INFO)
    await check_read(bench, ERR_ADDR_LO)
    # After a clear, one event alone is not multiple
    await check_write(bench, ERR_ADDR_HI, 0)
    await check_write(bench, IRQ_STATUS, 0xFF)
    await bench.inject([(bench.banks - 1, regs.IRQ_ECC, 0x99)])
    await check_read(bench, ERR_INFO)
    await check_read(bench, IRQ_STATUS)
    # Two banks and a bridge in one cycle, with more than one event in each bank
    await check_write(bench, ERR_ADDR_HI, 0)
    await bench.inject([(0, regs.IRQ_ECC, 0x10, (regs.IRQ_TAG_PARITY, regs.IRQ_ECC)),
                        (bench.banks - 1, regs.IRQ_POISON_FLUSH, 0x20, (regs.IRQ_REMAP_PARITY,)),
                        (bench.banks, regs.IRQ_AXI_READ, 0x30)])
    for addr in (IRQ_STATUS, ERR_INFO, ERR_ADDR_LO):
        await check_read(bench, addr)
    # A read and a write error of one bridge in one cycle, after a clear
    await check_write(bench, ERR_ADDR_HI, 0)
    await check_write(bench, IRQ_STATUS, 0xFF)
    await bench.inject([(bench.banks + 1, regs.IRQ_AXI_READ, 0x3456, (regs.IRQ_AXI_WRITE,))])
    for addr in (IRQ_STATUS, ERR_INFO, ERR_ADDR_LO):
        await check_read(bench, addr)
    # The count saturates at 255
    for _ in range(40):
        await bench.inject([(source, regs.IRQ_ECC, 0x40, (regs.IRQ_ECC,) * 6) for source in range(bench.banks)][:2])
    await check_read(bench, ERR_INFO)


@cocotb.test()
async def test_clk_reset_alone(dut):
    """clk reset: PSLVERR during reset and init, reset in mid-access, access right after."""
    bench = await start(dut, 4)
    model = bench.model
    await check_write(bench, CTRL, 0x5)
    await check_write(bench, RATE_CAP, 77)
    await bench.inject([(2, 0, 0x999)])

    # Reset in the middle of a bank access that the bank answers slowly
    bench.bank_delay = (400, 400)
    task = cocotb.start_soon(raw_access(dut, BANK_BASE + 4))
    for _ in range(30):
        await RisingEdge(dut.clk)
    assert bench.pending, "the bank access did not reach the bank"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.init_done.value = 0
    model.reset()
    result = await task
    assert result == (1, 0), f"access cut by clk reset returned {result}"
    bench.bank_delay = (2, 12)

    # During reset: ID and VERSION answer, everything else fails
    await check_read(bench, ID)
    await check_read(bench, VERSION)
    await check_read(bench, CTRL, expect_error=True)
    await check_write(bench, CTRL, 0xF, expect_error=True)
    await check_read(bench, BANK_BASE, expect_error=True)
    for _ in range(6):
        await RisingEdge(dut.clk)

    # Access launched in the first pclk cycle after rst_n rises, still in the init sweep
    await FallingEdge(dut.pclk)
    dut.rst_n.value = 1
    rise = get_sim_time("ps")
    result = await raw_access(dut, CTRL)
    assert result == (1, 0), f"access during the init sweep returned {result}"
    await check_read(bench, ID)
    await release_init(bench, 30)
    await wait_for_service(dut, rise)

    # Registers are back at their reset values and the log is empty
    for addr in (CTRL, THRESH, RATE_CAP, IRQ_STATUS, IRQ_ENABLE, ERR_INFO, ERR_ADDR_LO):
        await check_read(bench, addr)
    bench.check_config_outputs()
    await check_read(bench, BANK_BASE + 8)


@cocotb.test()
async def test_pclk_reset_alone(dut):
    """pclk reset abandons the access in flight and leaves the clk side alone."""
    bench = await start(dut, 5)
    model = bench.model
    await check_write(bench, CTRL, 0x3)
    await check_write(bench, THRESH, 0x1234)
    await check_write(bench, IRQ_ENABLE, 0x7F)
    await bench.inject([(0, 1, 0x42)])

    for round_index in range(4):
        bench.bank_delay = (60, 200)
        state = {"reset": False}
        bank = round_index % bench.banks
        task = cocotb.start_soon(raw_access(dut, BANK_BASE + BANK_STRIDE * bank,
                                            abandon=lambda: state["reset"]))
        for _ in range(10 + 7 * round_index):
            await RisingEdge(dut.pclk)
        await FallingEdge(dut.pclk)
        dut.presetn.value = 0
        state["reset"] = True
        assert await task is None
        for _ in range(3):
            await RisingEdge(dut.pclk)
            assert dut.s_apb_pready.value == 0, "pready high in pclk reset"
        bench.bank_delay = (2, 12)

        # First access in the cycle presetn rises; it must see the new address
        await FallingEdge(dut.pclk)
        dut.presetn.value = 1
        other = (bank + 1) % bench.banks
        await check_read(bench, BANK_BASE + BANK_STRIDE * other + 4 * (round_index + 1))
        for addr in (CTRL, THRESH, IRQ_STATUS, ERR_INFO, ERR_ADDR_LO):
            await check_read(bench, addr)
        bench.check_config_outputs()
        assert dut.irq.value == 1, "irq lost across a pclk reset"

    # A write in flight when pclk resets either lands whole or not at all
    old = model.regs[RATE_CAP]
    state = {"reset": False}
    task = cocotb.start_soon(raw_access(dut, RATE_CAP, True, 0x4321, lambda: state["reset"]))
    await RisingEdge(dut.pclk)
    await RisingEdge(dut.pclk)
    await FallingEdge(dut.pclk)
    dut.presetn.value = 0
    state["reset"] = True
    await task
    await FallingEdge(dut.pclk)
    dut.presetn.value = 1
    result = await raw_access(dut, RATE_CAP)
    assert result in ((0, old), (0, 0x4321)), f"RATE_CAP after a cut write: {result}"
    model.regs[RATE_CAP] = result[1]
    await check_read(bench, CTRL)


@cocotb.test()
async def test_random_mix(dut):
    """Random register, bank and unmapped accesses with error events in between."""
    bench = await start(dut, 6)
    rng = bench.rng
    addrs = [ID, VERSION, CONFIG, STATUS, CTRL, THRESH, RATE_CAP, IRQ_STATUS, IRQ_ENABLE,
             ERR_INFO, ERR_ADDR_LO, ERR_ADDR_HI, 0x01C, 0x03C, PIN_PAGE] + list(MAINT_REGISTERS)
    for _ in range(200):
        choice = rng.random()
        if choice < 0.1:
            await bench.inject(bench.random_events())
            bench.check_config_outputs()
            continue
        if choice < 0.18:
            running = bench.model.maint.running
            bank = running.bank if running is not None else rng.randrange(bench.banks)
            await bench.maint_answer(bank, rng.getrandbits(3), rng.choice((0, 0, 1, 2, 3, 4)))
            bench.check_config_outputs()
            continue
        if choice < 0.45:
            bank = rng.randrange(bench.banks + 1)
            addr = BANK_BASE + BANK_STRIDE * bank + 4 * rng.randrange(12)
        else:
            addr = rng.choice(addrs) | rng.randrange(4)
        if rng.random() < 0.4 and bench.model.bank_of(addr & 0xFFFC) is None:
            await check_write(bench, addr, rng.getrandbits(32))
        else:
            await check_read(bench, addr)
        if rng.random() < 0.2:
            await bench.settle()
            bench.check_config_outputs()


@cocotb.test()
async def test_short_clk_reset(dut):
    """A one-cycle clk reset under a bank access, with init_done held, still fails the access."""
    bench = await start(dut, 8)
    bench.bank_delay = (300, 300)
    task = cocotb.start_soon(raw_access(dut, BANK_BASE + BANK_STRIDE + 12))
    for _ in range(40):
        await RisingEdge(dut.clk)
    assert bench.pending, "the bank access did not reach the bank"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.model.reset()
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    rise = get_sim_time("ps")
    bench.bank_delay = (2, 12)
    result = await task
    assert result == (1, 0), f"access cut by a short clk reset returned {result}"
    await wait_for_service(dut, rise)
    await check_read(bench, BANK_BASE + BANK_STRIDE + 12)
    await check_read(bench, CTRL)


async def pin_query_banks(bench, pins, queries, answers):
    """Home banks of the pin and query side-band: record each command and answer it from answers."""
    dut = bench.dut
    banks = bench.banks
    while True:
        await FallingEdge(dut.clk)
        dut.s_pin_done_valid.value = 0
        dut.s_query_valid.value = 0
        pin = int(dut.m_pin_valid.value)
        if pin:
            pins.append((pin, int(dut.m_pin_page.value), int(dut.m_pin_bank.value), int(dut.m_pin_unpin.value)))
        query = int(dut.m_query_valid.value)
        if query:
            queries.append((query, int(dut.m_query_page.value)))
            bank = query.bit_length() - 1
            cpn, pinned, err = answers["query"]
            for _ in range(3):
                await FallingEdge(dut.clk)
            dut.s_query_valid.value = 1 << bank
            dut.s_query_cpn.value = cpn << (33 * bank)
            dut.s_query_pin.value = pinned << bank
            dut.s_query_err.value = err << bank
        if answers.get("pin") is not None and pins:
            bank, ok, cause = answers.pop("pin")
            dut.s_pin_done_valid.value = 1 << bank
            dut.s_pin_done_ok.value = ok << bank
            dut.s_pin_done_cause.value = cause << (4 * bank)


@cocotb.test()
async def test_pins_and_queries(dut):
    """PIN_CMD reaches the page's home bank, a second command waits for BUSY to fall, the answer sets
    PIN_STATUS and on failure IRQ_STATUS bit 6; MAP_QUERY returns the home bank's answer."""
    bench = await start(dut, 9)
    banks = bench.banks
    pins, queries, answers = [], [], {"query": (0, 0, 0)}
    cocotb.start_soon(pin_query_banks(bench, pins, queries, answers))
    page = 0x12345 | (banks - 1)
    assert (await raw_access(dut, PIN_PAGE, True, page))[0] == 0
    assert (await raw_access(dut, PIN_PAGE))[1] == page
    assert (await raw_access(dut, PIN_CMD, True, 2 | (1 << 8)))[0] == 0
    status = (await raw_access(dut, PIN_STATUS))[1]
    assert status == 1, f"PIN_STATUS {status:#x} while busy"
    assert len(pins) == 1 and pins[0] == (1 << (banks - 1), page, 2 % banks, 1), pins
    # a second command while busy is refused and sends nothing
    assert (await raw_access(dut, PIN_CMD, True, 1))[0] == 1
    assert len(pins) == 1
    answers["pin"] = (1, 0, 2)
    for _ in range(20):
        await RisingEdge(dut.pclk)
    status = (await raw_access(dut, PIN_STATUS))[1]
    assert status == (2 << 4) | 4, f"PIN_STATUS {status:#x} after a failure"
    irq_status = (await raw_access(dut, IRQ_STATUS))[1]
    assert irq_status >> 6 & 1, "pin failure did not set IRQ_STATUS bit 6"
    # a pin that succeeds clears FAILED
    assert (await raw_access(dut, PIN_CMD, True, 0))[0] == 0
    assert (await raw_access(dut, PIN_STATUS))[1] == 1
    answers["pin"] = (0, 1, 0)
    for _ in range(20):
        await RisingEdge(dut.pclk)
    assert (await raw_access(dut, PIN_STATUS))[1] == 2

    # queries: identity, moved and pinned, parity error
    for cpn, pinned, err in [(page, 0, 0), ((1 << 32) | 0xABC1, 1, 0), (0, 0, 1)]:
        answers["query"] = (cpn, pinned, err)
        qpage = page if cpn != 0 else 0x777
        assert (await raw_access(dut, MAP_QUERY, True, qpage))[0] == 0
        assert queries[-1] == (1 << (qpage % banks), qpage)
        result = (await raw_access(dut, MAP_RESULT))[1]
        moved = int(cpn != qpage)
        want = 1 | (moved << 1) | (pinned << 2) | (err << 3) | ((cpn >> 32) << 16)
        assert result == want, f"MAP_RESULT {result:#x} expected {want:#x}"
        assert (await raw_access(dut, MAP_FRAME))[1] == cpn & 0xFFFFFFFF


@cocotb.test()
async def test_pclk_reset_during_pin(dut):
    """A pclk reset while a pin runs leaves the pin running; its result shows after presetn rises."""
    bench = await start(dut, 10)
    banks = bench.banks
    pins, queries, answers = [], [], {"query": (0, 0, 0)}
    cocotb.start_soon(pin_query_banks(bench, pins, queries, answers))
    page = 0x4000 | 1
    assert (await raw_access(dut, PIN_PAGE, True, page))[0] == 0
    assert (await raw_access(dut, PIN_CMD, True, 0))[0] == 0
    await FallingEdge(dut.pclk)
    dut.presetn.value = 0
    for _ in range(3):
        await FallingEdge(dut.pclk)
    answers["pin"] = (page % banks, 1, 0)
    dut.presetn.value = 1
    for _ in range(30):
        await RisingEdge(dut.pclk)
    assert len(pins) == 1
    assert (await raw_access(dut, PIN_STATUS))[1] == 2, "pin result lost across a pclk reset"
    assert (await raw_access(dut, PIN_PAGE))[1] == page


async def cut_access(dut, addr, data, access_cycles, reset_cycles, write=True):
    """An access whose access phase presetn cuts after access_cycles pclk edges."""
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = int(write)
    dut.s_apb_paddr.value = addr
    dut.s_apb_pwdata.value = data
    dut.s_apb_pstrb.value = 0xF
    await RisingEdge(dut.pclk)
    dut.s_apb_penable.value = 1
    for _ in range(access_cycles):
        await RisingEdge(dut.pclk)
    await FallingEdge(dut.pclk)
    assert dut.s_apb_pready.value == 0, f"access to {addr:#x} finished before the cut"
    dut.presetn.value = 0
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    for _ in range(reset_cycles):
        await FallingEdge(dut.pclk)
    dut.presetn.value = 1


@cocotb.test()
async def test_map_query_cut_by_pclk_reset(dut):
    """A MAP_QUERY write cut by presetn after one to three access cycles still runs its lookup, also
    when it follows another access at once; the first MAP_RESULT read after presetn rises shows it."""
    bench = await start(dut, 15)
    banks = bench.banks
    rng = bench.rng
    pins, queries, answers = [], [], {"query": (0, 0, 0)}
    cocotb.start_soon(pin_query_banks(bench, pins, queries, answers))
    for round_index in range(12):
        page = rng.getrandbits(32)
        cpn = page if round_index % 4 == 0 else rng.getrandbits(33)
        pinned = rng.getrandbits(1)
        err = int(round_index % 5 == 4)
        answers["query"] = (cpn, pinned, err)
        before = len(queries)

        # Odd rounds start while the previous handshake returns to idle
        if round_index % 2:
            await check_read(bench, CTRL)
        else:
            for _ in range(10):
                await RisingEdge(dut.pclk)
        access_cycles = 1 + round_index % 3
        await cut_access(dut, MAP_QUERY, page, access_cycles, 1 + round_index % 4)

        what = f"round {round_index}, page {page:#x} cut after {access_cycles} access cycles"
        result = (await raw_access(dut, MAP_RESULT))[1]
        assert queries[before:] == [(1 << (page % banks), page)], f"{what}: queries sent {queries[before:]}"
        moved = int(cpn != page)
        want = 1 | (moved << 1) | (pinned << 2) | (err << 3) | ((cpn >> 32) << 16)
        assert result == want, f"{what}: MAP_RESULT {result:#x}, expected {want:#x}"
        frame = (await raw_access(dut, MAP_FRAME))[1]
        assert frame == cpn & 0xFFFFFFFF, f"{what}: MAP_FRAME {frame:#x}, expected {cpn & 0xFFFFFFFF:#x}"
        await check_read(bench, CTRL)


def random_maint_command(bench, op=None):
    """A MAINT_CMD value with noise in the ignored bits."""
    rng = bench.rng
    value = rng.getrandbits(32) & ~3
    if op is None:
        op = rng.randrange(1, 4)
    if rng.random() < 0.5:
        value &= ~regs.MAINT_CMD_SETWAY
    return value | op


async def random_maint_address(bench):
    line = bench.rng.getrandbits(LINE_ADDR_W)
    low = ((line << 6) & 0xFFFFFFFF) | bench.rng.getrandbits(6)
    high = (line >> 26) | (bench.rng.getrandbits(20) << 12)
    for addr, data in ((regs.MAINT_ADDR_LO, low), (regs.MAINT_ADDR_HI, high)):
        await check_write(bench, addr, data)
    for addr in (regs.MAINT_ADDR_LO, regs.MAINT_ADDR_HI):
        await check_read(bench, addr)
    assert bench.model.maint.line == line


@cocotb.test()
async def test_maintenance_commands(dut):
    """MAINT registers against the register model: the command reaches its bank, BUSY refuses a
    second one, operation 0 is refused, every answer sets MAINT_STATUS and IRQ_STATUS bit 7."""
    bench = await start(dut, 12)
    model = bench.model
    for addr in MAINT_REGISTERS + (IRQ_STATUS,):
        await check_read(bench, addr)

    # Operation 0 is refused whatever else the write holds
    for value in (0, regs.MAINT_CMD_SETWAY, 0xFFFFFFFC):
        await maint_command(bench, value)
    await check_read(bench, regs.MAINT_STATUS)
    await check_read(bench, IRQ_STATUS)

    # Answers of every shape, by address and by set and way
    answers = [(0, 0), (1, 0), (3, 0), (7, 0), (0, 2), (1, 1), (3, 4), (5, 3), (7, 0xF)]
    await check_write(bench, IRQ_ENABLE, 1 << regs.IRQ_MAINT_DONE)
    for round_index in range(24):
        await random_maint_address(bench)
        command = await maint_command(bench, random_maint_command(bench))
        assert command is not None
        await check_read(bench, regs.MAINT_STATUS)

        # Refused while busy
        await maint_command(bench, random_maint_command(bench))
        await check_read(bench, regs.MAINT_STATUS)
        flags, cause = answers[round_index % len(answers)]
        await bench.maint_answer(command.bank, flags, cause)
        bench.check_config_outputs()
        await check_read(bench, regs.MAINT_STATUS)
        await check_read(bench, IRQ_STATUS)

        # A stray answer while idle changes nothing
        if round_index % 3 == 0:
            await bench.maint_answer(bench.rng.randrange(bench.banks), 7, 4)
            await check_read(bench, regs.MAINT_STATUS)

        # Clear bit 7, sometimes, and mask it from irq
        if round_index % 2:
            await check_write(bench, IRQ_STATUS, 1 << regs.IRQ_MAINT_DONE)
        if round_index % 5 == 4:
            await check_write(bench, IRQ_ENABLE, bench.rng.getrandbits(IRQ_BITS))
        await bench.settle()
        bench.check_config_outputs()
        await check_read(bench, IRQ_STATUS)

    # The same set and way on every bank, with the ignored bank and set bits set
    for bank in range(bench.banks):
        value = regs.MAINT_CLEAN | regs.MAINT_CMD_SETWAY | (0xF << 4) | ((bank | 0xF0) << 8) | (0x7FF << 16)
        command = await maint_command(bench, value)
        assert command.bank == bank
        await bench.maint_answer(bank, 1, 0)
        await check_read(bench, regs.MAINT_STATUS)

    # An error event and a finish in the same cycle both land
    await check_write(bench, IRQ_STATUS, 0xFF)
    command = await maint_command(bench, regs.MAINT_FLUSH)
    bench.maint_answers.append((command.bank, 2, 0))
    await bench.inject([(0, regs.IRQ_AXI_WRITE, 0x1234)])
    model.maint_finished(2, 0)
    await check_read(bench, IRQ_STATUS)
    await check_read(bench, regs.MAINT_STATUS)


@cocotb.test()
async def test_maintenance_pclk_reset(dut):
    """A pclk reset leaves a running command alone, also when its bank answers during the reset; the
    outcome shows at the first read after presetn rises."""
    bench = await start(dut, 13)
    await check_write(bench, IRQ_ENABLE, 0xFF)
    for round_index in range(4):
        await random_maint_address(bench)
        command = await maint_command(bench, random_maint_command(bench))
        await FallingEdge(dut.pclk)
        dut.presetn.value = 0
        for _ in range(2 + round_index):
            await FallingEdge(dut.pclk)
        flags, cause = (round_index + 3) & 7, (0, 4, 1, 0)[round_index]
        await bench.maint_answer(command.bank, flags, cause, settle=False)
        for _ in range(3):
            await FallingEdge(dut.pclk)
            assert dut.s_apb_pready.value == 0, "pready high in pclk reset"
        dut.presetn.value = 1
        await check_read(bench, regs.MAINT_STATUS)
        await check_read(bench, IRQ_STATUS)
        await check_read(bench, regs.MAINT_ADDR_LO)
        bench.check_config_outputs()
        assert dut.irq.value == 1, "maintenance finish lost across a pclk reset"
        await check_write(bench, IRQ_STATUS, 0xFF)

    # A MAINT_CMD write cut by the pclk reset either starts its command or not
    state = {"reset": False}
    value = regs.MAINT_INVALIDATE
    before = len(bench.maint_sent)
    task = cocotb.start_soon(raw_access(dut, regs.MAINT_CMD, True, value, lambda: state["reset"]))
    await RisingEdge(dut.pclk)
    await RisingEdge(dut.pclk)
    await FallingEdge(dut.pclk)
    dut.presetn.value = 0
    state["reset"] = True
    await task
    await FallingEdge(dut.pclk)
    dut.presetn.value = 1
    status = (await raw_access(dut, regs.MAINT_STATUS))[1]
    if len(bench.maint_sent) > before:
        _, command = bench.model.maint.write(regs.MAINT_CMD, value)
        bench.check_maint_sent(command, before)
        assert status == regs.MAINT_BUSY, f"MAINT_STATUS {status:#x} after a cut command write"
        await bench.maint_answer(command.bank, 0, 0)
    else:
        assert status == bench.model.maint.status, f"MAINT_STATUS {status:#x} after a cut write"
    await check_read(bench, regs.MAINT_STATUS)


@cocotb.test()
async def test_maintenance_clk_reset(dut):
    """A clk reset abandons the command: MAINT registers and bit 7 read 0, an answer during or after
    the reset is ignored, and the first command afterwards runs."""
    bench = await start(dut, 14)
    model = bench.model
    await check_write(bench, IRQ_ENABLE, 0xFF)
    await random_maint_address(bench)
    command = await maint_command(bench, random_maint_command(bench))
    await bench.maint_answer(command.bank, 3, 0)
    await random_maint_address(bench)
    command = await maint_command(bench, random_maint_command(bench))

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.init_done.value = 0
    model.reset()
    bench.maint_answers.append((command.bank, 7, 2))
    for _ in range(6):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    rise = get_sim_time("ps")
    assert int(dut.m_maint_valid.value) == 0, "maintenance command sent in clk reset"
    await release_init(bench, 10)
    await wait_for_service(dut, rise)
    for addr in MAINT_REGISTERS + (IRQ_STATUS,):
        await check_read(bench, addr)
    bench.check_config_outputs()

    # An answer for the abandoned command arriving late is not taken
    await bench.maint_answer(command.bank, 7, 4)
    await check_read(bench, regs.MAINT_STATUS)
    await check_read(bench, IRQ_STATUS)

    command = await maint_command(bench, regs.MAINT_FLUSH)
    assert command.bank == 0
    await bench.maint_answer(0, 6, 0)
    await check_read(bench, regs.MAINT_STATUS)
    await check_read(bench, IRQ_STATUS)


def clock_periods():
    return int(os.environ.get("ZL2_CLK_PS", "2500")), int(os.environ.get("ZL2_PCLK_PS", "7300"))


class Access:
    """One transfer of a reset round, with the answer it must give if it ends before rst_n falls."""

    def __init__(self, bench, name, addr, write=False, data=0):
        self.name = name
        self.addr = addr
        self.write = write
        self.data = data
        self.normal = None if write else bench.model.read(addr)
        self.times = {}
        self.result = None

    async def run(self, dut, watchdog=WATCHDOG_PCLK):
        self.result = await raw_access(dut, self.addr, self.write, self.data, times=self.times,
                                       watchdog=watchdog)

    def answered_normally(self):
        return self.result[0] == 0 and (self.write or self.result[1] == self.normal)


class ResetRounds:
    """Rounds of APB accesses that meet a long clk reset, and the checks of their answers."""

    def __init__(self, bench):
        self.bench = bench
        self.clk_ps, self.pclk_ps = clock_periods()
        # The interface allows one clk cycle and four pclk cycles from the fall, and the bench sees
        # pready half a pclk cycle late. An access that waits out the reset is hundreds over.
        self.bound = self.clk_ps / self.pclk_ps + 4.5
        self.met = {}
        self.rounds = {}

    def new_access(self, kind):
        """An access of one of the four kinds that cross to clk."""
        bench = self.bench
        rng = bench.rng
        if kind == "THRESH write":
            return Access(bench, kind, THRESH, True, rng.getrandbits(32))
        if kind == "bank read":
            bank = rng.randrange(bench.banks)
            return Access(bench, kind, BANK_BASE + BANK_STRIDE * bank + 4 * rng.randrange(BANK_WORDS))
        if kind == "MAP_QUERY write":
            return Access(bench, kind, MAP_QUERY, True, rng.getrandbits(32))
        return Access(bench, kind, PIN_CMD, True, rng.getrandbits(4) | (rng.getrandbits(1) << 8))

    def watchdog(self, reset_cycles):
        return WATCHDOG_PCLK + math.ceil(reset_cycles * self.clk_ps / self.pclk_ps)

    async def prepare(self):
        """Registers away from their reset values, so that the reset shows in them."""
        bench = self.bench
        rng = bench.rng
        await check_write(bench, CTRL, rng.getrandbits(32) | 1)
        await check_write(bench, RATE_CAP, rng.randrange(257, 0x10000))
        await check_write(bench, IRQ_ENABLE, rng.randrange(1, 0x100))

    async def drop(self, when, state):
        """Drop rst_n and init_done at the first clk falling edge at or after when() ps."""
        dut = self.bench.dut
        while True:
            await FallingEdge(dut.clk)
            target = when()
            if target is not None and get_sim_time("ps") >= target:
                break
        dut.rst_n.value = 0
        dut.init_done.value = 0
        state["fall"] = get_sim_time("ps")
        self.bench.model.reset()

    async def finish(self, case, what, accesses, task, state, reset_cycles):
        """Hold the reset, check every access of the round, release the reset and the init sweep, and
        check the registers."""
        bench = self.bench
        dut = bench.dut
        while "fall" not in state:
            await FallingEdge(dut.clk)
        fall = state["fall"]
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)

        # Every access must be over before rst_n rises
        rise = get_sim_time("ps")
        dut.rst_n.value = 1
        bench.bank_delay = (2, 12)
        if not task.done():
            init = cocotb.start_soon(release_init(bench, 20))
            await task
            await init
            late = [f"{access.name} ended {(access.times['end'] - rise) / self.pclk_ps:.1f} pclk cycles "
                    f"after rst_n rose with {access.result}" for access in accesses
                    if access.times.get("end", 0) > rise]
            raise AssertionError(f"{what}: still open when rst_n rose after {reset_cycles} clk cycles; "
                                 + "; ".join(late))
        await task

        for access in accesses:
            self.check(what, access, fall)
        second = accesses[-1]
        offset = (fall - second.times["access"]) / self.clk_ps
        met = second.times["end"] > fall and (len(accesses) == 1 or accesses[-2].times["end"] < fall)
        self.rounds[case] = self.rounds.get(case, 0) + 1
        self.met[case] = self.met.get(case, 0) + int(met)
        waits = [(access.times["end"] - max(access.times["access"], fall)) / self.pclk_ps
                 for access in accesses]
        dut._log.info("%s: rst_n fell %+.1f clk cycles from the access phase, answers %s, pclk cycles from "
                      "the fall %s, met %d", what, offset, [access.result for access in accesses],
                      " ".join(f"{wait:.1f}" for wait in waits), met)

        # Reset values, and a normal access
        await release_init(bench, bench.rng.randint(5, 40))
        await wait_for_service(dut, rise)
        for addr in (CTRL, THRESH, RATE_CAP, IRQ_ENABLE, PIN_STATUS, MAP_RESULT, MAP_FRAME):
            await check_read(bench, addr)
        bench.check_config_outputs()
        await check_read(bench, BANK_BASE + BANK_STRIDE * bench.rng.randrange(bench.banks))

    def check(self, what, access, fall):
        what = f"{what}: {access.name} at {access.addr:#x}"
        start, end = access.times["access"], access.times["end"]
        if end < fall:
            assert access.answered_normally(), \
                f"{what} ended before the reset with {access.result}, expected PSLVERR 0, data {access.normal}"
            return
        cycles = (end - max(start, fall)) / self.pclk_ps
        assert cycles <= self.bound, \
            f"{what}: PREADY {cycles:.1f} pclk cycles into the clk reset, bound {self.bound:.1f}"

        # One in flight at the fall may still bring its own answer
        if start < fall and access.answered_normally():
            return
        pslverr, prdata = access.result
        assert pslverr == 1 and (access.write or prdata == 0), \
            f"{what} ended in the clk reset with {access.result}, expected PSLVERR and read data 0"

    def check_met(self, case, least):
        met, rounds = self.met.get(case, 0), self.rounds.get(case, 0)
        self.bench.dut._log.info("%s: %d of %d rounds met the reset", case, met, rounds)
        assert met >= least, f"{case}: only {met} of {rounds} rounds met the reset, expected {least}"


KINDS = ("THRESH write", "bank read", "MAP_QUERY write", "PIN_CMD write")


@cocotb.test()
async def test_clk_reset_meets_back_to_back(dut):
    """A long clk reset falling around the access phase of an access right behind a completed one,
    behind a presetn pulse, or waiting behind an access cut by presetn: every access ends in the
    reset with PSLVERR within a few pclk cycles, and the registers come back at their reset values."""
    bench = await start(dut, 16)
    rng = bench.rng
    rounds = ResetRounds(bench)
    clk_ps, pclk_ps = rounds.clk_ps, rounds.pclk_ps
    pins, queries, answers = [], [], {"query": (0, 0, 0)}
    cocotb.start_soon(pin_query_banks(bench, pins, queries, answers))

    # Back to back behind a completed access, rst_n swept from 3 clk cycles before the second's access
    # phase to 4 after. The completed access is timed first on its own to place the fall.
    case = "back to back"
    index = 0
    for kind in KINDS:
        for offset in range(-3, 5):
            await rounds.prepare()
            first_addr = rng.choice((CTRL, RATE_CAP, IRQ_ENABLE))
            for _ in range(8):
                await RisingEdge(dut.pclk)
            calibration = Access(bench, "calibration", first_addr)
            await calibration.run(dut)
            assert calibration.answered_normally(), f"calibration read returned {calibration.result}"
            latency = calibration.times["end"] - calibration.times["access"]
            for _ in range(8):
                await RisingEdge(dut.pclk)

            first = Access(bench, "completed read", first_addr)
            second = rounds.new_access(kind)
            reset_cycles = rng.randint(300, 3000)
            state = {}

            def when(first=first, latency=latency, offset=offset):
                if "access" not in first.times:
                    return None
                return first.times["access"] + latency + 1.5 * pclk_ps + offset * clk_ps

            async def both(first=first, second=second, watchdog=rounds.watchdog(reset_cycles)):
                await first.run(dut, watchdog)
                await second.run(dut, watchdog)

            cocotb.start_soon(rounds.drop(when, state))
            task = cocotb.start_soon(both())
            what = f"{case} round {index}, {kind} at offset {offset:+d}, reset {reset_cycles}"
            await rounds.finish(case, what, [first, second], task, state, reset_cycles)
            index += 1
    rounds.check_met(case, rounds.rounds[case] // 2)

    # Right after a presetn pulse that follows a completed access, rst_n falling from one clk cycle
    # before presetn rises to three after
    case = "after presetn"
    for index in range(16):
        await rounds.prepare()
        first = Access(bench, "completed read", rng.choice((CTRL, RATE_CAP, IRQ_ENABLE)))
        second = rounds.new_access(KINDS[index % len(KINDS)])
        gap, pulse, delay = rng.randint(0, 1), rng.randint(1, 2), rng.randint(0, 2)
        offset = index % 5 - 1
        reset_cycles = rng.randint(300, 3000)
        await first.run(dut)
        for _ in range(gap):
            await RisingEdge(dut.pclk)
        await FallingEdge(dut.pclk)
        dut.presetn.value = 0
        presetn_rise = get_sim_time("ps") + pulse * pclk_ps
        state = {}
        cocotb.start_soon(rounds.drop(lambda rise=presetn_rise, offset=offset: rise + offset * clk_ps, state))
        for _ in range(pulse):
            await FallingEdge(dut.pclk)
        dut.presetn.value = 1
        for _ in range(delay):
            await FallingEdge(dut.pclk)
        task = cocotb.start_soon(second.run(dut, rounds.watchdog(reset_cycles)))
        what = (f"{case} round {index}, {second.name} started {delay} pclk cycles after a presetn pulse of "
                f"{pulse}, offset {offset:+d}, reset {reset_cycles}")
        await rounds.finish(case, what, [first, second], task, state, reset_cycles)
    rounds.check_met(case, rounds.rounds[case] // 2)

    # Waiting behind an access that presetn cut after one to three access cycles, which is still
    # carried out on clk when rst_n falls
    case = "behind a cut access"
    for index in range(16):
        await rounds.prepare()
        second = rounds.new_access(KINDS[index % len(KINDS)])
        access_cycles, pulse = rng.randint(1, 3), rng.randint(1, 3)
        offset = index % 6
        reset_cycles = rng.randint(300, 3000)
        if index % 4 == 3:
            cut = "MAP_QUERY write"
            await cut_access(dut, MAP_QUERY, rng.getrandbits(32), access_cycles, pulse)
        else:
            cut = "bank read"
            delay = rng.randint(20, 80)
            bench.bank_delay = (delay, delay)
            bank = rng.randrange(bench.banks)
            await cut_access(dut, BANK_BASE + BANK_STRIDE * bank, 0, access_cycles, pulse, write=False)
        presetn_rise = get_sim_time("ps")
        state = {}
        task = cocotb.start_soon(second.run(dut, rounds.watchdog(reset_cycles)))
        cocotb.start_soon(rounds.drop(lambda rise=presetn_rise, offset=offset: rise + offset * clk_ps, state))
        what = (f"{case} round {index}, {second.name} behind a {cut} cut after {access_cycles} access "
                f"cycles, offset {offset:+d}, reset {reset_cycles}")
        await rounds.finish(case, what, [second], task, state, reset_cycles)
    rounds.check_met(case, rounds.rounds[case] // 2)

    # Every register at its reset value, then normal traffic
    bench.bank_delay = (2, 12)
    for addr in (ID, VERSION, CONFIG, STATUS, CTRL, THRESH, RATE_CAP, IRQ_STATUS, IRQ_ENABLE, ERR_INFO,
                 ERR_ADDR_LO, ERR_ADDR_HI, PIN_PAGE, PIN_STATUS, MAP_RESULT, MAP_FRAME) + MAINT_REGISTERS:
        await check_read(bench, addr)
    bench.check_config_outputs()
    await check_write(bench, THRESH, 0x2A15)
    await check_read(bench, THRESH)
    for bank in range(bench.banks):
        await check_read(bench, BANK_BASE + BANK_STRIDE * bank + 4 * rng.randrange(BANK_WORDS))
    before = len(queries)
    answers["query"] = (0x1234, 0, 0)
    assert (await raw_access(dut, MAP_QUERY, True, 0x1234))[0] == 0, "MAP_QUERY write after the rounds"
    assert queries[before:] == [(1 << (0x1234 % bench.banks), 0x1234)], f"queries sent {queries[before:]}"
    result = (await raw_access(dut, MAP_RESULT))[1]
    assert result == 1, f"MAP_RESULT {result:#x} after an identity query"


# Registers of the clk domain that the reset tests write, with their reset values
CLK_REGISTERS = {CTRL: 0xE, THRESH: (32 << 8) | 8, RATE_CAP: 256, IRQ_ENABLE: 0, PIN_PAGE: 0}
CFG_PORTS = {CTRL: "cfg_ctrl", THRESH: "cfg_thresh", RATE_CAP: "cfg_rate_cap"}


def masked(addr, data):
    return data & WRITABLE[addr] if addr in WRITABLE else data


def bank_address(bank, word):
    return BANK_BASE + BANK_STRIDE * bank + 4 * word


class Window:
    """One clk reset: rst_n low from fall to rise, the clk side ready again at ready, and an access that
    starts after served never failing for it."""

    def __init__(self, fall):
        self.fall = fall
        self.rise = None
        self.ready = None
        self.served = None
        self.presetn_rise = None
        # First access that started after served
        self.checked = None
        self.probed = False

    def covers(self, time):
        return self.fall <= time and (self.ready is None or time < self.ready)


class Transfer:
    """One APB transfer, with its times and answer, or none when presetn cut it."""

    def __init__(self, addr, write=False, data=0):
        self.addr = addr
        self.write = write
        self.data = data
        self.times = {}
        self.result = None
        self.cut = False
        # A cut transfer may still act on clk until the next transfer has ended
        self.until = None

    @property
    def start(self):
        return self.times.get("access")

    @property
    def end(self):
        return self.times.get("end")

    def done(self, pclk_ps):
        """When PREADY rose, half a pclk cycle before the bench saw it."""
        return self.end - pclk_ps / 2


class ClkResetChecker:
    """Checks APB transfers that meet clk resets and presetn pulses from the ports alone: every answer
    against a model of the registers, every wait against the clk reset rule, and every side-band
    request and cfg change against the transfers that may have caused it."""

    def __init__(self, bench, seed):
        self.bench = bench
        self.dut = bench.dut
        self.seed = seed
        self.clk_ps, self.pclk_ps = clock_periods()
        self.bound = self.clk_ps + 4.5 * self.pclk_ps
        # An access that starts within one clk and three pclk cycles of INIT_DONE may still fail. We
        # allow a clk cycle more for STATUS.INIT_DONE behind init_done and a pclk cycle for setup.
        self.grace = 3 * self.clk_ps + 4 * self.pclk_ps
        self.revival = service_delay(self.clk_ps, self.pclk_ps)
        # Longest wait of an access far from any reset, less its bank's delay, once calibrated
        self.normal = None
        self.presetn_falls = []
        self.late = []
        self.hang = 32 * self.pclk_ps + 80 * self.clk_ps
        self.margin = 3 * self.clk_ps
        self.windows = []
        self.transfers = []
        self.starts = []
        self.cuts = []
        self.values = {addr: {value} for addr, value in CLK_REGISTERS.items()}
        # Resets already applied to the values
        self.applied = 0
        now = get_sim_time("ps")
        self.cfg = {addr: [(now, int(getattr(self.dut, port).value))] for addr, port in CFG_PORTS.items()}
        self.checked_requests = 0
        self.checked_changes = {addr: 1 for addr in CFG_PORTS}
        self.checked_transfers = 0
        self.met = collections.Counter()
        for bank in bench.model.bank_values:
            for word in range(BANK_WORDS):
                bank[word] |= 1 << bench.rng.randrange(32)
        cocotb.start_soon(self.watch_cfg())

    def where(self):
        return f"clk {self.clk_ps} ps, pclk {self.pclk_ps} ps, seed {self.seed}"

    async def watch_cfg(self):
        ports = [(addr, getattr(self.dut, port)) for addr, port in CFG_PORTS.items()]
        while True:
            await First(*(port.value_change for _, port in ports))
            now = get_sim_time("ps")
            for addr, port in ports:
                value = int(port.value)
                if value != self.cfg[addr][-1][1]:
                    self.cfg[addr].append((now, value))

    async def clk_reset(self, low, init=None):
        """Called at a clk falling edge: rst_n low for low clk cycles, and init_done low with it until init
        clk cycles after rst_n rises, or held high when init is None. Returns once clk is ready."""
        dut = self.dut
        window = Window(get_sim_time("ps"))
        self.windows.append(window)
        dut.rst_n.value = 0
        if init is not None:
            dut.init_done.value = 0
        for _ in range(low):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        window.rise = get_sim_time("ps")
        for _ in range(init or 0):
            await FallingEdge(dut.clk)
        dut.init_done.value = 1
        window.ready = get_sim_time("ps")
        window.served = max(window.ready + self.grace, window.rise + self.revival)
        if window.presetn_rise is not None:
            window.served = max(window.served, window.presetn_rise + self.revival)
        return window

    def presetn_rose(self):
        """A pclk reset that ends inside a clk reset's window restarts the window from its own rise, as
        the interface counts it from the later of the two."""
        now = get_sim_time("ps")
        if not self.windows:
            return
        window = self.windows[-1]
        if window.served is None:
            window.presetn_rise = now
        elif now <= window.served:
            window.presetn_rise = now
            window.served = max(window.served, now + self.revival)

    def long_reset(self):
        """rst_n and init sweep cycles that together last two pclk cycles or more."""
        rng = self.bench.rng
        low = rng.randint(1, 60)
        least = math.ceil(2 * self.pclk_ps / self.clk_ps) + 1
        return low, max(0, least - low) + rng.randint(0, 80)

    async def quiet(self):
        """Wait until every clk reset is over and an access can no longer fail for it."""
        while self.windows and self.windows[-1].ready is None:
            await FallingEdge(self.dut.clk)
        if self.windows:
            while get_sim_time("ps") < self.windows[-1].served:
                await FallingEdge(self.dut.pclk)

    async def run(self, transfer, cut_after=None, pulse=1):
        """Drive one transfer; with cut_after, presetn falls for pulse cycles after that many access
        cycles unless it has ended."""
        dut = self.dut
        abandon = None
        if cut_after is not None:
            edges = [0]

            def abandon():
                edges[0] += 1
                return edges[0] > cut_after
        watchdog = math.ceil((self.hang + self.bound) / self.pclk_ps) + 8
        transfer.result = await raw_access(dut, transfer.addr, transfer.write, transfer.data, abandon=abandon,
                                           times=transfer.times, watchdog=watchdog)
        self.transfers.append(transfer)
        self.starts.append(transfer.start)
        if transfer.result is None:
            transfer.cut = True
            dut.presetn.value = 0
            self.presetn_falls.append(get_sim_time("ps"))
            for _ in range(pulse):
                await FallingEdge(dut.pclk)
            dut.presetn.value = 1
            self.presetn_rose()
            self.cuts.append(transfer)
            self.met["cut by presetn"] += 1
            return transfer
        self.finish(transfer)
        return transfer

    async def access(self, addr, write=False, data=0, **kwargs):
        return await self.run(Transfer(addr, write, data), **kwargs)

    async def presetn_pulse(self, cycles):
        await FallingEdge(self.dut.pclk)
        self.dut.presetn.value = 0
        self.presetn_falls.append(get_sim_time("ps"))
        for _ in range(cycles):
            await FallingEdge(self.dut.pclk)
        self.dut.presetn.value = 1
        self.presetn_rose()
        self.met["presetn pulse between accesses"] += 1

    def describe(self, transfer):
        kind = f"write {transfer.data:#x} to" if transfer.write else "read of"
        text = f"{kind} {transfer.addr:#x} from {transfer.start} ps"
        if transfer.end is not None:
            text += f" to {transfer.end} ps"
        resets = [f"[{w.fall}, {w.rise}, {w.ready}, {w.served}]" for w in self.windows
                  if w.fall < (transfer.end or math.inf) + self.grace
                  and (w.served is None or w.served > transfer.start - self.bound)]
        if resets:
            text += ", clk resets (fall, rise, ready, served) " + " ".join(resets)
        pulses = [f"{time}" for time in self.presetn_falls
                  if resets and self.windows[-1].fall - self.hang <= time <= (transfer.end or math.inf)]
        if pulses:
            text += ", presetn falls " + " ".join(pulses)
        return f"{text} ({self.where()})"

    def fresh(self, addr):
        """Write data for addr that changes the register and is not its reset value."""
        rng = self.bench.rng
        while True:
            data = rng.getrandbits(32)
            value = masked(addr, data)
            if value not in self.values[addr] and value != CLK_REGISTERS[addr] and value != 0:
                return data

    def bank_value(self, addr):
        bank, word = self.bench.model.bank_of(addr)
        return self.bench.model.bank_values[bank][word]

    def finish(self, transfer):
        start, end = transfer.start, transfer.end
        done = transfer.done(self.pclk_ps)
        what = self.describe(transfer)
        pslverr, prdata = transfer.result
        if any(w.fall <= start for w in self.windows[self.applied:]):
            self.values = {addr: {value} for addr, value in CLK_REGISTERS.items()}
        falls = [w for w in self.windows[self.applied:] if start < w.fall < done]
        inside = next((w for w in self.windows if w.covers(start)), None)
        near = [w for w in self.windows if w.fall < done and (w.served is None or start <= w.served)]
        revived = any(w.ready is not None and start < w.ready < done for w in self.windows)
        last = next((w for w in reversed(self.windows) if w.fall < start), None)

        # Waits
        assert end - start <= self.hang, f"{what}: waited {(end - start) / self.pclk_ps:.1f} pclk cycles"
        for window in falls:
            length = (window.ready if window.ready is not None else done) - window.fall
            if length >= 2 * self.pclk_ps:
                assert end - window.fall <= self.bound, \
                    (f"{what}: PREADY {(end - window.fall) / self.pclk_ps:.1f} pclk cycles after rst_n fell at "
                     f"{window.fall} ps, bound {self.bound / self.pclk_ps:.1f}")
        if inside is not None and (inside.ready is None or inside.ready - start >= self.bound):
            assert end - start <= self.bound, \
                f"{what}: started in a clk reset and waited {(end - start) / self.pclk_ps:.1f} pclk cycles"

        # Answer
        if pslverr:
            # Late service with presetn pulsed since the reset fails at the end of the test
            if not near and last is not None and any(last.fall <= time <= start for time in self.presetn_falls):
                self.late.append(what)
            else:
                assert near, f"{what}: PSLVERR with no clk reset near"
            assert transfer.write or prdata == 0, f"{what}: PSLVERR with read data {prdata:#x}"
        else:
            assert inside is None or (inside.ready is not None and done > inside.ready), \
                f"{what}: OKAY although clk was in reset for the whole access"
            if not transfer.write:
                if transfer.addr in CLK_REGISTERS:
                    expected = set()
                    if inside is None:
                        expected |= self.values[transfer.addr]
                    if revived:
                        expected.add(CLK_REGISTERS[transfer.addr])
                    expected |= {masked(cut.addr, cut.data) for cut in self.cuts
                                 if cut.write and cut.addr == transfer.addr}
                else:
                    expected = {self.bank_value(transfer.addr)}
                assert prdata in expected, \
                    f"{what}: OKAY with {prdata:#x}, expected PSLVERR or one of {sorted(hex(v) for v in expected)}"

        # First access after the last clk reset's window
        if last is not None and last.served is not None and start > last.served and not falls \
                and last.checked is None:
            last.checked = transfer
            if not pslverr:
                self.check_latency(transfer, last, what)

        # Model: cut writes first, then the resets, then this transfer
        cut_writes = [(cut.addr, masked(cut.addr, cut.data)) for cut in self.cuts
                      if cut.write and cut.addr in self.values]
        for cut in self.cuts:
            cut.until = end
        self.cuts = []
        if falls:
            self.values = {addr: {value} for addr, value in CLK_REGISTERS.items()}
            if not revived:
                cut_writes = []
        for addr, value in cut_writes:
            self.values[addr].add(value)
        addr = transfer.addr
        if addr in self.values:
            if transfer.write:
                data = masked(addr, transfer.data)
                if not falls:
                    if not pslverr:
                        self.values[addr] = {data}
                elif not pslverr and falls[-1].ready is not None and falls[-1].ready < done:
                    self.values[addr] = {CLK_REGISTERS[addr], data}
            elif not pslverr and not falls and inside is None:
                self.values[addr] = {prdata}
        self.applied = sum(1 for w in self.windows if w.fall < done)

        # What the transfer met
        if falls:
            self.met["in flight at a clk reset"] += 1
            if any((w.ready if w.ready is not None else done) - w.fall >= 2 * self.pclk_ps for w in falls):
                self.met["in flight at a long clk reset"] += 1
            else:
                self.met["in flight at a short clk reset"] += 1
            self.met["PSLVERR across a clk reset" if pslverr else "own answer across a clk reset"] += 1
        if len(falls) >= 2:
            self.met["in flight at two clk resets"] += 1
        if inside is not None:
            self.met["started in a clk reset"] += 1
        if falls and not transfer.write and addr not in CLK_REGISTERS:
            bank = self.bench.model.bank_of(addr)[0]
            if any(start <= time <= falls[0].fall and each == bank for time, each in self.bench.sideband_answers):
                self.met["bank answered before the clk reset"] += 1

    def check_latency(self, transfer, window, what):
        """The first access after a clk reset's window waits no longer than one far from any reset. We
        skip the wait when presetn fell after the reset, as an access may then wait for a cut one."""
        if self.normal is None:
            return
        if any(window.fall <= time <= transfer.end for time in self.presetn_falls):
            return
        limit = self.normal + self.clk_ps + self.pclk_ps
        excess = self.excess(transfer)
        assert excess <= limit, \
            (f"{what}: first access after the clk reset's window waited {excess / 1000:.1f} ns besides its "
             f"bank's delay, {limit / 1000:.1f} ns allowed")
        self.met["timed after a clk reset's window"] += 1

    def excess(self, transfer):
        """Wait of transfer less the time its bank took to answer it."""
        wait = transfer.end - transfer.start
        place = self.bench.model.bank_of(transfer.addr)
        if place is None:
            return wait
        requests = [time for time, bank, *_ in self.bench.sideband_requests
                    if bank == place[0] and transfer.start - self.pclk_ps <= time <= transfer.end]
        if not requests:
            return wait
        answers = [time for time, bank in self.bench.sideband_answers if bank == place[0] and time >= requests[0]]
        return wait - (answers[0] - requests[0]) if answers else wait

    async def calibrate(self, accesses=32):
        """Sets the longest wait, less the bank's delay, of accesses with no clk reset near."""
        rng = self.bench.rng
        self.normal = 0
        for index in range(accesses):
            for _ in range(rng.randint(0, 4)):
                await RisingEdge(self.dut.pclk)
            if index % 2:
                addr = rng.choice(list(CLK_REGISTERS))
            else:
                addr = bank_address(rng.randrange(self.bench.banks), rng.randrange(BANK_WORDS))
            write = index % 4 < 2
            data = (self.fresh(addr) if addr in CLK_REGISTERS else rng.getrandbits(32)) if write else 0
            transfer = await self.access(addr, write, data)
            assert transfer.result[0] == 0, f"{self.describe(transfer)}: calibration access failed"
            self.normal = max(self.normal, self.excess(transfer))
        self.dut._log.info("longest wait of an access less its bank's delay: %.1f ns", self.normal / 1000)

    def check_late(self):
        """Raises LateService for the accesses that finish deferred. We let the test go on past them,
        so that every other check still runs on a build where they occur."""
        if self.late:
            raise LateService(f"{len(self.late)} accesses got PSLVERR after the clk reset's window, with presetn "
                              f"pulsed after the reset fell, the first: {self.late[0]}")

    def check_service(self):
        """Every clk reset followed by enough quiet time had an access timed after its window. Logs the
        worst time from the rise of rst_n to the first access answered normally."""
        now = get_sim_time("ps")
        missed = []
        for index, window in enumerate(self.windows):
            following = self.windows[index + 1].fall if index + 1 < len(self.windows) else now
            if window.checked is None and following - window.served > 2 * self.hang:
                missed.append(f"[{window.fall}, {window.rise}, {window.ready}, {window.served}]")
        assert not missed, f"no access after the window of the clk resets {' '.join(missed)} ({self.where()})"

        # Service resumed between the start of the last access with PSLVERR and that of the first OKAY one
        # right behind it. We take the resets whose window the rise of rst_n sets, rather than the end of the
        # init sweep, and where presetn stayed high.
        times = []
        for index, window in enumerate(self.windows):
            following = self.windows[index + 1].fall if index + 1 < len(self.windows) else now
            if window.rise + self.revival < window.ready + self.grace:
                continue
            after = [t for t in self.transfers if t.start >= window.rise and t.start < following]
            served = next((i for i, t in enumerate(after) if not t.cut and t.result[0] == 0), None)
            if not served:
                continue
            failed, first = after[served - 1], after[served]
            if failed.cut or first.start - failed.end > 2 * self.pclk_ps or first.end > following:
                continue
            if any(window.fall <= time <= first.end for time in self.presetn_falls):
                continue
            times.append((failed.start - window.rise, first.start - window.rise))
        self.dut._log.info(
            "service resumed after %d of %d clk resets by at most %.1f ns after the rise of rst_n, where an access "
            "starting %.1f ns after it still got PSLVERR, window %.1f ns with the bench's margins (%s)",
            len(times), len(self.windows), max((first for _, first in times), default=0) / 1000,
            max((failed for failed, _ in times), default=0) / 1000, self.revival / 1000, self.where())

    def span(self, transfer):
        """Times at which a transfer may act on clk."""
        if transfer.cut:
            until = transfer.until if transfer.until is not None else math.inf
        else:
            until = transfer.end
        return transfer.start - self.pclk_ps, until

    def around(self, time):
        """Transfers that may have acted at time, latest first."""
        index = bisect.bisect_right(self.starts, time + self.pclk_ps)
        for transfer in reversed(self.transfers[max(0, index - 24):index]):
            first, last = self.span(transfer)
            if first <= time <= last + self.margin:
                yield transfer

    def verify(self):
        """Side-band requests, cfg changes and OKAY writes up to a few clk cycles ago."""
        until = get_sim_time("ps") - 2 * self.margin
        requests = self.bench.sideband_requests
        while self.checked_requests < len(requests) and requests[self.checked_requests][0] <= until:
            time, bank, word, write, data = requests[self.checked_requests]
            addr = bank_address(bank, word)
            open_transfers = [transfer for transfer in self.around(time) if transfer.addr == addr
                              and int(transfer.write) == write and time <= self.span(transfer)[1]]
            assert open_transfers, \
                (f"side-band {'write' if write else 'read'} to bank {bank} word {word} at {time} ps with no "
                 f"access to {addr:#x} open ({self.where()})")
            if write:
                writes = [transfer for transfer in open_transfers if transfer.data == data]
                assert writes, (f"side-band write of {data:#x} to bank {bank} word {word} at {time} ps, but the "
                                f"writes open carry {[hex(t.data) for t in open_transfers]} ({self.where()})")
                assert any(self.may_act(transfer, time) for transfer in writes), \
                    (f"side-band write to bank {bank} word {word} at {time} ps of {self.describe(writes[-1])}, "
                     f"which got PSLVERR with no clk reset falling after the request")
            self.checked_requests += 1

        for addr, history in self.cfg.items():
            while self.checked_changes[addr] < len(history) and history[self.checked_changes[addr]][0] <= until:
                time, value = history[self.checked_changes[addr]]
                in_reset = any(w.fall <= time <= (w.rise if w.rise is not None else math.inf) + self.margin
                               for w in self.windows)
                writes = [transfer for transfer in self.around(time)
                          if transfer.write and transfer.addr == addr and masked(addr, transfer.data) == value]
                assert (in_reset and value == CLK_REGISTERS[addr]) or writes, \
                    (f"{CFG_PORTS[addr]} became {value:#x} at {time} ps with no write of it open and no clk "
                     f"reset ({self.where()})")
                assert (in_reset and value == CLK_REGISTERS[addr]) or any(self.may_act(transfer, time)
                                                                          for transfer in writes), \
                    (f"{CFG_PORTS[addr]} became {value:#x} at {time} ps from {self.describe(writes[-1])}, which "
                     f"got PSLVERR with no clk reset falling after the change")
                self.checked_changes[addr] += 1

        while self.checked_transfers < len(self.transfers):
            transfer = self.transfers[self.checked_transfers]
            if transfer.cut:
                self.checked_transfers += 1
                continue
            if transfer.end + self.margin > until:
                break
            self.checked_transfers += 1
            if transfer.result[0] or not transfer.write:
                if not transfer.write and transfer.addr not in CLK_REGISTERS and transfer.result[0] == 0:
                    self.check_request(transfer)
                continue
            if transfer.addr in CFG_PORTS:
                first, last = transfer.start, transfer.end + self.margin
                if any(first - self.pclk_ps < w.fall <= last for w in self.windows):
                    continue
                value = masked(transfer.addr, transfer.data)
                history = self.cfg[transfer.addr]
                before = [v for t, v in history if t <= first]
                seen = (before and before[-1] == value) or any(first < t <= last and v == value for t, v in history)
                assert seen, (f"{self.describe(transfer)}: OKAY but {CFG_PORTS[transfer.addr]} did not show "
                              f"{value:#x} by PREADY")
            elif transfer.addr not in CLK_REGISTERS:
                self.check_request(transfer)

    def check_request(self, transfer):
        """An OKAY bank access sent its request to that bank word, a write with its own data."""
        bank, word = self.bench.model.bank_of(transfer.addr)
        first, last = transfer.start - self.pclk_ps, transfer.end
        assert any(first <= time <= last and (each, index, write) == (bank, word, int(transfer.write))
                   and (not write or data == transfer.data)
                   for time, each, index, write, data in self.bench.sideband_requests), \
            f"{self.describe(transfer)}: OKAY without a side-band request to bank {bank} word {word}"

    def may_act(self, transfer, time):
        """transfer may have acted on clk at time: it was cut by presetn, ended OKAY, or a clk reset fell
        at or after time while it was open, which undoes what it did."""
        if transfer.cut or transfer.result[0] == 0:
            return True
        return any(time <= w.fall <= transfer.end for w in self.windows)

    def require(self, least):
        """Fail unless every case in least was met that many times."""
        short = [f"{case} {self.met[case]} times, expected {count}" for case, count in least.items()
                 if self.met[case] < count]
        assert not short, f"too few rounds met: {'; '.join(short)} ({self.where()})"

    def log_met(self):
        self.dut._log.info("met: %s", ", ".join(f"{case} {count}" for case, count in sorted(self.met.items())))

    async def register_lead(self, addr=None):
        """Time from the access phase of a register access to the clk side's answer. A THRESH write shows
        its answer on cfg_thresh. A read of addr is timed by its own latency less the write's time from
        that answer to PREADY."""
        write = await self.access(THRESH, True, self.fresh(THRESH))
        value = masked(THRESH, write.data)
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        shown = [time for time, each in self.cfg[THRESH] if time > write.start and each == value]
        assert write.result[0] == 0 and shown, f"{self.describe(write)}: calibration write not seen"
        lead = shown[0] - write.start
        if addr is None:
            return lead
        read = await self.access(addr)
        assert read.result[0] == 0, f"{self.describe(read)}: calibration read failed"
        return read.end - read.start - (write.end - write.start - lead)

    def bank_answer(self, transfer, delay):
        """When the bank answers transfer's request, with every answer delay clk cycles late."""
        if transfer.start is None:
            return None
        bank = self.bench.model.bank_of(transfer.addr)[0]
        for time, each, *_ in reversed(self.bench.sideband_requests):
            if time < transfer.start:
                return None
            if each == bank:
                return time + (delay - 1) * self.clk_ps
        return None

    async def reset_near(self, transfer, answer, offset, low, init):
        """A clk reset offset clk cycles from answer(), which gives the time of transfer's answer on clk once
        it is known. None if transfer ends before that."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            when = answer()
            if when is not None and get_sim_time("ps") >= when + (offset - 0.5) * self.clk_ps:
                break
            if when is None and transfer.end is not None:
                return None
        return await self.clk_reset(low, init)

    def offsets(self):
        """Fall offsets in clk cycles from the clk side's answer: three before it to about the time its
        acknowledge has crossed to pclk, at most eight."""
        return range(-3, min(8, max(2, math.ceil(3.5 * self.pclk_ps / self.clk_ps) + 1)) + 1)


async def transfer_with_reset(checker, transfer, answer, offset, low, init):
    """transfer and a clk reset near its answer on clk; returns the reset's window, or None."""
    task = cocotb.start_soon(checker.reset_near(transfer, answer, offset, low, init))
    await checker.run(transfer)
    window = await task
    return window


@cocotb.test()
async def test_clk_reset_after_answer(dut):
    """A long clk reset falls cycle by cycle from three clk cycles before the clk side answers a read of a
    non-zero register to after PREADY: the read ends with that value, or with PSLVERR and data 0, within
    one clk and four pclk cycles of the fall."""
    seed = 17
    bench = await start(dut, seed, maintenance=False)
    checker = ClkResetChecker(bench, seed)
    rng = bench.rng
    offsets = checker.offsets()
    rounds = {"register": 0, "bank": 0}
    met = {"register": 0, "bank": 0}
    after = 0
    for kind in ("register", "bank") * 2:
        for offset in offsets:
            low, init = checker.long_reset()
            if kind == "register":
                addr = rng.choice((CTRL, THRESH, RATE_CAP))
                await checker.access(addr, True, checker.fresh(addr))
                lead = await checker.register_lead(addr)
                transfer = Transfer(addr)
                window = await transfer_with_reset(checker, transfer, lambda t=transfer, lead=lead:
                                                   t.start + lead if t.start is not None else None, offset, low, init)
            else:
                delay = rng.randint(5, 12)
                bench.bank_delay = (delay, delay)
                transfer = Transfer(bank_address(rng.randrange(bench.banks), rng.randrange(BANK_WORDS)))
                window = await transfer_with_reset(checker, transfer, lambda t=transfer, d=delay:
                                                   checker.bank_answer(t, d), offset, low, init)
                bench.bank_delay = (2, 12)
                answered = [time for time, bank in bench.sideband_answers
                            if time >= transfer.start and bank == bench.model.bank_of(transfer.addr)[0]]
                if window is not None and answered and answered[0] <= window.fall < transfer.end:
                    after += 1
            rounds[kind] += 1
            if window is not None and transfer.start < window.fall < transfer.end:
                met[kind] += 1
            dut._log.info("%s read, offset %+d, reset %d and %d: %s, fall %s", kind, offset, low, init,
                          transfer.result, None if window is None else window.fall - transfer.start)
            await checker.quiet()
            await checker.access(transfer.addr)
            await checker.access(bank_address(rng.randrange(bench.banks), rng.randrange(BANK_WORDS)))
            checker.verify()
    checker.log_met()
    for kind in rounds:
        dut._log.info("%s reads: %d of %d rounds met the reset", kind, met[kind], rounds[kind])
        assert met[kind] >= rounds[kind] // 2, f"{kind} reads: {met[kind]} of {rounds[kind]} rounds met the reset"
    # Half of the two passes' bank rounds that fall after the answer
    least = sum(1 for offset in offsets if offset >= 1)
    dut._log.info("bank reads: %d rounds with the fall after the bank's answer", after)
    assert after >= least, f"only {after} bank reads met the reset after their answer, expected {least}"


@cocotb.test()
async def test_second_clk_reset_after_short_one(dut):
    """A read waits on clk when a short clk reset with init_done held cuts it, and a long clk reset falls
    one clk cycle after that up to four and a half pclk cycles after, cycle by cycle: the read ends with
    its own value, or with PSLVERR and data 0, within one clk and four pclk cycles of the second fall."""
    seed = 18
    bench = await start(dut, seed, maintenance=False)
    checker = ClkResetChecker(bench, seed)
    rng = bench.rng
    last = max(4, math.ceil(4.5 * checker.pclk_ps / checker.clk_ps))
    rounds = met = 0
    # Every gap for bank reads, and at most about twenty for register reads, which need calibrating
    for kind, step in (("bank", 1), ("register", math.ceil(last / 20))):
        for gap in range(1, last + 1, step):
            low, init = checker.long_reset()
            short = rng.randint(1, 2)
            if kind == "bank":
                # The bank would answer long after the short reset, which drops the request
                delay = 20 + last
                bench.bank_delay = (delay, delay)
                transfer = Transfer(bank_address(rng.randrange(bench.banks), rng.randrange(BANK_WORDS)))
                answer = lambda t=transfer, d=delay: checker.bank_answer(t, d)
                offset = rng.randint(2, 6) - delay
            else:
                addr = rng.choice((CTRL, THRESH, RATE_CAP))
                await checker.access(addr, True, checker.fresh(addr))
                lead = await checker.register_lead(addr)
                transfer = Transfer(addr)
                answer = lambda t=transfer, lead=lead: t.start + lead if t.start is not None else None
                offset = rng.randint(-3, 0)

            async def both(transfer=transfer, answer=answer, offset=offset, short=short, gap=gap, low=low,
                           init=init):
                first = await checker.reset_near(transfer, answer, offset, short, None)
                if first is None:
                    return None, None
                for _ in range(gap - 1):
                    await FallingEdge(dut.clk)
                return first, await checker.clk_reset(low, init)

            task = cocotb.start_soon(both())
            await checker.run(transfer)
            first, second = await task
            bench.bank_delay = (2, 12)
            rounds += 1
            if first is not None and transfer.start < first.fall and second.fall < transfer.end:
                met += 1
            dut._log.info("%s read, short reset %d, second after %d clk cycles: %s, falls %s", kind, short, gap,
                          transfer.result, None if first is None else
                          (first.fall - transfer.start, second.fall - transfer.start, transfer.end - transfer.start))
            await checker.quiet()
            await checker.access(transfer.addr)
            checker.verify()
    checker.log_met()
    dut._log.info("%d of %d rounds in flight at both clk resets", met, rounds)
    assert met >= rounds // 4, f"only {met} of {rounds} reads were in flight at both clk resets"


@cocotb.test()
async def test_one_cycle_clk_reset_in_wait(dut):
    """A one-cycle rst_n pulse, with init_done held or back within three clk cycles, falls cycle by cycle
    around the clk side's answer of a register or bank read or write: the access ends with its own
    answer or with PSLVERR. Every access afterwards gets its own answer, or PSLVERR while it starts within
    the clk reset's window, and an OKAY write takes effect before its PREADY."""
    seed = 19
    bench = await start(dut, seed, maintenance=False)
    checker = ClkResetChecker(bench, seed)
    rng = bench.rng
    offsets = range(-6, checker.offsets()[-1] + 1)
    rounds = met = 0
    for kind in ("register read", "register write", "bank read", "bank write"):
        for offset in offsets:
            init = None if offset % 2 else rng.randint(0, 3)
            if kind.startswith("register"):
                addr = rng.choice((CTRL, THRESH, RATE_CAP))
                await checker.access(addr, True, checker.fresh(addr))
                write = kind.endswith("write")
                lead = await checker.register_lead(None if write else addr)
                transfer = Transfer(addr, write, checker.fresh(addr) if write else 0)
                answer = lambda t=transfer, lead=lead: t.start + lead if t.start is not None else None
            else:
                delay = rng.randint(7, 12)
                bench.bank_delay = (delay, delay)
                transfer = Transfer(bank_address(rng.randrange(bench.banks), rng.randrange(BANK_WORDS)),
                                    kind.endswith("write"), rng.getrandbits(32))
                answer = lambda t=transfer, d=delay: checker.bank_answer(t, d)
            window = await transfer_with_reset(checker, transfer, answer, offset, 1, init)
            bench.bank_delay = (2, 12)
            rounds += 1
            if window is not None and transfer.start < window.fall < transfer.end:
                met += 1
            dut._log.info("%s, offset %+d, init %s: %s, fall %s", kind, offset, init, transfer.result,
                          None if window is None else window.fall - transfer.start)

            # Accesses right behind the pulse, then once its window is over
            await checker.access(THRESH, True, checker.fresh(THRESH))
            await checker.access(THRESH)
            bank = bank_address(rng.randrange(bench.banks), rng.randrange(BANK_WORDS))
            await checker.access(bank)
            await checker.access(bank, True, rng.getrandbits(32))
            await checker.access(RATE_CAP)
            await checker.quiet()
            await checker.access(THRESH)
            await checker.access(bank_address(rng.randrange(bench.banks), rng.randrange(BANK_WORDS)))
            for _ in range(8):
                await FallingEdge(dut.clk)
            checker.verify()
    checker.log_met()
    dut._log.info("%d of %d pulses fell while the access was open", met, rounds)
    assert met >= rounds // 2, f"only {met} of {rounds} pulses fell while the access was open"


@cocotb.test()
async def test_presetn_pulse_in_clk_reset_window(dut):
    """A presetn pulse of one or four pclk cycles falls at up to 32 points of the window after a short clk
    reset with init_done held, one pclk cycle apart or more, and register reads run back to back from its
    end: every read that starts after the window is answered normally."""
    seed = 21
    bench = await start(dut, seed, maintenance=False)
    checker = ClkResetChecker(bench, seed)
    rng = bench.rng
    registers = list(CLK_REGISTERS)
    failed = []
    steps = min(32, checker.revival // checker.pclk_ps)
    for step in range(steps):
        delay = step * checker.revival // steps
        for pulse in (1, 4):
            await FallingEdge(dut.clk)
            window = await checker.clk_reset(rng.randint(1, 3))
            while get_sim_time("ps") < window.rise + delay:
                await FallingEdge(dut.pclk)
            await checker.presetn_pulse(pulse)
            last = 0
            while True:
                transfer = await checker.access(rng.choice(registers))
                if transfer.result[0]:
                    last = transfer.start - window.rise
                if transfer.start > window.served:
                    break
            failed.append(last)
            dut._log.info("presetn pulse of %d falling %.1f ns after rst_n rose: the last read with PSLVERR started "
                          "%.1f ns after the rise", pulse, delay / 1000, last / 1000)
            await checker.quiet()
            await checker.access(bank_address(rng.randrange(bench.banks), rng.randrange(BANK_WORDS)))
            checker.verify()
    checker.log_met()
    dut._log.info("the last read with PSLVERR started at most %.1f ns after rst_n rose, window %.1f ns with the "
                  "bench's margins (%s)", max(failed) / 1000, checker.revival / 1000, checker.where())
    checker.check_late()


async def reset_storm(checker, stop, typical):
    """clk resets at random while the APB traffic runs: rst_n low for 1 to 60 clk cycles, init_done held
    across some short ones, init sweeps of up to 80 or a few hundred clk cycles, and some resets right
    behind the last one."""
    bench = checker.bench
    rng = bench.rng
    short = False
    while not stop():
        choice = rng.random()
        if short and rng.random() < 0.5:
            # Another reset while an access may still wait after a short one
            gap = rng.uniform(0, 3) * checker.pclk_ps
        elif choice < 0.3:
            # A few clk cycles after the next bank answer
            seen = len(bench.sideband_answers)
            while len(bench.sideband_answers) == seen and not stop():
                await FallingEdge(checker.dut.clk)
            gap = rng.randint(0, 5) * checker.clk_ps
        elif choice < 0.45:
            gap = rng.uniform(0, 1.5) * typical
        elif choice < 0.8:
            gap = rng.uniform(1.5, 6) * typical
        else:
            gap = rng.uniform(1.5, 4) * checker.pclk_ps
        for _ in range(max(1, round(gap / checker.clk_ps))):
            await FallingEdge(checker.dut.clk)
        if stop():
            return
        low = rng.randint(1, 3) if rng.random() < 0.4 else rng.randint(4, 60)
        if low <= 4 and rng.random() < 0.5:
            init = None
        elif rng.random() < 0.85:
            init = rng.randint(0, 80)
        else:
            init = rng.randint(100, 400)
        window = await checker.clk_reset(low, init)
        short = window.ready - window.fall < 2 * checker.pclk_ps


@cocotb.test()
async def test_clk_reset_random_traffic(dut):
    """Back-to-back reads and writes of registers and bank registers, some cut by presetn, with presetn
    pulses between them and clk resets at random: every answer against the register model, every wait
    against the clk reset rule, every side-band request and cfg change against the accesses, and the
    first access after each reset's window against the wait of one far from any reset."""
    seed = 20
    bench = await start(dut, seed, maintenance=False)
    checker = ClkResetChecker(bench, seed)
    rng = bench.rng
    clk_ps, pclk_ps = checker.clk_ps, checker.pclk_ps
    if clk_ps > 4 * pclk_ps:
        bench.bank_delay = (2, 4)
    await checker.calibrate()
    typical = 5 * pclk_ps + (5 + sum(bench.bank_delay) // 2) * clk_ps
    accesses = 400
    state = {"stop": False}
    storm = cocotb.start_soon(reset_storm(checker, lambda: state["stop"], typical))
    registers = list(CLK_REGISTERS)

    for index in range(accesses):
        # During a clk reset and its window the traffic mostly waits for the end. Half of those windows are
        # probed from the end of the init sweep with reads back to back until one is answered normally.
        window = checker.windows[-1] if checker.windows else None
        if window is not None and (window.served is None or get_sim_time("ps") < window.served) \
                and rng.random() < 0.7:
            probe = not window.probed and rng.random() < 0.5
            window.probed = True
            while window.ready is None:
                await FallingEdge(dut.clk)
            while probe and checker.windows[-1] is window and get_sim_time("ps") <= window.served:
                transfer = await checker.access(rng.choice(registers))
                if transfer.result[0] == 0:
                    break
            while get_sim_time("ps") < window.served:
                await FallingEdge(dut.clk)
        if rng.random() < 0.3:
            for _ in range(rng.randint(1, 4)):
                await RisingEdge(dut.pclk)
        choice = rng.random()
        if choice < 0.05:
            await checker.presetn_pulse(rng.randint(1, 4))
            continue
        cut = {}
        if choice < 0.13:
            cut = {"cut_after": rng.randint(1, 3), "pulse": rng.randint(1, 4)}
        kind = rng.random()
        if kind < 0.55:
            addr = rng.choice(registers)
        else:
            addr = bank_address(rng.randrange(bench.banks), rng.randrange(BANK_WORDS))
        if rng.random() < 0.45:
            data = checker.fresh(addr) if addr in CLK_REGISTERS else rng.getrandbits(32)
            await checker.access(addr, True, data, **cut)
        else:
            await checker.access(addr, **cut)
        if index % 50 == 49:
            checker.verify()

    state["stop"] = True
    await storm
    await checker.quiet()
    for addr in registers:
        await checker.access(addr)
    for bank in range(bench.banks):
        await checker.access(bank_address(bank, rng.randrange(BANK_WORDS)))
    for _ in range(8):
        await FallingEdge(dut.clk)
    checker.verify()
    checker.check_service()
    checker.log_met()
    least = {case: accesses // 60 for case in (
        "in flight at a long clk reset", "started in a clk reset", "PSLVERR across a clk reset",
        "cut by presetn", "presetn pulse between accesses", "timed after a clk reset's window")}
    # rst_n falls on a clk falling edge, so it can meet an answer crossing back in about two pclk cycles
    # only when that is longer than half a clk cycle. rst_n low for one clk cycle is shorter than two
    # pclk cycles only when clk is that fast, and we count on accesses outliving a short reset only
    # when a pclk cycle is longer than a clk cycle.
    if 4 * pclk_ps > clk_ps:
        least["own answer across a clk reset"] = accesses // 100
        least["bank answered before the clk reset"] = accesses // 100
    if 2 * pclk_ps > clk_ps:
        least["in flight at a short clk reset"] = accesses // 60
    if pclk_ps > clk_ps:
        least["in flight at two clk resets"] = 2
    checker.require(least)
    checker.check_late()
