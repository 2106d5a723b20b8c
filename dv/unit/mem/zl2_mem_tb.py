"""cocotb testbench for zl2_mem: bank models on the ring ports, an AXI RAM on the memory port."""

import logging
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory

# Flit layout, from the ring message list (Flits)
PA_W = 44
LINE_ADDR_W = 38
CPN_W = 33
TXN_W = 8
CORE_W = 4
OP_W = 5
EP_W = 6
PORT_W = 2

CF_AUX = 0
CF_CPN = CF_AUX + 16
CF_ADDR = CF_CPN + CPN_W
CF_TXN = CF_ADDR + LINE_ADDR_W
CF_CORE = CF_TXN + TXN_W
CF_OP = CF_CORE + CORE_W
CF_SRC = CF_OP + OP_W
CF_DST = CF_SRC + EP_W
CF_LANE = CF_DST + EP_W
CF_W = CF_LANE + 2

DH_AUX = 0
DH_BEAT = DH_AUX + 64
DH_CPN = DH_BEAT + 1
DH_ADDR = DH_CPN + CPN_W
DH_TXN = DH_ADDR + LINE_ADDR_W
DH_CORE = DH_TXN + TXN_W
DH_OP = DH_CORE + CORE_W
DH_SRC = DH_OP + OP_W
DH_DST = DH_SRC + EP_W
DH_LANE = DH_DST + EP_W
DH_W = DH_LANE + 1

LANE_RSP = 2
LANE_REQ = 0
LANE_DAT = 0
OP_MEM_RD = 7
OP_WR_ACK = 20
OP_CREDIT = 21
OP_MEM_DATA = 26
OP_MEM_WR = 28
CREDIT_MEM_RD = 4

CREDITS_READ = 4
MSHR_ENTRIES = 16
CAUSE_READ = 3
CAUSE_WRITE = 4

LINE_BITS = 512
HALF_MASK = (1 << 256) - 1
RAM_SIZE = 1 << 20
WATCHDOG_CYCLES = 4000


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(lsb, width, value):
    return (value & ((1 << width) - 1)) << lsb


class Geometry:
    def __init__(self, banks, ring_width, bridge):
        self.banks = banks
        self.clusters = banks // 2
        self.ring_width = ring_width
        self.beats = LINE_BITS // ring_width
        self.bridge = bridge
        self.df_w = DH_W + ring_width
        self.half_stop = self.clusters // 2 + 1

    def cluster_stop(self, cluster):
        return cluster + 1 if cluster < self.clusters // 2 else cluster + 2

    def bank_ep(self, bank):
        return (self.cluster_stop(bank // 2) << PORT_W) | (1 + bank % 2)

    def bridge_ep(self):
        return (self.half_stop if self.bridge else 0) << PORT_W


class HeldResponses:
    """B channel front that holds every response for a while and releases them in any order.

    delay_of(bid) gives the cycles a response is held; of the responses due in a
    cycle a random one goes first, so B can overtake B on another ID.
    """

    def __init__(self, source, clock, rng):
        self.source = source
        self.clock = clock
        self.rng = rng
        self.delay_of = lambda bid: 0
        self.held = []
        self.epoch = 0
        self.sequence = 0
        self.overtaken = 0
        cocotb.start_soon(self._release())

    def __getattr__(self, name):
        return getattr(self.source, name)

    async def send(self, response):
        self.sequence += 1
        self.held.append([self.delay_of(int(response.bid)), self.sequence, response, self.epoch])

    def clear(self):
        self.epoch += 1
        self.held = []
        self.source.clear()

    def cleared(self, entry):
        return entry[3] != self.epoch

    async def _release(self):
        while True:
            await RisingEdge(self.clock)
            for entry in self.held:
                entry[0] -= 1
            due = [entry for entry in self.held if entry[0] <= 0]
            if not due:
                continue
            entry = self.rng.choice(due)
            if entry[1] != min(other[1] for other in self.held):
                self.overtaken += 1
            self.held.remove(entry)
            # A response must not slip out after a reset has cleared the channel
            while self.source.full():
                await RisingEdge(self.clock)
            if not self.cleared(entry):
                self.source.send_nowait(entry[2])


class FaultyWrite(AxiRamWrite):
    """AXI RAM write side that fails every write to a line in bad_lines and holds B responses."""

    def __init__(self, *args, bad_lines=None, rng=None, **kwargs):
        self.bad_lines = bad_lines
        super().__init__(*args, **kwargs)
        self.b_channel = HeldResponses(self.b_channel, self.clock, rng)

    async def _write(self, address, data):
        if (address >> 6) in self.bad_lines:
            raise ValueError("injected write error")
        await super()._write(address, data)


class FaultyRead(AxiRamRead):
    """AXI RAM read side that fails every read of a line in bad_lines.

    latency adds clock cycles before the first beat of every burst; the RAM
    serves bursts in order, so later ARs queue up behind a slow one.
    """

    def __init__(self, *args, bad_lines=None, **kwargs):
        self.bad_lines = bad_lines
        self.latency = 0
        super().__init__(*args, **kwargs)

    async def _read(self, address, length):
        if address % 64 == 0:
            for _ in range(self.latency):
                await RisingEdge(self.clock)
        if (address >> 6) in self.bad_lines:
            raise ValueError("injected read error")
        return await super()._read(address, length)


class FaultyRam(Memory):
    def __init__(self, bus, clock, reset, bad_lines, rng):
        super().__init__(RAM_SIZE)
        self.write_if = FaultyWrite(bus.write, clock, reset, reset_active_level=False,
                                    mem=self.mem, size=RAM_SIZE, bad_lines=bad_lines, rng=rng)
        self.read_if = FaultyRead(bus.read, clock, reset, reset_active_level=False,
                                  mem=self.mem, size=RAM_SIZE, bad_lines=bad_lines)


def pause_pattern(rng, busy):
    while True:
        yield rng.random() < busy


class Read:
    def __init__(self, bank, txn, line, core, sent):
        self.bank = bank
        self.txn = txn
        self.line = line
        self.core = core
        self.sent = sent
        self.expected = None
        self.need_write = 0
        self.beats = {}
        self.error = 0
        self.unblocks = None
        self.issued = None
        self.done = None


class Write:
    def __init__(self, bank, txn, line, core, data, answered):
        self.bank = bank
        self.txn = txn
        self.line = line
        self.core = core
        self.data = data
        self.answered = answered
        self.delivered = False
        self.b_cycle = None
        self.b_error = None


class Bench:
    """Bank models, a reference model of memory contents and the checks."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.geo = Geometry(int(dut.NUM_BANKS.value), int(dut.RING_DATA_W.value),
                            int(dut.BRIDGE_ID.value))
        geo = self.geo
        self.lines = []
        for index in range(24):
            high = self.rng.randrange(1 << (PA_W - 20))
            page = (index * 2 + geo.bridge) << 12
            self.lines.append(((high << 20) | page | (self.rng.randrange(64) << 6)) >> 6)
        self.bad_lines = set(self.lines[-3:])
        self.values = {line: {0} for line in self.lines}
        self.generation = {line: 0 for line in self.lines}
        self.cycle = 0
        self.errors_seen = []
        self.axi_errors = []
        self.both_error_cycles = 0
        self.b_error_run = 0
        self.longest_b_error_run = 0
        self.bad_reads = 0
        self.bad_writes = 0
        self.reads_done = 0
        self.most_in_flight = 0
        self.ack_latency = []
        self.writes_done = 0
        self.passed_reads = 0
        self.read_busy = 0.3
        self.write_busy = 0.3
        self.ring_busy = 0.3
        self.reset_cycles = 0
        self.answered_rate = 0.25
        self.answered_acks = 0
        self.answered_errors = 0
        self.slow_b = (0, 24)
        self.fast_b = (0, 4)
        self.clear_traffic()

    def clear_traffic(self):
        geo = self.geo
        self.read_credits = [CREDITS_READ] * geo.banks
        self.credits_owed = [0] * geo.banks
        self.reads = {}
        self.writes = {}
        self.free_txn = [list(range(MSHR_ENTRIES)) for _ in range(geo.banks)]
        self.ctrl_queue = []
        self.data_queue = []
        self.open_reads = {line: [] for line in self.lines}
        self.delivered_reads = []
        self.write_seq = {line: 0 for line in self.lines}
        self.write_done_seq = {line: 0 for line in self.lines}
        self.aw_lines = {}
        self.aw_writes = {}
        self.ar_lines = {}
        self.r_failed = {}
        self.awaiting_aw = {}
        self.blocked = {line: False for line in self.lines}
        self.acked = {line: False for line in self.lines}
        self.pending_write = {line: None for line in self.lines}
        self.last_progress = self.cycle
        self.unconfirmed = {}
        self.reads_in_flight = 0

    # ------------------------------------------------------------------
    # Reset

    def reset_model(self):
        """Abandon every transaction, keeping the memory contents a write may have left."""
        for line, (before, data) in self.unconfirmed.items():
            if line in self.bad_lines:
                continue
            options = set()
            for old in before:
                options.update({old, data, (old & ~HALF_MASK) | (data & HALF_MASK)})
            self.values[line] = options
        self.clear_traffic()

    # ------------------------------------------------------------------
    # Stimulus

    def new_read(self, bank, line=None):
        unblockers = [l for l in self.lines if self.blocked[l] and self.acked[l]]
        if line is not None:
            pass
        elif unblockers and self.rng.random() < 0.5:
            line = self.rng.choice(unblockers)
        else:
            line = self.rng.choice(self.lines)
        txn = self.free_txn[bank].pop(self.rng.randrange(len(self.free_txn[bank])))
        read = Read(bank, txn, line, self.rng.randrange(16), self.cycle)
        if self.blocked[line] and self.acked[line]:
            read.unblocks = self.generation[line]
        self.reads[(bank, txn)] = read
        self.read_credits[bank] -= 1
        flit = (put(CF_LANE, 2, LANE_REQ) | put(CF_DST, EP_W, self.geo.bridge_ep())
                | put(CF_SRC, EP_W, self.geo.bank_ep(bank)) | put(CF_OP, OP_W, OP_MEM_RD)
                | put(CF_CORE, CORE_W, read.core) | put(CF_TXN, TXN_W, txn)
                | put(CF_ADDR, LINE_ADDR_W, line)
                | put(CF_CPN, CPN_W, self.rng.randrange(1 << CPN_W)))
        self.ctrl_queue.append((flit, read))

    def new_write(self, bank, line=None, answered=None):
        free = [l for l in self.lines if not self.blocked[l]]
        if line is None:
            if not free:
                return
            line = self.rng.choice(free)
        data = self.rng.getrandbits(LINE_BITS)
        if answered is None:
            answered = self.rng.random() < self.answered_rate
        write = Write(bank, self.rng.randrange(256), line, self.rng.randrange(16), data, answered)
        # aux[0] asks for the answered WR_ACK, the other aux bits carry noise
        aux = (self.rng.getrandbits(64) & ~1) | int(answered)
        self.writes[bank] = write
        self.blocked[line] = True
        self.acked[line] = False
        self.generation[line] += 1
        beats = list(range(self.geo.beats))
        self.rng.shuffle(beats)
        width = self.geo.ring_width
        for beat in beats:
            header = (put(DH_LANE, 1, LANE_DAT) | put(DH_DST, EP_W, self.geo.bridge_ep())
                      | put(DH_SRC, EP_W, self.geo.bank_ep(bank)) | put(DH_OP, OP_W, OP_MEM_WR)
                      | put(DH_CORE, CORE_W, write.core) | put(DH_TXN, TXN_W, write.txn)
                      | put(DH_ADDR, LINE_ADDR_W, line) | put(DH_BEAT, 1, beat)
                      | put(DH_AUX, 64, aux))
            payload = (data >> (beat * width)) & ((1 << width) - 1)
            self.data_queue.append(((header << width) | payload, write, beat == beats[-1]))

    def generate(self, read_rate, write_rate):
        for bank in range(self.geo.banks):
            if (self.read_credits[bank] and self.free_txn[bank]
                    and self.rng.random() < read_rate):
                self.new_read(bank)
            if bank not in self.writes and self.rng.random() < write_rate:
                self.new_write(bank)

    # ------------------------------------------------------------------
    # Delivery events, taken at the rising edge after the flit was driven

    def read_delivered(self, read):
        line = read.line
        read.expected = set(self.values[line])
        read.need_write = self.write_seq[line]
        self.open_reads[line].append(read)
        self.delivered_reads.append(read)

    def write_delivered(self, write):
        line = write.line
        write.delivered = True
        write.delivered_cycle = self.cycle
        self.awaiting_aw.setdefault(line, []).append(write)
        self.write_seq[line] += 1
        self.unconfirmed[line] = (set(self.values[line]), write.data)
        if line not in self.bad_lines:
            self.values[line] = {write.data}
            for read in self.open_reads[line]:
                read.expected.add(write.data)

    # ------------------------------------------------------------------
    # Checks on the ring outputs

    def check_rsp(self, flit):
        geo = self.geo
        assert field(flit, CF_LANE, 2) == LANE_RSP, "response on the wrong lane"
        assert field(flit, CF_SRC, EP_W) == geo.bridge_ep(), "response with a wrong source"
        dst = field(flit, CF_DST, EP_W)
        banks = [b for b in range(geo.banks) if geo.bank_ep(b) == dst]
        assert banks, f"response to endpoint {dst:#x}, which is not a bank"
        bank = banks[0]
        op = field(flit, CF_OP, OP_W)
        if op == OP_WR_ACK:
            write = self.writes.get(bank)
            assert write is not None and write.delivered, f"WR_ACK to bank {bank} without a write"
            assert field(flit, CF_TXN, TXN_W) == write.txn, "WR_ACK with a wrong txn"
            assert field(flit, CF_ADDR, LINE_ADDR_W) == write.line, "WR_ACK with a wrong line"
            error = field(flit, CF_AUX, 16) >> 2 & 1
            if write.answered:
                # Due only once the model has seen its B response, with that response's result
                assert write.b_cycle is not None and write.b_cycle < self.cycle, \
                    f"WR_ACK of the maintenance write of line {write.line:#x} before its B response"
                assert error == int(write.b_error), \
                    f"WR_ACK error flag {error}, B response error {write.b_error}"
                self.answered_acks += 1
                self.answered_errors += error
            else:
                assert error == 0, "WR_ACK of a plain write with the error flag"
                self.ack_latency.append(self.cycle - write.delivered_cycle)
            self.acked[write.line] = True
            del self.writes[bank]
            self.writes_done += 1
        elif op == OP_CREDIT:
            assert field(flit, CF_AUX, 3) == CREDIT_MEM_RD, "credit of a wrong class"
            assert self.credits_owed[bank] > 0, f"credit to bank {bank} before its read was issued"
            self.credits_owed[bank] -= 1
            self.read_credits[bank] += 1
            assert self.read_credits[bank] <= CREDITS_READ, "more read credits than granted"
        else:
            raise AssertionError(f"unexpected response opcode {op}")
        self.last_progress = self.cycle

    def check_dat(self, flit):
        geo = self.geo
        width = geo.ring_width
        header = flit >> width
        payload = flit & ((1 << width) - 1)
        assert field(header, DH_LANE, 1) == LANE_DAT, "data on the wrong lane"
        assert field(header, DH_OP, OP_W) == OP_MEM_DATA, "data flit is not MEM_DATA"
        assert field(header, DH_SRC, EP_W) == geo.bridge_ep(), "MEM_DATA with a wrong source"
        dst = field(header, DH_DST, EP_W)
        banks = [b for b in range(geo.banks) if geo.bank_ep(b) == dst]
        assert banks, f"MEM_DATA to endpoint {dst:#x}, which is not a bank"
        txn = field(header, DH_TXN, TXN_W)
        read = self.reads.get((banks[0], txn))
        assert read is not None and read.expected is not None, \
            f"MEM_DATA for bank {banks[0]} txn {txn} that was never requested"
        assert field(header, DH_ADDR, LINE_ADDR_W) == read.line, "MEM_DATA with a wrong line"
        assert field(header, DH_CORE, CORE_W) == read.core, "MEM_DATA with a wrong core"
        beat = field(header, DH_BEAT, 1)
        assert beat not in read.beats, "beat delivered twice"
        read.beats[beat] = payload
        read.error |= field(header, DH_AUX, 1)
        if len(read.beats) < geo.beats:
            return
        value = 0
        for index in range(geo.beats):
            value |= read.beats[index] << (index * width)
        bad = read.line in self.bad_lines
        assert read.error == int(bad), f"line {read.line:#x}: error flag {read.error}, expected {int(bad)}"
        if bad:
            self.bad_reads += 1
        else:
            assert value in read.expected, (
                f"line {read.line:#x}: stale or wrong data {value:#x}, expected one of "
                + ", ".join(f"{v:#x}" for v in read.expected))
        read.done = self.cycle
        del self.reads[(read.bank, read.txn)]
        self.open_reads[read.line].remove(read)
        self.free_txn[read.bank].append(read.txn)
        if read.unblocks == self.generation[read.line]:
            self.blocked[read.line] = False
        self.reads_done += 1
        self.last_progress = self.cycle

    # ------------------------------------------------------------------
    # AXI monitor

    def check_ar(self, arid, address, arlen, arsize, arburst):
        assert (arlen, arsize, arburst) == (1, 5, 1), "AR is not one INCR line burst"
        assert address % 64 == 0, "AR address not line aligned"
        assert self.delivered_reads, "AR without a queued read"
        # The oldest read goes first, or the next one passes it when their
        # lines differ. Reads of one line keep their order.
        waiting = self.delivered_reads
        if address >> 6 == waiting[0].line:
            read = waiting.pop(0)
        else:
            assert len(waiting) > 1 and address >> 6 == waiting[1].line, \
                "AR out of queue order or for a wrong line"
            read = waiting.pop(1)
            self.passed_reads += 1
        read.issued = self.cycle
        self.ar_lines[arid] = read.line
        self.r_failed[arid] = False
        assert self.write_done_seq[read.line] >= read.need_write, \
            f"read of line {read.line:#x} issued before the earlier write got its B response"
        self.credits_owed[read.bank] += 1
        self.reads_in_flight += 1
        self.most_in_flight = max(self.most_in_flight, self.reads_in_flight)

    def check_aw(self, awid, address, awlen, awsize, awburst):
        assert (awlen, awsize, awburst) == (1, 5, 1), "AW is not one INCR line burst"
        line = address >> 6
        assert line in self.lines, "AW for a line nobody wrote"
        assert awid not in self.aw_lines, "AW reuses an ID still waiting for B"
        self.aw_lines[awid] = line
        assert self.awaiting_aw.get(line), f"AW for line {line:#x} that has no complete write"
        self.aw_writes[awid] = self.awaiting_aw[line].pop(0)

    def b_delay(self, bid):
        """Cycles the memory holds the B response of a write, longer for maintenance writes."""
        write = self.aw_writes.get(bid)
        slow = write is not None and write.answered
        return self.rng.randint(*(self.slow_b if slow else self.fast_b))

    def check_r(self, rid, rresp, rlast):
        """A burst with an error on any beat is one AXI read error, counted on its last beat."""
        assert rid in self.ar_lines, "R for an ID with no read"
        self.r_failed[rid] = self.r_failed[rid] or rresp != 0
        if not rlast:
            return False
        self.reads_in_flight -= 1
        line = self.ar_lines.pop(rid)
        if self.r_failed.pop(rid):
            self.axi_errors.append((CAUSE_READ, line))
            return True
        return False

    def check_b(self, bid, bresp):
        assert bid in self.aw_lines, "B for an ID with no write"
        line = self.aw_lines.pop(bid)
        if bresp != 0:
            self.axi_errors.append((CAUSE_WRITE, line))
        write = self.aw_writes.pop(bid)
        write.b_cycle = self.cycle
        write.b_error = bresp != 0
        self.write_done_seq[line] = self.write_seq[line]
        self.unconfirmed.pop(line, None)
        if line in self.bad_lines:
            assert bresp != 0
            self.bad_writes += 1

    def check_err(self, cause, address, causes, count):
        """One cycle of error events: a read error goes first and carries its address."""
        reported = [each for each in (CAUSE_READ, CAUSE_WRITE) if causes >> each & 1]
        assert causes & ~(1 << CAUSE_READ | 1 << CAUSE_WRITE) == 0, f"error causes {causes:#x}"
        assert reported and cause == reported[0], f"error cause {cause} with causes {causes:#x}"
        assert count == len(reported), f"error count {count} with causes {causes:#x}"
        assert address in self.bad_lines, f"error reported for good line {address:#x}"
        self.errors_seen.append((cause, address))
        self.errors_seen.extend((each, None) for each in reported[1:])


def drive_flits(bench, dut, probability):
    """Put up to two queued flits on each ejection port for the next rising edge."""
    rng = bench.rng
    ctrl_valid = 0
    ctrl_flit = 0
    for port in range(2):
        if bench.ctrl_queue and rng.random() < probability:
            flit, read = bench.ctrl_queue.pop(0)
            ctrl_valid |= 1 << port
            ctrl_flit |= flit << (port * CF_W)
            bench.read_delivered(read)
    data_valid = 0
    data_flit = 0
    for port in range(2):
        if bench.data_queue and rng.random() < probability:
            flit, write, last = bench.data_queue.pop(0)
            data_valid |= 1 << port
            data_flit |= flit << (port * bench.geo.df_w)
            if last:
                bench.write_delivered(write)
    dut.s_ring_ctrl_valid.value = ctrl_valid
    dut.s_ring_ctrl_flit.value = ctrl_flit
    dut.s_ring_data_valid.value = data_valid
    dut.s_ring_data_flit.value = data_flit


async def clock_bench(bench, dut, read_rate, write_rate, cycles):
    """Run the bank models and monitors for a number of cycles."""
    geo = bench.geo
    rng = bench.rng
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        bench.cycle += 1
        in_reset = dut.rst_n.value == 0
        settled = in_reset and bench.reset_cycles > 0
        bench.reset_cycles = bench.reset_cycles + 1 if in_reset else 0

        # Outputs sampled mid-cycle, transfers happen at the next rising edge
        rsp_ready = int(rng.random() >= bench.ring_busy) if not in_reset else 0
        dat_ready = int(rng.random() >= bench.ring_busy) if not in_reset else 0
        dut.m_ring_rsp_ready.value = rsp_ready
        dut.m_ring_dat_ready.value = dat_ready

        if settled:
            assert dut.m_ring_rsp_valid.value == 0 and dut.m_ring_dat_valid.value == 0
            assert dut.m_axi_arvalid.value == 0 and dut.m_axi_awvalid.value == 0
            assert dut.m_axi_wvalid.value == 0
            assert dut.m_axi_rready.value == 0 and dut.m_axi_bready.value == 0
        if in_reset:
            dut.s_ring_ctrl_valid.value = 0
            dut.s_ring_data_valid.value = 0
            continue

        if dut.m_ring_rsp_valid.value == 1 and rsp_ready:
            bench.check_rsp(int(dut.m_ring_rsp_flit.value))
        if dut.m_ring_dat_valid.value == 1 and dat_ready:
            bench.check_dat(int(dut.m_ring_dat_flit.value))
        if dut.m_err_valid.value == 1:
            bench.check_err(int(dut.m_err_cause.value), int(dut.m_err_addr.value),
                            int(dut.m_err_causes.value), int(dut.m_err_count.value))

        # AXI handshakes in this cycle
        if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1:
            bench.check_ar(int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value),
                           int(dut.m_axi_arlen.value),
                           int(dut.m_axi_arsize.value), int(dut.m_axi_arburst.value))
        if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
            bench.check_aw(int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value),
                           int(dut.m_axi_awlen.value), int(dut.m_axi_awsize.value),
                           int(dut.m_axi_awburst.value))
        read_error = False
        write_error = False
        if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1:
            read_error = bench.check_r(int(dut.m_axi_rid.value), int(dut.m_axi_rresp.value),
                                       int(dut.m_axi_rlast.value))
        if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1:
            write_error = int(dut.m_axi_bresp.value) != 0
            bench.check_b(int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value))
        bench.both_error_cycles += read_error and write_error
        bench.b_error_run = bench.b_error_run + 1 if write_error else 0
        bench.longest_b_error_run = max(bench.longest_b_error_run, bench.b_error_run)

        # New traffic and the flits for the next edge
        bench.generate(read_rate, write_rate)
        drive_flits(bench, dut, 0.7)

        assert bench.cycle - bench.last_progress < WATCHDOG_CYCLES, "no progress (watchdog)"


async def drain(bench, dut):
    """Stop new traffic and wait until every request has been answered."""
    for _ in range(WATCHDOG_CYCLES // 100):
        await clock_bench(bench, dut, 0.0, 0.0, 100)
        idle = (not bench.reads and not bench.writes and not bench.ctrl_queue
                and not bench.data_queue and all(c == CREDITS_READ for c in bench.read_credits))
        if idle:
            return
    raise AssertionError("traffic did not drain")


async def start(dut, seed, busy):
    bench = Bench(dut, seed)
    dut.rst_n.value = 0
    dut.s_ring_ctrl_valid.value = 0
    dut.s_ring_data_valid.value = 0
    dut.s_ring_ctrl_flit.value = 0
    dut.s_ring_data_flit.value = 0
    dut.m_ring_rsp_ready.value = 0
    dut.m_ring_dat_ready.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())
    ram = FaultyRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, bench.bad_lines,
                    random.Random(seed + 2))
    ram.write_if.b_channel.delay_of = bench.b_delay
    logging.getLogger(f"cocotb.{dut._name}.m_axi").setLevel(logging.ERROR)
    pause_rng = random.Random(seed + 1)
    for channel in (ram.write_if.aw_channel, ram.write_if.w_channel, ram.write_if.b_channel,
                    ram.read_if.ar_channel, ram.read_if.r_channel):
        channel.set_pause_generator(pause_pattern(random.Random(pause_rng.random()), busy))
    await clock_bench(bench, dut, 0.0, 0.0, 5)
    dut.rst_n.value = 1
    return bench, ram


async def reset_pulse(bench, dut, cycles):
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.reset_model()
    await clock_bench(bench, dut, 0.0, 0.0, cycles)

    # Traffic in the first cycle out of reset
    dut.rst_n.value = 1
    bench.new_read(0)
    bench.new_write(1)
    drive_flits(bench, dut, 1.0)


@cocotb.test()
async def test_read_after_write_hold(dut):
    """A read queued right behind a write of the same line waits for its B response."""
    bench, ram = await start(dut, 5, 0.0)
    for channel in (ram.write_if.w_channel, ram.write_if.b_channel):
        channel.set_pause_generator(pause_pattern(random.Random(9), 0.9))
    bench.ring_busy = 0.0
    for round_index in range(20):
        line = bench.lines[round_index % 8]
        bank = round_index % bench.geo.banks
        bench.new_write(bank, line)
        await clock_bench(bench, dut, 0.0, 0.0, 3)
        bench.new_read((bank + 1) % bench.geo.banks, line)
        await drain(bench, dut)
        bench.blocked[line] = False
    assert bench.reads_done == 20 and bench.writes_done == 20

    # The buffer takes the line at once, while W and B are still stalled
    assert max(bench.ack_latency) <= 4, f"WR_ACK latencies {bench.ack_latency}"


@cocotb.test()
async def test_read_passes_held_read(dut):
    """A read of another line is answered while a read held behind a write waits for the B response."""
    bench, _ = await start(dut, 7, 0.0)
    bench.ring_busy = 0.0
    # Every B response is held 200 cycles
    bench.slow_b = (200, 200)
    bench.fast_b = (200, 200)
    banks = bench.geo.banks
    good = [line for line in bench.lines if line not in bench.bad_lines]
    for round_index in range(6):
        held_line, other_line = good[2 * round_index], good[2 * round_index + 1]
        bank = round_index % banks
        bench.new_write(bank, held_line)
        await clock_bench(bench, dut, 0.0, 0.0, 4)
        bench.new_read((bank + 1) % banks, held_line)
        held = bench.ctrl_queue[-1][1]
        await clock_bench(bench, dut, 0.0, 0.0, 2)
        bench.new_read((bank + 2) % banks, other_line)
        passing = bench.ctrl_queue[-1][1]
        await drain(bench, dut)
        bench.blocked[held_line] = False
        assert passing.done is not None and held.done is not None
        # At most a few cycles on the ring ports and AXI, against 200 for the B response
        assert passing.done - passing.sent <= 40, \
            f"round {round_index}: read of line {other_line:#x} answered {passing.done - passing.sent} " \
            f"cycles after it was sent, behind the held read of line {held_line:#x}"
        assert passing.done < held.issued, \
            f"round {round_index}: read of line {other_line:#x} answered at cycle {passing.done}, " \
            f"after the held read of line {held_line:#x} went to AXI at cycle {held.issued}"
    assert bench.passed_reads >= 6, f"{bench.passed_reads} reads passed a held read"


@cocotb.test()
async def test_random_traffic(dut):
    """Random reads and writes with collisions, backpressure, AXI errors and resets."""
    bench, _ = await start(dut, 17, 0.3)
    for phase in range(6):
        await clock_bench(bench, dut, 0.15, 0.1, 1500)
        if phase in (1, 3):
            await reset_pulse(bench, dut, 3 + phase)
    await drain(bench, dut)
    dut._log.info("reads %d (bad %d, passing a held read %d), writes %d (bad B %d, maintenance %d), "
                  "error events %d", bench.reads_done, bench.bad_reads, bench.passed_reads, bench.writes_done,
                  bench.bad_writes, bench.answered_acks, len(bench.errors_seen))
    assert bench.reads_done > 500 and bench.writes_done > 200 and bench.answered_acks > 20
    assert bench.passed_reads > 0, "no read passed a held read"
    assert bench.bad_reads > 0 and bench.bad_writes > 0
    causes = {cause for cause, _ in bench.errors_seen}
    assert causes == {CAUSE_READ, CAUSE_WRITE}, f"error causes seen {causes}"


@cocotb.test()
async def test_saturation(dut):
    """Every bank uses all its credits at once under heavy AXI backpressure."""
    bench, ram = await start(dut, 23, 0.6)
    bench.ring_busy = 0.5

    # Reads alone against a slow memory keep many bursts in flight on AXI
    ram.read_if.latency = 12
    ram.read_if.ar_channel.queue_occupancy_limit = 16
    await clock_bench(bench, dut, 1.0, 0.0, 1000)
    await drain(bench, dut)
    ram.read_if.latency = 0
    assert bench.most_in_flight >= 8, f"at most {bench.most_in_flight} reads in flight on AXI"

    await clock_bench(bench, dut, 1.0, 1.0, 3000)
    await drain(bench, dut)
    assert bench.reads_done > 300


@cocotb.test()
async def test_maintenance_writes(dut):
    """A MEM_WR with aux[0] is answered only after its B response, which the memory holds long and
    returns out of order, with aux[2] for an error; plain writes keep their WR_ACK timing."""
    bench, ram = await start(dut, 29, 0.2)
    bench.ring_busy = 0.0
    # Plain writes too wait long for B, and their WR_ACK must not
    bench.slow_b = (40, 160)
    bench.fast_b = (40, 160)
    banks = bench.geo.banks
    good = [line for line in bench.lines if line not in bench.bad_lines]
    bad = sorted(bench.bad_lines)
    for round_index in range(12):
        # Maintenance writes from half of the banks, plain writes from the rest
        for bank in range(banks):
            free = [line for line in bench.lines if not bench.blocked[line]]
            answered = (bank + round_index) % 2 == 0
            if answered and round_index % 3 == 0:
                choices = [line for line in bad if line in free] or free
            else:
                choices = [line for line in good if line in free] or free
            if choices:
                bench.new_write(bank, bench.rng.choice(choices), answered)
        await clock_bench(bench, dut, 0.1, 0.0, 30)
        await drain(bench, dut)
        for line in bench.lines:
            bench.blocked[line] = False
    held = ram.write_if.b_channel
    dut._log.info("maintenance WR_ACKs %d (error %d), B responses overtaken %d, plain WR_ACK latency %d",
                  bench.answered_acks, bench.answered_errors, held.overtaken, max(bench.ack_latency))
    assert bench.answered_acks >= 6 * banks and bench.answered_errors >= 2
    assert held.overtaken > 0, "no B response overtook another"
    assert max(bench.ack_latency) <= 8, f"plain WR_ACK latencies {bench.ack_latency}"
    assert any(cause == CAUSE_WRITE for cause, _ in bench.errors_seen), "no AXI write error logged"


@cocotb.test()
async def test_error_count(dut):
    """Write errors on B in back-to-back cycles beside read errors: each AXI error is one event."""
    bench, ram = await start(dut, 37, 0.0)
    bench.ring_busy = 0.0
    bench.bad_lines.update(bench.lines)

    # The memory holds every B response to the next multiple of the period and
    # then returns them one per cycle, while reads keep R busy
    period = 48
    ram.write_if.b_channel.delay_of = lambda bid: period - bench.cycle % period
    await clock_bench(bench, dut, 1.0, 1.0, 12 * period)
    await drain(bench, dut)

    reported = Counter(cause for cause, _ in bench.errors_seen)
    expected = Counter(cause for cause, _ in bench.axi_errors)
    dut._log.info("AXI errors %s, events %s, B errors back to back %d, cycles with both %d",
                  dict(expected), dict(reported), bench.longest_b_error_run, bench.both_error_cycles)
    assert bench.longest_b_error_run >= 8, \
        f"at most {bench.longest_b_error_run} B errors back to back"
    assert bench.both_error_cycles >= 3, f"{bench.both_error_cycles} cycles with both errors"
    assert reported[CAUSE_READ] == expected[CAUSE_READ], \
        f"{reported[CAUSE_READ]} read error events for {expected[CAUSE_READ]} AXI read errors"
    assert reported[CAUSE_WRITE] == expected[CAUSE_WRITE], \
        f"{reported[CAUSE_WRITE]} write error events for {expected[CAUSE_WRITE]} AXI write errors"
    assert bench.errors_seen[0] == bench.axi_errors[0], \
        f"first event {bench.errors_seen[0]}, first AXI error {bench.axi_errors[0]}"
