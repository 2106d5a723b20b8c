"""cocotb testbench for zl2_mshr."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

LINE_BITS = 512
LINE_IN_PAGE_W = 6
PAGE_W = 32
CPN_W = 33
MSHR_ENTRIES = 16
MERGE_MAX = 4
MEM_RD_CREDITS = 4
WATCHDOG_CYCLES = 60000

# opcodes and field codes
OP_MISS, OP_MERGE, OP_MEM_RD = 5, 6, 7
OP_RETRY, OP_FILL_ACK, OP_FILL_NACK, OP_CREDIT = 16, 18, 19, 21
OP_MEM_DATA, OP_FILL = 26, 27
LANE_REQ, LANE_RSP, LANE_DAT = 0, 2, 0
CREDIT_MEM_RD = 4


class Fields:
    """Packs and unpacks flits; positions follow the shared definitions."""

    def __init__(self, widths):
        self.layout = []
        lsb = 0
        for name, width in widths:
            self.layout.append((name, lsb, width))
            lsb += width
        self.width = lsb

    def pack(self, **values):
        word = 0
        for name, lsb, width in self.layout:
            value = values.get(name, 0)
            assert value < (1 << width), f"{name} {value:#x} too wide"
            word |= value << lsb
        return word

    def unpack(self, word):
        return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in self.layout}


CTRL = Fields([("aux", 16), ("cpn", 33), ("addr", 38), ("txn", 8), ("core", 4), ("op", 5),
               ("src", 6), ("dst", 6), ("lane", 2)])


def data_fields(ring_w):
    return Fields([("data", ring_w), ("aux", 64), ("beat", 1), ("cpn", 33), ("addr", 38),
                   ("txn", 8), ("core", 4), ("op", 5), ("src", 6), ("dst", 6), ("lane", 1)])


class Endpoints:
    def __init__(self, num_banks):
        self.clusters = num_banks // 2
        self.half_stop = self.clusters // 2 + 1

    def cluster_stop(self, cluster):
        return cluster + 1 if cluster < self.clusters // 2 else cluster + 2

    def bank(self, bank):
        return (self.cluster_stop(bank >> 1) << 2) | (2 if bank & 1 else 1)

    def agent(self, cluster):
        return self.cluster_stop(cluster) << 2

    def bridge(self, bridge):
        return (self.half_stop if bridge else 0) << 2


class Bench:
    """Live banks, bridges, forward table and requesters around the MSHR, with the checks."""

    def __init__(self, dut, seed, nack_rate=0.15, move_rate=0.004, error_rate=0.04):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_banks = int(dut.NUM_BANKS.value)
        self.bank_id = int(os.environ["ZL2_BANK_ID"])
        dut.bank_id.value = self.bank_id
        self.ring_w = int(dut.RING_DATA_W.value)
        self.beats = LINE_BITS // self.ring_w
        self.bank_w = max(1, (self.num_banks - 1).bit_length())
        self.ep = Endpoints(self.num_banks)
        self.own_ep = self.ep.bank(self.bank_id)
        self.data = data_fields(self.ring_w)
        self.nack_rate = nack_rate
        self.move_rate = move_rate
        self.error_rate = error_rate
        self.cycle = 0
        self.stats = dict(requests=0, delivered=0, misses=0, merges=0, retries=0, fills=0,
                          nacks=0, moves=0, errors=0, hits=0, miss_waits=0, full_waits=0,
                          merged_in_fill=0)
        pages = []
        while len(pages) < 5:
            page = (self.rng.getrandbits(PAGE_W - self.bank_w) << self.bank_w) | self.bank_id
            if page not in pages:
                pages.append(page)
        self.pages = pages
        self.lines = [(p << LINE_IN_PAGE_W) | i for p in pages for i in self.rng.sample(range(64), 5)]
        self.memory = {line: self.rng.getrandbits(LINE_BITS) for line in self.lines}
        self.clear()

    def clear(self):
        """State lost by a clk reset."""
        self.mapping = {p: p for p in self.pages}
        self.answers = {p: {p} for p in self.pages}
        self.requests = {}
        self.free_ids = {core: list(range(16)) for core in range(self.num_banks)}
        self.records = {}
        self.installed = set()
        self.open_lines = {}
        self.waiting = {}
        self.miss_cpn = {}
        self.miss_queue = deque()
        self.retry_wait = []
        self.mem_events = []
        self.rsp_events = []
        self.outstanding_reads = [0, 0]
        self.read_seen = set()
        self.error_pages = set()
        self.fwd_answers = deque()
        self.fill_beats = {}
        self.fill_busy = set()
        self.read_error = {}
        self.lookup_error_entry = set()
        self.miss_flit = None
        self.miss_wait_cycles = 0
        self.entry_line = {}
        self.rsp_now = []

    # requesters
    def new_request(self):
        cores = [c for c in range(self.num_banks) if self.free_ids[c]]
        if not cores:
            return
        core = self.rng.choice(cores)
        ident = self.free_ids[core].pop(self.rng.randrange(len(self.free_ids[core])))
        token = (core, ident)
        self.requests[token] = dict(line=self.rng.choice(self.lines), kind=self.rng.randrange(3),
                                    state="new")
        self.stats["requests"] += 1
        self.issue(token)

    def issue(self, token):
        """The live bank's view: hit, merge into the open record or open a record."""
        request = self.requests[token]
        line = request["line"]
        if line in self.installed:
            self.stats["hits"] += 1
            request["state"] = "hit"
            self.deliver(token, line, error=False)
            return
        if line in self.records:
            request["state"] = "merge"
            op = OP_MERGE
        else:
            self.records[line] = token
            request["state"] = "miss"
            op = OP_MISS
        page = line >> LINE_IN_PAGE_W
        cpn = self.mapping[page]
        flit = CTRL.pack(lane=LANE_REQ, dst=self.own_ep, src=self.ep.bank(cpn & ((1 << self.bank_w) - 1)),
                         op=op, core=token[0], txn=token[1], addr=line, cpn=cpn, aux=request["kind"])
        self.miss_queue.append((token, op, flit))

    def deliver(self, token, line, error):
        request = self.requests.pop(token, None)
        assert request is not None, f"cycle {self.cycle}: {token} delivered twice or never issued"
        assert request["line"] == line, f"cycle {self.cycle}: {token} delivered for the wrong line"
        assert request["state"] in ("miss", "merge", "hit"), f"{token} delivered in state {request['state']}"
        self.free_ids[token[0]].append(token[1])
        self.stats["delivered"] += 1

    # ports
    def drive(self, accepting):
        dut = self.dut
        rng = self.rng
        now = self.cycle

        if self.miss_flit is None and self.miss_queue:
            self.miss_flit = self.miss_queue.popleft()
        dut.s_miss_valid.value = int(self.miss_flit is not None)
        if self.miss_flit is not None:
            dut.s_miss_flit.value = self.miss_flit[2]

        # memory data and responses due now, at most two each
        due = [e for e in self.mem_events if e[0] <= now]
        self.rng.shuffle(due)
        due = due[:2]
        for e in due:
            self.mem_events.remove(e)
        valid = 0
        word = 0
        for port, event in enumerate(due):
            valid |= 1 << port
            word |= event[1] << (port * self.data.width)
        dut.s_mem_valid.value = valid
        dut.s_mem_flit.value = word

        due = [e for e in self.rsp_events if e[0] <= now][:2]
        for e in due:
            self.rsp_events.remove(e)
        valid = 0
        word = 0
        for port, event in enumerate(due):
            valid |= 1 << port
            word |= event[1] << (port * CTRL.width)
        dut.s_rsp_valid.value = valid
        dut.s_rsp_flit.value = word
        self.rsp_now = due

        # forward answers, in order
        if self.fwd_answers and self.fwd_answers[0][0] <= now:
            _, cpn, error = self.fwd_answers.popleft()
            dut.fwd_rsp_valid.value = 1
            dut.fwd_rsp_cpn.value = cpn
            dut.fwd_rsp_error.value = error
        else:
            dut.fwd_rsp_valid.value = 0
            dut.fwd_rsp_cpn.value = rng.getrandbits(CPN_W)
            dut.fwd_rsp_error.value = rng.randrange(2)

        for name in ("m_req_ready", "m_rsp_ready", "m_dat_ready", "fwd_ready"):
            getattr(dut, name).value = int(rng.random() < (0.7 if accepting else 1.0))

    def after_edge(self, sampled):
        """Handshakes of the edge just passed, with the values sampled before it."""
        now = self.cycle
        rng = self.rng
        if sampled["miss_valid"]:
            token, op, flit = self.miss_flit
            if sampled["miss_ready"]:
                line = self.requests[token]["line"]
                if op == OP_MISS:
                    # The MISS opens its entry from the input queue, seen at its memory read.
                    # Taken while every entry is spoken for, it waits there for a free one.
                    if len(self.open_lines) + sum(len(w) for w in self.waiting.values()) >= MSHR_ENTRIES:
                        self.stats["miss_waits"] += 1
                    self.waiting.setdefault(line, []).append((token, CTRL.unpack(flit)["cpn"]))
                    self.stats["misses"] += 1
                else:
                    self.stats["merges"] += 1
                self.miss_flit = None
                self.miss_wait_cycles = 0
            else:
                self.miss_wait_cycles += 1
                if self.miss_wait_cycles == 1:
                    self.stats["miss_waits"] += 1
                if len(self.open_lines) + sum(len(w) for w in self.waiting.values()) >= MSHR_ENTRIES:
                    self.stats["full_waits"] += 1

        # acks and nacks delivered at this edge free the credit and the line
        for event in self.rsp_now:
            if event[2] is not None:
                kind, bank, index = event[2]
                self.fill_busy.discard(bank)
                if kind == "ack":
                    line = self.entry_line.pop(index)
                    del self.open_lines[line]
                    self.read_seen.discard(line)
        self.rsp_now = []

        if sampled["req_valid"] and sampled["req_ready"]:
            f = CTRL.unpack(sampled["req_flit"])
            line = f["addr"]
            bridge = (line >> LINE_IN_PAGE_W) & 1
            assert f["op"] == OP_MEM_RD and f["lane"] == LANE_REQ, f"cycle {now}: {f}"
            assert f["dst"] == self.ep.bridge(bridge) and f["src"] == self.own_ep, f"cycle {now}: {f}"
            assert self.waiting.get(line), f"cycle {now}: memory read for {line:#x} with no MISS taken"
            assert line not in self.open_lines, f"cycle {now}: second entry opened for {line:#x}"
            assert line not in self.read_seen, f"cycle {now}: second read for {line:#x}"
            token, cpn = self.waiting[line].pop(0)
            if not self.waiting[line]:
                del self.waiting[line]
            self.open_lines[line] = token
            self.miss_cpn[line] = cpn
            self.read_seen.add(line)
            self.outstanding_reads[bridge] += 1
            assert self.outstanding_reads[bridge] <= MEM_RD_CREDITS, f"cycle {now}: bridge credits exceeded"
            self.rsp_events.append((now + rng.randrange(1, 12),
                                    CTRL.pack(lane=LANE_RSP, dst=self.own_ep, src=self.ep.bridge(bridge),
                                              op=OP_CREDIT, aux=CREDIT_MEM_RD), None))
            error = rng.random() < self.error_rate
            self.read_error[f["txn"]] = error
            self.entry_line[f["txn"]] = line
            for beat in range(self.beats):
                payload = (self.memory[line] >> (beat * self.ring_w)) & ((1 << self.ring_w) - 1)
                flit = self.data.pack(lane=LANE_DAT, dst=self.own_ep, src=self.ep.bridge(bridge), op=OP_MEM_DATA,
                                      txn=f["txn"], addr=line, beat=beat, aux=int(error), data=payload)
                self.mem_events.append((now + rng.randrange(3, 40), flit))

        if sampled["rsp_valid"] and sampled["rsp_ready"]:
            f = CTRL.unpack(sampled["rsp_flit"])
            token = (f["core"], f["txn"])
            assert f["op"] == OP_RETRY and f["lane"] == LANE_RSP, f"cycle {now}: {f}"
            assert f["dst"] == self.ep.agent(f["core"] >> 1), f"cycle {now}: RETRY to {f['dst']}"
            request = self.requests.get(token)
            assert request is not None and request["state"] == "merge", f"cycle {now}: RETRY for {token}"
            assert request["line"] == f["addr"]
            request["state"] = "retried"
            self.stats["retries"] += 1
            self.retry_wait.append((now + rng.randrange(2, 30), token))

        if sampled["fwd_valid"] and sampled["fwd_ready"]:
            page = sampled["fwd_page"]
            assert page in self.mapping, f"cycle {now}: lookup of {page:#x}"
            error = int(rng.random() < 0.02)
            last = self.fwd_answers[-1][0] if self.fwd_answers else now
            due = max(now + 2 + (rng.randrange(3) if rng.random() < 0.3 else 0), last + 1)
            self.fwd_answers.append((due, self.mapping[page], error))
            self.answers[page].add(self.mapping[page])
            if error:
                self.error_pages.add(page)

        if sampled["dat_valid"] and sampled["dat_ready"]:
            self.take_fill(self.data.unpack(sampled["dat_flit"]))

    def take_fill(self, f):
        now = self.cycle
        aux = f["aux"]
        index = (aux >> 4) & 0xF
        line = f["addr"]
        page = line >> LINE_IN_PAGE_W
        bank = f["cpn"] & ((1 << self.bank_w) - 1)
        assert f["op"] == OP_FILL and f["lane"] == LANE_DAT and f["src"] == self.own_ep, f"cycle {now}: {f}"
        assert f["dst"] == self.ep.bank(bank), f"cycle {now}: fill to {f['dst']} for cpn {f['cpn']:#x}"
        assert line in self.open_lines, f"cycle {now}: fill for {line:#x} with no open entry"
        assert self.entry_line.get(index) == line, f"cycle {now}: fill index {index} for {line:#x}"
        payload = (self.memory[line] >> (f["beat"] * self.ring_w)) & ((1 << self.ring_w) - 1)
        error = (aux >> 2) & 1
        beats = self.fill_beats.setdefault(index, {})
        if not beats:
            assert bank not in self.fill_busy, f"cycle {now}: second fill to bank {bank} without a credit"
            self.fill_busy.add(bank)
        assert f["beat"] not in beats, f"cycle {now}: beat repeated"
        beats[f["beat"]] = f
        if not error:
            assert f["data"] == payload, f"cycle {now}: fill data for {line:#x}"
        if len(beats) < self.beats:
            return
        del self.fill_beats[index]
        self.stats["fills"] += 1

        first = (f["core"], f["txn"])
        assert self.open_lines.get(line) == first, f"cycle {now}: fill names {first}, miss was {self.open_lines.get(line)}"
        assert (aux & 3) == self.requests[first]["kind"]
        count = (aux >> 8) & 0xF
        assert count <= MERGE_MAX
        merged = []
        for i in range(count):
            record = (aux >> (12 + 10 * i)) & 0x3FF
            merged.append(((record >> 4) & 0xF, record & 0xF, record >> 8))
        moved = self.mapping[page] != f["cpn"] and not error
        if self.read_error.get(index):
            assert error, f"cycle {now}: memory error not flagged in the fill"
        if error and not self.read_error.get(index):
            assert page in self.error_pages, f"cycle {now}: fill flagged with no error"
            assert f["cpn"] == self.miss_cpn[line], f"cycle {now}: failed lookup, fill not sent to the missing frame"
        if moved or (self.rng.random() < self.nack_rate and not error):
            self.stats["nacks"] += 1
            op = OP_FILL_NACK
            kind = "nack"
        else:
            assert error or f["cpn"] in self.answers[page], f"cycle {now}: fill to a frame never answered"
            op = OP_FILL_ACK
            kind = "ack"
            self.stats["errors"] += error
            self.records.pop(line, None)
            self.deliver(first, line, error)
            for core, ident, merge_kind in merged:
                token = (core, ident)
                request = self.requests.get(token)
                assert request is not None and request["state"] == "merge", f"cycle {now}: merged {token} {request}"
                assert request["kind"] == merge_kind
                self.deliver(token, line, error)
                self.stats["merged_in_fill"] += 1
            if not error and self.rng.random() < 0.6:
                self.installed.add(line)
        self.rsp_events.append((now + self.rng.randrange(1, 15),
                                CTRL.pack(lane=LANE_RSP, dst=self.own_ep, src=f["dst"], op=op, txn=index),
                                (kind, bank, index)))

    def background(self, generating):
        rng = self.rng
        now = self.cycle
        for item in [w for w in self.retry_wait if w[0] <= now]:
            self.retry_wait.remove(item)
            self.issue(item[1])
        if generating and rng.random() < 0.25 and len(self.miss_queue) < 4:
            self.new_request()
        if rng.random() < 0.02 and self.installed:
            self.installed.discard(rng.choice(sorted(self.installed)))
        if generating and rng.random() < self.move_rate:
            page = rng.choice(self.pages)
            bank = rng.randrange(self.num_banks)
            self.mapping[page] = (rng.getrandbits(CPN_W - self.bank_w) << self.bank_w) | bank
            self.stats["moves"] += 1

    def count_credits(self, flits):
        for flit in flits:
            f = CTRL.unpack(flit)
            if f["op"] == OP_CREDIT:
                bridge = int(f["src"] == self.ep.bridge(1))
                self.outstanding_reads[bridge] -= 1

    async def start(self):
        self.dut.rst_n.value = 0
        self.idle()
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.reset()

    def idle(self):
        dut = self.dut
        for name in ("s_miss_valid", "s_mem_valid", "s_rsp_valid", "fwd_rsp_valid"):
            getattr(dut, name).value = 0
        for name in ("m_req_ready", "m_rsp_ready", "m_dat_ready", "fwd_ready"):
            getattr(dut, name).value = 0
        dut.s_miss_flit.value = 0
        dut.s_mem_flit.value = 0
        dut.s_rsp_flit.value = 0
        dut.fwd_rsp_cpn.value = 0
        dut.fwd_rsp_error.value = 0

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        self.idle()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            for name in ("s_miss_ready", "m_req_valid", "m_rsp_valid", "m_dat_valid", "fwd_valid"):
                assert int(getattr(dut, name).value) == 0, f"{name} in reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.clear()

    async def run(self, cycles, resets=()):
        dut = self.dut
        step = 0
        while True:
            generating = step < cycles
            if not generating and not self.requests and not self.miss_queue and self.miss_flit is None \
                    and not self.rsp_events and not self.open_lines and not self.waiting:
                break
            step += 1
            if step in resets:
                await self.reset(self.rng.randrange(1, 5))
                # a MISS in the first cycle after reset
                self.new_request()
            self.background(generating)
            self.drive(accepting=generating)
            await Timer(1, unit="ns")
            sampled = dict(
                miss_valid=int(dut.s_miss_valid.value), miss_ready=int(dut.s_miss_ready.value),
                req_valid=int(dut.m_req_valid.value), req_ready=int(dut.m_req_ready.value),
                req_flit=int(dut.m_req_flit.value),
                rsp_valid=int(dut.m_rsp_valid.value), rsp_ready=int(dut.m_rsp_ready.value),
                rsp_flit=int(dut.m_rsp_flit.value),
                dat_valid=int(dut.m_dat_valid.value), dat_ready=int(dut.m_dat_ready.value),
                dat_flit=int(dut.m_dat_flit.value),
                fwd_valid=int(dut.fwd_valid.value), fwd_ready=int(dut.fwd_ready.value),
                fwd_page=int(dut.fwd_page.value))
            await RisingEdge(dut.clk)
            self.count_credits([e[1] for e in self.rsp_now])
            self.after_edge(sampled)
            await FallingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < WATCHDOG_CYCLES, f"watchdog: {len(self.requests)} requests open {self.stats}"
            assert self.miss_wait_cycles < 3000, "MISS held too long"
        assert self.outstanding_reads == [0, 0]


@cocotb.test()
async def random_traffic(dut):
    """Random misses and merges with moves, nacks, read errors, backpressure and resets."""
    bench = Bench(dut, 31)
    await bench.start()
    await bench.run(8000, resets=(3000, 5500))
    s = bench.stats
    dut._log.info("%s", s)
    assert s["fills"] > 100 and s["nacks"] > 10 and s["retries"] > 5 and s["merged_in_fill"] > 20
    assert s["moves"] > 5 and s["errors"] > 0 and s["miss_waits"] > 0


@cocotb.test()
async def heavy_merging(dut):
    """Few lines and many requests, so entries fill up with merges and late merges retry."""
    bench = Bench(dut, 32, nack_rate=0.3, move_rate=0.0, error_rate=0.0)
    bench.lines = bench.lines[:4]
    await bench.start()
    await bench.run(4000)
    s = bench.stats
    dut._log.info("%s", s)
    assert s["merged_in_fill"] > 50 and s["retries"] > 20


@cocotb.test()
async def full_mshr(dut):
    """More lines than entries, with slow memory, so misses wait for a free entry."""
    bench = Bench(dut, 33, nack_rate=0.05, move_rate=0.01, error_rate=0.02)
    extra = []
    while len(extra) < 40:
        page = (bench.rng.getrandbits(PAGE_W - bench.bank_w) << bench.bank_w) | bench.bank_id
        line = (page << LINE_IN_PAGE_W) | bench.rng.randrange(64)
        if line not in bench.lines:
            extra.append(line)
            bench.pages.append(page)
            bench.memory[line] = bench.rng.getrandbits(LINE_BITS)
    bench.lines = extra
    bench.pages = sorted(set(bench.pages))
    await bench.start()
    await bench.run(5000)
    s = bench.stats
    dut._log.info("%s", s)
    assert s["fills"] > 100 and s["miss_waits"] > 10 and s["full_waits"] > 10
