"""Top-level testbench: cluster ports, memory, registers and the cycle loop."""

import logging
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

import cover_points
from cluster import BEAT_MASK, RSP_UPGRADE, RSP_WB_ACK, RSP_WB_GO, Cluster
from model import (LINE_BYTES, OP_NAMES, WRITEBACK, Geometry, MapAnswer, ModelError, ReferenceModel, RegisterModel)
from model import registers as regs

AXI_CACHE = 0b0011
MEMORY_BYTES = 1 << 44

# Read addresses that memory takes while its read data is held back
HELD_READ_ADDRESSES = 64


def geometry_from_env():
    remap = os.environ.get("ZL2_REMAP_ENTRIES")
    return Geometry(
        num_banks=int(os.environ.get("ZL2_NUM_BANKS", "4")),
        bank_bytes=int(os.environ.get("ZL2_BANK_BYTES", "65536")),
        ring_data_w=int(os.environ.get("ZL2_RING_DATA_W", "512")),
        remap_entries=int(remap) if remap else None,
    )


def pause_pattern(rng, probability, length=4096):
    values = [rng.random() < probability for _ in range(length)]
    while True:
        yield from values


# Memory with injected error responses

class FaultyRead(AxiRamRead):
    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.failing = {}
        self.release = None

    def hold(self):
        # The AR queue is deepened, so every read address is still taken
        # while the data waits, as a memory with a long latency would
        if self.release is None:
            self.release = Event()
            self.ar_channel.queue_occupancy_limit = HELD_READ_ADDRESSES

    def resume(self):
        release, self.release = self.release, None
        self.ar_channel.queue_occupancy_limit = 2
        if release is not None:
            release.set()

    async def _read(self, address, length):
        while self.release is not None:
            await self.release.wait()
        line = address >> 6
        if self.failing.get(line):
            if address & 32:
                self.failing[line] -= 1
            raise OSError(f"injected read error at {address:#x}")
        return await super()._read(address, length)


class FaultyWrite(AxiRamWrite):
    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.failing = {}

    async def _write(self, address, data):
        line = address >> 6
        if self.failing.get(line):
            if address & 32:
                self.failing[line] -= 1
            raise OSError(f"injected write error at {address:#x}")
        await super()._write(address, data)


class FaultyRam(Memory):
    """AxiRam whose next read or write of an armed line answers SLVERR."""

    def __init__(self, bus, clock, reset, size):
        super().__init__(size)
        self.write_if = FaultyWrite(bus.write, clock, reset, False, mem=self.mem)
        self.read_if = FaultyRead(bus.read, clock, reset, False, mem=self.mem)
        self.armed_reads = set()
        self.armed_writes = set()

    def take_read_error(self, line):
        if line in self.armed_reads:
            self.armed_reads.discard(line)
            self.read_if.failing[line] = self.read_if.failing.get(line, 0) + 1
            return True
        return False

    def take_write_error(self, line):
        if line in self.armed_writes:
            self.armed_writes.discard(line)
            self.write_if.failing[line] = self.write_if.failing.get(line, 0) + 1
            return True
        return False

    def hold_reads(self):
        self.read_if.hold()

    def release_reads(self):
        self.read_if.resume()

    def set_backpressure(self, rng, probability):
        channels = (self.write_if.aw_channel, self.write_if.w_channel, self.write_if.b_channel,
                    self.read_if.ar_channel, self.read_if.r_channel)
        for channel in channels:
            if probability > 0:
                channel.set_pause_generator(pause_pattern(rng, probability))
            else:
                channel.clear_pause_generator()


class AxiPortMonitor:
    """Checks one AXI master against the memory-port rules and feeds the model."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        dut = bench.dut
        prefix = f"m_axi{index}_"
        self.signal = {name: getattr(dut, prefix + name) for name in (
            "arvalid", "arready", "araddr", "arid", "arlen", "arsize", "arburst", "arcache", "arprot", "arlock",
            "arqos", "awvalid", "awready", "awaddr", "awid", "awlen", "awsize", "awburst", "awcache", "awprot",
            "awlock", "awqos", "wvalid", "wready", "wdata", "wstrb", "wlast", "bvalid", "bready", "bid",
            "bresp", "rvalid", "rready", "rresp", "rid", "rlast")}
        self.reset()

    def reset(self):
        self.addresses = []
        self.bursts = []
        self.beats = []
        self.writes = {}
        self.reads = 0
        self.write_count = 0

    def value(self, name):
        return int(self.signal[name].value)

    def _check_attributes(self, channel, address, length, size, burst, cache, prot, lock, qos):
        bench = self.bench
        if address & 63:
            bench.fail(f"m_axi{self.index} {channel}addr {address:#x} is not a line address")
        if ((address >> 12) & 1) != self.index:
            bench.fail(f"m_axi{self.index} {channel}addr {address:#x} belongs to the other bridge")
        if (length, size, burst) != (1, 5, 1):
            bench.fail(f"m_axi{self.index} {channel} burst len {length} size {size} type {burst}, "
                       f"expected INCR of two 32-byte beats")
        if (cache, prot, lock, qos) != (AXI_CACHE, 0, 0, 0):
            bench.fail(f"m_axi{self.index} {channel} cache {cache} prot {prot} lock {lock} qos {qos}")

    def in_reset(self):
        for name in ("arvalid", "awvalid", "wvalid"):
            if self.value(name):
                self.bench.fail(f"m_axi{self.index}_{name} high while clk is in reset")

    def sample(self):
        bench = self.bench
        model = bench.model
        memory = bench.memories[self.index]
        if self.value("arvalid") and self.value("arready"):
            address = self.value("araddr")
            self._check_attributes("ar", address, self.value("arlen"), self.value("arsize"),
                                   self.value("arburst"), self.value("arcache"), self.value("arprot"),
                                   self.value("arlock"), self.value("arqos"))
            line = address >> 6
            error = memory.take_read_error(line)
            self.reads += 1
            cover_points.sample_memory("read", self.index)
            if error:
                cover_points.sample_error("axi_read_error")
            model.axi_read(line, error)
        if self.value("awvalid") and self.value("awready"):
            address = self.value("awaddr")
            self._check_attributes("aw", address, self.value("awlen"), self.value("awsize"),
                                   self.value("awburst"), self.value("awcache"), self.value("awprot"),
                                   self.value("awlock"), self.value("awqos"))
            self.addresses.append((address >> 6, self.value("awid")))
            model.axi_write_address(address >> 6)
        if self.value("wvalid") and self.value("wready"):
            if self.value("wstrb") != (1 << 32) - 1:
                bench.fail(f"m_axi{self.index} wstrb {self.value('wstrb'):#x} is not all ones")
            self.beats.append(self.value("wdata"))
            last = self.value("wlast")
            if last != (len(self.beats) == 2):
                bench.fail(f"m_axi{self.index} wlast {last} on beat {len(self.beats)} of a two-beat burst")
            if last:
                self.bursts.append(self.beats)
                self.beats = []
        while self.addresses and self.bursts:
            line, ident = self.addresses.pop(0)
            beats = self.bursts.pop(0)
            data = beats[0].to_bytes(32, "little") + beats[1].to_bytes(32, "little")
            error = memory.take_write_error(line)
            self.writes.setdefault(ident, []).append((line, error))
            self.write_count += 1
            cover_points.sample_memory("write", self.index)
            model.axi_write(line, data)
        if self.value("bvalid") and self.value("bready"):
            ident = self.value("bid")
            pending = self.writes.get(ident)
            if not pending:
                bench.fail(f"m_axi{self.index} write response on id {ident} without a write")
            line, error = pending.pop(0)
            if bool(self.value("bresp")) != error:
                bench.fail(f"m_axi{self.index} bresp {self.value('bresp')} for line {line << 6:#x}")
            model.axi_write_response(line)
            if error:
                cover_points.sample_error("axi_write_error")
                model.forget(line)
                bench.write_errors.append(line)


class Bench:
    def __init__(self, dut, seed, **options):
        self.dut = dut
        self.log = logging.getLogger("cocotb.zl2.bench")
        self.seed = seed
        self.rng = random.Random(seed)
        self.geometry = geometry_from_env()
        self.options = {
            "capacity": 6,
            "rdat_stall": 0.2,
            "rsp_stall": 0.2,
            "snp_stall": 0.2,
            "req_gap": 0.2,
            "wdat_gap": 0.2,
            "snoop_delay": 6,
            "data_delay": 3,
            "axi_stall": 0.2,
            "request_age": 20000,
            "cycle_limit": 200000,
            "hints": 0.02,
        }
        self.options.update(options)
        for index in range(2):
            logging.getLogger(f"cocotb.{dut._name}.m_axi{index}").setLevel(logging.WARNING)
        bus = [AxiBus.from_prefix(dut, f"m_axi{index}") for index in range(2)]
        self.memories = [FaultyRam(bus[index], dut.clk, dut.rst_n, MEMORY_BYTES) for index in range(2)]
        self.model = ReferenceModel(self.geometry, self.memory_read, self.log)
        self.registers = RegisterModel(self.geometry)
        self.clusters = [Cluster(self, index, self.rng, self.options["capacity"])
                         for index in range(self.geometry.num_clusters)]
        self.cores = [core for cluster in self.clusters for core in cluster.cores]
        self.axi = [AxiPortMonitor(self, index) for index in range(2)]
        self.apb = ApbMaster(Apb4Bus.from_prefix(dut, "s_apb"), dut.pclk)
        self.apb.log.setLevel(logging.WARNING)
        self.apb.pslverr_present = False
        self.apb_transfers = []
        self.cycle = 0
        self.ports_ready = None
        self.traffic = None
        self.write_errors = []
        self.pin_log = []
        self.pin_moves = 0
        self.signal = {}
        self.driven = {}
        self.inputs = {
            "s_req_valid": 1, "s_req_core": 1, "s_req_op": 2, "s_req_id": 4, "s_req_addr": 44,
            "m_rsp_ready": 1, "m_rdat_ready": 1, "m_snp_ready": 1,
            "s_srsp_valid": 1, "s_srsp_core": 1, "s_srsp_id": 8,
            "s_wdat_valid": 1, "s_wdat_core": 1, "s_wdat_kind": 1, "s_wdat_id": 8, "s_wdat_beat": 1,
            "s_wdat_last": 1, "s_wdat_data": 256,
            "s_hint_valid": 1, "s_hint_core": 1, "s_hint_page": 32,
        }
        for name in self.inputs:
            self.signal[name] = getattr(dut, name)
        for name in ("s_req_ready", "m_rsp_valid", "m_rsp_core", "m_rsp_id", "m_rsp_op", "m_rsp_err",
                     "m_rdat_valid", "m_rdat_core", "m_rdat_id", "m_rdat_state", "m_rdat_beat", "m_rdat_last",
                     "m_rdat_err", "m_rdat_data", "m_snp_valid", "m_snp_core", "m_snp_op", "m_snp_id",
                     "m_snp_addr", "s_srsp_ready", "s_wdat_ready", "s_hint_ready", "irq"):
            self.signal[name] = getattr(dut, name)

    # Helpers

    def memory_read(self, address, length):
        return self.memories[(address >> 12) & 1].read(address, length)

    def memory_line(self, address):
        return bytes(self.memory_read(address & ~63, LINE_BYTES))

    def fail(self, message):
        self.model.fail(message)

    def sample_request(self, request):
        op = OP_NAMES[request.op]
        cover_points.sample_request(op, request.op == WRITEBACK or not request.miss, request.local)

    # Start-up

    async def start(self, memory_pages=(), clk_ns=10, pclk_ns=13):
        dut = self.dut
        self.clk_ns = clk_ns
        self.pclk_ns = pclk_ns
        cocotb.start_soon(Clock(dut.clk, clk_ns, unit="ns").start())
        cocotb.start_soon(Clock(dut.pclk, pclk_ns, unit="ns").start())
        dut.rst_n.value = 0
        dut.presetn.value = 0
        for name in self.inputs:
            self.signal[name].value = 0
            self.driven[name] = 0
        for page in memory_pages:
            address = page << 12
            self.memories[page & 1].write(address, self.rng.randbytes(4096))
        for memory in self.memories:
            memory.set_backpressure(self.rng, self.options["axi_stall"])
        cocotb.start_soon(self._run())
        cocotb.start_soon(self._apb_monitor())
        await self.clk_cycles(8)
        dut.presetn.value = 1
        dut.rst_n.value = 1
        await self.wait_init()

    async def clk_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def pclk_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.pclk)

    def init_bound(self):
        """Cycles the init sweep may take: one set per cycle of the tag, remap and counter arrays."""
        geometry = self.geometry
        return geometry.sets + geometry.remap_entries // 8 + geometry.page_sets + 64

    async def wait_init(self):
        """Wait until every cluster port has shown ready, the visible sign of the init sweep ending."""
        start = self.cycle
        limit = self.init_bound()
        while self.ports_ready is None:
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                ready = int(self.signal["s_req_ready"].value)
                self.fail(f"cluster ports not ready {limit} cycles after reset (s_req_ready {ready:#x})")
        return self.ports_ready

    # Memory latency

    def hold_read_data(self):
        """Keep back the data of every AXI read from now on, until release_read_data."""
        for memory in self.memories:
            memory.hold_reads()

    def release_read_data(self):
        for memory in self.memories:
            memory.release_reads()

    # Registers

    async def _apb_monitor(self):
        dut = self.dut
        edge = RisingEdge(dut.pclk)
        while True:
            await edge
            if int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) and int(dut.s_apb_pready.value):
                self.apb_transfers.append((int(dut.s_apb_paddr.value), int(dut.s_apb_pwrite.value),
                                           int(dut.s_apb_pslverr.value), int(dut.s_apb_prdata.value)))

    async def _apb_access(self, offset, write, value, error):
        count = len(self.apb_transfers)
        if write:
            await self.apb.write(offset, value)
        else:
            await self.apb.read(offset)
        while len(self.apb_transfers) == count:
            await RisingEdge(self.dut.pclk)
        address, written, slverr, data = self.apb_transfers[count]
        if (address, written) != (offset, int(write)):
            self.fail(f"APB monitor saw {address:#x} write {written}, expected {offset:#x} write {int(write)}")
        if bool(slverr) != error:
            kind = "write" if write else "read"
            self.fail(f"APB {kind} of {offset:#05x}: PSLVERR {slverr}, expected {int(error)}")
        return data

    async def reg_read(self, offset, error=False):
        return await self._apb_access(offset, False, 0, error)

    async def reg_write(self, offset, value, error=False):
        await self._apb_access(offset, True, value, error)
        if not error:
            self.registers.write(offset, value)

    async def reg_check(self, offset):
        value = await self.reg_read(offset)
        expected = self.registers.expected(offset)
        if expected is not None:
            want, mask = expected
            if value & mask != want & mask:
                self.fail(f"register {offset:#05x}: expected {want:#010x} (mask {mask:#010x}) seen {value:#010x}")
        return value

    # Pins and page queries

    async def pin_start(self, page, bank, unpin=False):
        """Write PIN_PAGE and PIN_CMD; PSLVERR is expected only while an earlier pin is busy."""
        await self.reg_write(regs.PIN_PAGE, page)
        await self.reg_write(regs.PIN_CMD, (bank & 0xF) | (regs.PIN_CMD_UNPIN if unpin else 0))
        return self.cycle

    async def pin_wait(self, limit=20000):
        """Poll PIN_STATUS until BUSY falls, and give the final status."""
        start = self.cycle
        while True:
            status = await self.reg_read(regs.PIN_STATUS)
            if not status & regs.PIN_BUSY:
                break
            if self.cycle - start > limit:
                self.fail(f"PIN_STATUS still BUSY {limit} cycles after polling began ({status:#x})")
        done = bool(status & regs.PIN_DONE)
        failed = bool(status & regs.PIN_FAILED)
        if done == failed:
            self.fail(f"PIN_STATUS {status:#x} after BUSY fell: expected exactly one of DONE and FAILED")
        return status

    async def pin(self, page, bank, unpin=False, limit=20000):
        """Run one pin or unpin command and give (status, cycle written, cycle BUSY seen low)."""
        written = await self.pin_start(page, bank, unpin)
        status = await self.pin_wait(limit)
        return status, written, self.cycle

    async def map_query(self, page, limit=2000):
        await self.reg_write(regs.MAP_QUERY, page)
        start = self.cycle
        while True:
            result = await self.reg_read(regs.MAP_RESULT)
            if result & regs.MAP_DONE:
                break
            if self.cycle - start > limit:
                self.fail(f"MAP_RESULT.DONE not set {limit} cycles after a query of page {page:#x}")
        low = await self.reg_read(regs.MAP_FRAME)
        frame = ((result >> regs.MAP_PHANTOM_SHIFT) & 1) << 32 | low
        return MapAnswer(frame, bool(result & regs.MAP_MOVED), bool(result & regs.MAP_PINNED),
                         bool(result & regs.MAP_PARITY))

    async def migration_idle(self, reads=2, limit=20000):
        """Wait until STATUS shows no migration running in several reads in a row."""
        start = self.cycle
        quiet = 0
        while quiet < reads:
            status = await self.reg_read(regs.STATUS)
            quiet = 0 if status & regs.STATUS_MIGRATING else quiet + 1
            if self.cycle - start > limit:
                self.fail(f"STATUS shows a migration running for {limit} cycles")
            await self.clk_cycles(16)

    async def sync_maps(self, pages=()):
        """Query every page the model has seen move, plus the given ones, and rebuild its maps."""
        await self.migration_idle()
        model_pages = self.model.pages
        wanted = set(pages) | set(model_pages.moved_pages()) | set(model_pages.pins)
        answers = {}
        while wanted:
            for page in sorted(wanted):
                answers[page] = await self.map_query(page)
            wanted = set(model_pages.sync(answers)) - set(answers)
        return answers

    async def pin_checked(self, page, bank, unpin=False, expect=None, limit=20000):
        """Run a pin or unpin, check the outcome against the model, and return the status.

        expect is "done", "failed" or None (either). A pin that ends with DONE
        must leave the page pinned in a frame of the bank, a failed one must
        leave it where it was, and an unpin must leave it in place.
        """
        model_pages = self.model.pages
        before = model_pages.frame_of(page)
        if unpin:
            bank = model_pages.bank_of_frame(before)
        irq_before = await self.reg_read(regs.IRQ_STATUS)
        status, written, ended = await self.pin(page, bank, unpin, limit)
        self.pin_log.append({"page": page, "bank": bank, "unpin": unpin, "status": status,
                             "written": written, "ended": ended})
        done = bool(status & regs.PIN_DONE)
        if expect == "done" and not done:
            cause = (status >> regs.PIN_CAUSE_SHIFT) & 0xF
            self.fail(f"{'unpin' if unpin else 'pin'} of page {page:#x} to bank {bank} failed with cause "
                      f"{cause} ({regs.PIN_CAUSE_NAMES.get(cause, 'undefined')}), expected DONE")
        if expect == "failed" and done:
            self.fail(f"pin of page {page:#x} to bank {bank} ended with DONE, expected FAILED")
        answer = await self.map_query(page)
        if unpin:
            if done:
                model_pages.unpinned(page, answer)
        elif done:
            model_pages.pin_done(page, bank, answer)
            if answer.frame != before:
                self.pin_moves += 1
                self.pin_log[-1]["moved"] = True
        else:
            cause = (status >> regs.PIN_CAUSE_SHIFT) & 0xF
            if cause not in regs.PIN_CAUSE_NAMES:
                self.fail(f"pin of page {page:#x} failed with undefined cause {cause}")
            model_pages.pin_failed(page, answer)
            irq = await self.reg_read(regs.IRQ_STATUS)
            if not irq >> regs.IRQ_PIN_FAILED & 1:
                self.fail(f"pin of page {page:#x} failed (cause {cause}) but IRQ_STATUS {irq:#x} lacks bit 6")
            if not irq_before >> regs.IRQ_PIN_FAILED & 1:
                await self.reg_write(regs.IRQ_STATUS, 1 << regs.IRQ_PIN_FAILED)
        return status

    # Resets

    async def clk_reset(self, cycles=10):
        self.dut.rst_n.value = 0
        await self.clk_cycles(cycles)
        self.dut.rst_n.value = 1

    def _enter_reset(self):
        self.ports_ready = None
        self.model.reset()
        self.registers.reset_clk()
        for cluster in self.clusters:
            for core in cluster.cores:
                for request, access in core.requests.values():
                    access.aborted = True
                    access.done.set()
            cluster.reset()
        for monitor in self.axi:
            monitor.reset()
        for memory in self.memories:
            memory.armed_reads.clear()
            memory.armed_writes.clear()
            memory.read_if.failing.clear()
            memory.write_if.failing.clear()

    # Cycle loop

    async def _run(self):
        edge = RisingEdge(self.dut.clk)
        previous_reset = False
        while True:
            await edge
            self.cycle += 1
            self.model.cycle = self.cycle
            if not int(self.dut.rst_n.value):
                if not previous_reset:
                    self._enter_reset()
                else:
                    self._check_reset_outputs()
                previous_reset = True
                self._drive()
                continue
            previous_reset = False
            self._sample()
            for monitor in self.axi:
                monitor.sample()
            self._watchdog()
            if self.traffic is not None:
                self.traffic()
            self._drive()

    def _check_reset_outputs(self):
        for name in ("s_req_ready", "s_srsp_ready", "s_wdat_ready", "s_hint_ready"):
            if int(self.signal[name].value):
                self.fail(f"{name} {int(self.signal[name].value):#x} while clk is in reset")
        for monitor in self.axi:
            monitor.in_reset()

    def _watchdog(self):
        if self.cycle > self.options["cycle_limit"]:
            self.fail(f"cycle watchdog: {self.options['cycle_limit']} cycles passed")
        if self.cycle % 256 == 0:
            limit = self.options["request_age"]
            old = [r for r in self.model.outstanding() if self.cycle - r.issued > limit]
            if old:
                listing = ", ".join(f"core {r.core} tag {r.ident} {OP_NAMES[r.op]} {r.line << 6:#x} "
                                    f"issued {r.issued} taken {r.accepted}" for r in old[:8])
                self.fail(f"request watchdog: {len(old)} requests older than {limit} cycles: {listing}")

    def _bits(self, name):
        return int(self.signal[name].value)

    def _field(self, value, cluster, width):
        return (value >> (cluster * width)) & ((1 << width) - 1)

    def _sample(self):
        clusters = self.clusters
        req_ready = self._bits("s_req_ready")
        srsp_ready = self._bits("s_srsp_ready")
        wdat_ready = self._bits("s_wdat_ready")
        hint_ready = self._bits("s_hint_ready")
        if self.ports_ready is None and req_ready == (1 << len(clusters)) - 1:
            self.ports_ready = self.cycle
        rsp_valid = self._bits("m_rsp_valid")
        rdat_valid = self._bits("m_rdat_valid")
        snp_valid = self._bits("m_snp_valid")

        # snoops first: a snoop and a grant first shown in one cycle are taken as snoop then grant
        if snp_valid:
            cores = self._bits("m_snp_core")
            ops = self._bits("m_snp_op")
            idents = self._bits("m_snp_id")
            addresses = self._bits("m_snp_addr")
        for cluster in clusters:
            c = cluster.index
            if not (snp_valid >> c) & 1:
                if cluster.snp_seen is not None:
                    self.fail(f"cluster {c} m_snp_valid dropped before the snoop was taken")
                continue
            payload = (self._field(cores, c, 1), self._field(ops, c, 1), self._field(idents, c, 8),
                       self._field(addresses, c, 44))
            if cluster.snp_seen is None:
                core, op, ident, address = payload
                if address & 63:
                    self.fail(f"cluster {c} snoop address {address:#x} has offset bits set")
                cluster.snoop_answer = cluster.cores[core].snoop(op, address >> 6)
            elif cluster.snp_seen != payload:
                self.fail(f"cluster {c} snoop payload changed while valid: {cluster.snp_seen} to {payload}")
            cluster.snp_seen = payload
            if cluster.snp_ready:
                core, op, ident, address = payload
                ready = self.cycle + self.rng.randint(0, self.options["snoop_delay"])
                if cluster.snoop_answer is None:
                    cluster.acks.append({"core": core, "id": ident, "ready": ready})
                else:
                    cluster.queue_data(core, 1, ident, cluster.snoop_answer, None, ready)
                cluster.snp_seen = None

        if rsp_valid:
            cores = self._bits("m_rsp_core")
            idents = self._bits("m_rsp_id")
            ops = self._bits("m_rsp_op")
            errs = self._bits("m_rsp_err")
        for cluster in clusters:
            c = cluster.index
            if not (rsp_valid >> c) & 1:
                if cluster.rsp_seen is not None:
                    self.fail(f"cluster {c} m_rsp_valid dropped before the response was taken")
                continue
            payload = (self._field(cores, c, 1), self._field(idents, c, 4), self._field(ops, c, 2),
                       self._field(errs, c, 1))
            core_index, ident, op, err = payload
            core = cluster.cores[core_index]
            if cluster.rsp_seen is None:
                if err:
                    cover_points.sample_error("rsp_err")
                if op == RSP_UPGRADE:
                    self.model.upgrade_begin(core.core, ident, err)
                elif op not in (RSP_WB_GO, RSP_WB_ACK):
                    self.fail(f"cluster {c} m_rsp_op {op} is not defined")
            elif cluster.rsp_seen != payload:
                self.fail(f"cluster {c} response payload changed while valid: {cluster.rsp_seen} to {payload}")
            cluster.rsp_seen = payload
            if cluster.rsp_ready:
                cluster.rsp_seen = None
                if op == RSP_UPGRADE:
                    self.model.upgrade_end(core.core, ident)
                    core.upgrade_granted(ident, err)
                elif op == RSP_WB_GO:
                    self.model.writeback_go(core.core, ident)
                    core.writeback_go(ident)
                else:
                    self.model.writeback_ack(core.core, ident)
                    core.writeback_ack(ident)

        if rdat_valid:
            cores = self._bits("m_rdat_core")
            idents = self._bits("m_rdat_id")
            states = self._bits("m_rdat_state")
            beats = self._bits("m_rdat_beat")
            lasts = self._bits("m_rdat_last")
            errs = self._bits("m_rdat_err")
            datas = self._bits("m_rdat_data")
        for cluster in clusters:
            c = cluster.index
            if not (rdat_valid >> c) & 1:
                if cluster.rdat_seen is not None:
                    self.fail(f"cluster {c} m_rdat_valid dropped before the beat was taken")
                continue
            payload = (self._field(cores, c, 1), self._field(idents, c, 4), self._field(states, c, 2),
                       self._field(beats, c, 1), self._field(lasts, c, 1), self._field(errs, c, 1),
                       (datas >> (c * 256)) & BEAT_MASK)
            core_index, ident, state, beat, last, err, data = payload
            core = cluster.cores[core_index]
            key = (core_index, ident)
            if cluster.rdat_seen is None:
                entry = cluster.assembly.get(key)
                if entry is None:
                    self.model.grant_begin(core.core, ident, state, err)
                    entry = cluster.assembly[key] = {"beats": {}, "state": state, "err": 0}
                if beat in entry["beats"]:
                    self.fail(f"cluster {c} core {core.core} tag {ident} beat {beat} sent twice")
                if state != entry["state"]:
                    self.fail(f"cluster {c} core {core.core} tag {ident} state changes between beats")
                if last != (len(entry["beats"]) == 1):
                    self.fail(f"cluster {c} core {core.core} tag {ident} m_rdat_last {last} on beat "
                              f"{len(entry['beats']) + 1} of two")
            elif cluster.rdat_seen != payload:
                self.fail(f"cluster {c} read data payload changed while valid")
            cluster.rdat_seen = payload
            if cluster.rdat_ready:
                cluster.rdat_seen = None
                entry = cluster.assembly[key]
                entry["beats"][beat] = data
                entry["err"] |= err
                if err:
                    cover_points.sample_error("rdat_err")
                if last:
                    del cluster.assembly[key]
                    line = entry["beats"].get(0, 0).to_bytes(32, "little") + \
                        entry["beats"].get(1, 0).to_bytes(32, "little")
                    self.model.grant_end(core.core, ident, line, entry["err"])
                    core.read_data(ident, state, line, entry["err"])

        for cluster in clusters:
            c = cluster.index
            if cluster.req is not None and (req_ready >> c) & 1:
                core_index, ident, _, _ = cluster.req
                self.model.accepted(cluster.cores[core_index].core, ident)
                cluster.req = None
            if cluster.srsp is not None and (srsp_ready >> c) & 1:
                cluster.srsp = None
            if cluster.hint is not None and (hint_ready >> c) & 1:
                cluster.hint = None
            if cluster.wdat is not None and (wdat_ready >> c) & 1:
                if cluster.wdat_beat == 1:
                    entry = cluster.wdat
                    cluster.wdat = None
                    cluster.wdat_beat = 0
                    if entry["kind"] == 0:
                        cluster.cores[entry["core"]].writeback_data_sent(entry["id"])
                else:
                    cluster.wdat_beat = 1

    def _choose(self, queue):
        if queue and queue[0]["ready"] <= self.cycle:
            return queue.popleft()
        return None

    def _drive(self):
        rng = self.rng
        options = self.options
        values = {name: 0 for name in self.inputs}
        for cluster in self.clusters:
            c = cluster.index
            if cluster.req is None and cluster.requests and rng.random() >= options["req_gap"]:
                cluster.req = cluster.requests.popleft()
            if cluster.srsp is None:
                cluster.srsp = self._choose(cluster.acks)
            if cluster.wdat is None and rng.random() >= options["wdat_gap"]:
                cluster.wdat = self._choose(cluster.snoop_data) or self._choose(cluster.writeback_data)
                cluster.wdat_beat = 0
            if cluster.hint is None and rng.random() < options["hints"]:
                cluster.hint = (rng.randrange(2), rng.getrandbits(20))
            cluster.rsp_ready = int(rng.random() >= options["rsp_stall"])
            cluster.rdat_ready = int(rng.random() >= options["rdat_stall"])
            cluster.snp_ready = int(rng.random() >= options["snp_stall"])

            if cluster.req is not None:
                core_index, ident, op, address = cluster.req
                values["s_req_valid"] |= 1 << c
                values["s_req_core"] |= core_index << c
                values["s_req_op"] |= op << (2 * c)
                values["s_req_id"] |= ident << (4 * c)
                values["s_req_addr"] |= address << (44 * c)
            values["m_rsp_ready"] |= cluster.rsp_ready << c
            values["m_rdat_ready"] |= cluster.rdat_ready << c
            values["m_snp_ready"] |= cluster.snp_ready << c
            if cluster.srsp is not None:
                values["s_srsp_valid"] |= 1 << c
                values["s_srsp_core"] |= cluster.srsp["core"] << c
                values["s_srsp_id"] |= cluster.srsp["id"] << (8 * c)
            if cluster.wdat is not None:
                entry = cluster.wdat
                beat = cluster.wdat_beat
                data = int.from_bytes(entry["data"][32 * beat:32 * beat + 32], "little")
                values["s_wdat_valid"] |= 1 << c
                values["s_wdat_core"] |= entry["core"] << c
                values["s_wdat_kind"] |= entry["kind"] << c
                values["s_wdat_id"] |= entry["id"] << (8 * c)
                values["s_wdat_beat"] |= beat << c
                values["s_wdat_last"] |= beat << c
                values["s_wdat_data"] |= data << (256 * c)
            if cluster.hint is not None:
                values["s_hint_valid"] |= 1 << c
                values["s_hint_core"] |= cluster.hint[0] << c
                values["s_hint_page"] |= cluster.hint[1] << (32 * c)
        self._write_inputs(values)

    def _write_inputs(self, values):
        for name, value in values.items():
            if self.driven.get(name) != value:
                self.signal[name].value = value
                self.driven[name] = value

    # Traffic

    def random_traffic(self, addresses, cores=None, rate=0.3, stores=0.4, evictions=0.05, max_outstanding=8):
        """Install a per-cycle generator of loads, stores and evictions over the given line addresses."""
        cores = list(cores if cores is not None else range(len(self.cores)))
        rng = self.rng
        self.issued = 0

        def step():
            for index in cores:
                if rng.random() >= rate:
                    continue
                core = self.cores[index]
                if core.outstanding() >= max_outstanding:
                    continue
                choice = rng.random()
                if choice < evictions:
                    held = core.held_lines()
                    if held:
                        core.evict(rng.choice(held) << 6)
                        self.issued += 1
                    continue
                address = rng.choice(addresses)
                if not core.can_start(address >> 6):
                    continue
                if choice < evictions + stores:
                    core.store(address)
                else:
                    core.load(address)
                self.issued += 1

        self.traffic = step

    def stop_traffic(self):
        self.traffic = None

    async def drain(self, limit=20000):
        start = self.cycle
        while not all(cluster.idle() for cluster in self.clusters):
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                self.model.check_idle()
                self.fail(f"testbench queues not empty {limit} cycles after traffic stopped")
        self.model.check_idle()

    async def access(self, core_index, kind, address, data=None, limit=20000):
        """Run one operation on a core when its line is free, and wait for it."""
        core = self.cores[core_index]
        start = self.cycle
        while not core.can_start(address >> 6) and kind != "evict":
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                self.fail(f"core {core_index} could not start {kind} of {address:#x}")
        if kind == "load":
            access = core.load(address)
        elif kind == "store":
            access = core.store(address, data)
        else:
            access = core.evict(address)
        await self.wait_access(access, limit)
        return access

    async def wait_access(self, access, limit=20000):
        start = self.cycle
        while not access.done.is_set():
            await RisingEdge(self.dut.clk)
            if self.cycle - start > limit:
                self.model.check_idle()
                self.fail(f"{access.kind} of {access.address:#x} not complete after {limit} cycles")
        return access

    async def read_back(self, addresses, core_index=0):
        """Read every line through one core after traffic and compare with the model."""
        core = self.cores[core_index]
        for address in addresses:
            access = await self.access(core_index, "load", address)
            if access.data != self.model.value(address >> 6):
                self.fail(f"read-back of {address:#x}: expected {self.model.value(address >> 6).hex()} "
                          f"seen {access.data.hex()}")
            if core.state(address >> 6) in ("S", "E"):
                core.evict(address)

    def finish(self, name):
        out = Path(os.environ.get("ZL2_OUT", "."))
        cover_points.export(out / f"coverage_{name}.yml")
        if self.model.errors:
            raise ModelError(self.model.errors[0])


# Bank probes

# Every internal signal that a bench observes, by the name the benches use,
# as a path below g_bank[n].u_bank. zl2_top_bench.vlt must make each of them
# public, so a rename in the RTL is fixed here and there.
PROBES = {
    # Stage A picks of lane D, by source, and of lane E
    "pick_repair": "u_tagdir.u_pipe.u_sched.ecc_take",
    "pick_tracker": "u_tagdir.u_pipe.u_sched.trk_op_take",
    "pick_fill": "u_tagdir.u_pipe.u_sched.fill_op_take",
    "pick_replay": "u_tagdir.u_pipe.u_sched.eng_take",
    "pick_slot": "u_tagdir.u_pipe.u_sched.slot_take",
    "slot_flit": "u_tagdir.u_pipe.u_sched.slot_flit",
    "tag_read": "u_tagdir.u_pipe.u_sched.tag_rd_valid",
    "pick_engine": "u_tagdir.u_pipe.u_sched.le_take",

    # Lane E offer and the rules that can refuse it
    "engine_offer": "u_tagdir.u_pipe.u_sched.le_valid",
    "engine_room": "u_tagdir.u_pipe.u_sched.le_room",
    "engine_wbuf_room": "u_tagdir.u_pipe.u_sched.le_wbuf_room",
    "demand_held_by_engine": "u_tagdir.u_pipe.u_sched.demand_held_by_e",
    "engine_queue_valid": "u_tagdir.u_pipe.u_engine.queue_valid_reg",
    "engine_ev_quota_full": "u_tagdir.u_pipe.u_engine.u_lane.ev_quota_full",

    # Line mover commands, locks, stream and answers
    "xf_cmd_valid": "u_mig_xfer.xf_cmd_valid",
    "xf_cmd_ready": "u_mig_xfer.xf_cmd_ready",
    "xf_cmd_op": "u_mig_xfer.xf_cmd_op",
    "xf_done_valid": "u_mig_xfer.xf_done_valid",
    "lock_valid": "u_mig_xfer.lock_valid",
    "drained": "u_mig_xfer.xf_drained",
    "drain_tracker": "u_tagdir.trk_frame_busy",
    "drain_evict": "u_tagdir.ev_frame_busy",

    # Eviction buffer entries and allocations
    "evict_busy": "u_tagdir.u_evict.busy",
    "evict_alloc": "u_tagdir.u_evict.alloc_valid",
    "evict_alloc_maint": "u_tagdir.u_evict.alloc_maint",
    "mover_rx_valid": "u_mig_xfer.s_mig_valid",
    "mover_rx_flit": "u_mig_xfer.s_mig_flit",
    "mover_tx_valid": "u_mig_xfer.m_mig_valid",
    "mover_tx_ready": "u_mig_xfer.m_mig_ready",
    "mover_tx_flit": "u_mig_xfer.m_mig_flit",
    "eop_rsp_valid": "u_mig_xfer.eop_rsp_valid",
    "eop_rsp_retry": "u_mig_xfer.eop_rsp_retry",
    "eop_rsp_kind": "u_mig_xfer.eop_rsp_kind",
    "park_valid": "u_mig_xfer.park_valid",
    "park_ready": "u_mig_xfer.park_ready",
    "mover_credits": "u_mig_xfer.credits_reg",
    "mover_inflight": "u_mig_xfer.inflight_reg",
    "window_head_valid": "u_mig_xfer.head_valid",
    "mover_seq_running": "u_mig_xfer.seq_running",
    "mover_retry_valid": "u_mig_xfer.retry_valid",

    # Swap engine messages
    "engine_rx_valid": "u_mig.s_ring_valid",
    "engine_rx_flit": "u_mig.s_ring_flit",
    "engine_tx_valid": "u_mig.m_ring_valid",
    "engine_tx_ready": "u_mig.m_ring_ready",
    "engine_tx_flit": "u_mig.m_ring_flit",
    "table_rsp_valid": "u_mig.tbl_rsp_valid",

    # MSHR
    "mshr_entry_free": "u_mshr.entry_free",
    "mshr_miss_valid": "u_mshr.s_miss_valid",
    "mshr_miss_ready": "u_mshr.s_miss_ready",
}


def bank_probe(bench, bank, name):
    """Handle of one probed signal of a bank; a signal that the model lacks fails the test."""
    handle = bench.dut.g_bank[bank].u_bank
    try:
        for part in PROBES[name].split("."):
            handle = getattr(handle, part)
    except AttributeError:
        bench.fail(f"probe {name} ({PROBES[name]}) is not in bank {bank} of this model, "
                   f"which must be built with zl2_top_bench.vlt")
    return handle


def bank_probes(bench, bank, names):
    return {name: bank_probe(bench, bank, name) for name in names}
