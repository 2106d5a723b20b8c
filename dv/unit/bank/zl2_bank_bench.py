"""Ring-side models around one zl2_bank: agents with their L1s, the OS home's MSHR and the bridges.

Every flit the bank injects is taken by a model, and every flit the models
send comes back through the two ejection ports. Line values and core states
are checked by the transaction-level reference model in dv/model.
"""

import os
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from model.coherence import (I, M, RD_SHARED, RD_UNIQUE, UPGRADE, WRITEBACK, W, ReferenceModel)
from model.geometry import Geometry
from zl2_bank_flits import (
    AUX_ERR_BIT, CREDIT_MEM_RD, CREDIT_REQ, CREDIT_SNP, FILL_ERR_BIT, FILL_MERGE_COUNT_LSB, FILL_MERGE_ENTRY_W,
    FILL_MERGE_LSB, FILL_MSHR_LSB, LANE_DAT, LANE_REQ, LANE_RSP, OP_COMP_ACK, OP_CREDIT, OP_FILL,
    OP_FILL_ACK, OP_FILL_NACK, OP_GRANT, OP_MEM_DATA, OP_MEM_RD, OP_MEM_WR, OP_MERGE, OP_MISS, OP_RD_DATA, OP_REMAP_FILL,
    OP_REMAP_LOOKUP, OP_RETRY, OP_SNP_ACK, OP_SNP_DATA, OP_SNP_DOWN, OP_SNP_INV, OP_WB_ACK,
    OP_WB_DATA, OP_WB_GO, OP_WR_ACK, Flits, LineAssembler)

CLOCK_NS = 10
IDS = 16
AGENT_CREDITS = 2
MSHR_ENTRIES = 16
MERGE_MAX = 4
LANES = ("req", "snp", "rsp", "dat", "mig")


class BenchError(AssertionError):
    pass


def check(condition, message):
    if not condition:
        raise BenchError(message)


class Knobs:
    """Traffic and backpressure settings of one test."""

    def __init__(self, **values):
        self.issue_rate = 0.3
        self.ready_rate = 0.8
        self.eject_rate = 0.9
        self.snoop_delay = (1, 12)
        self.ack_delay = (0, 6)
        self.memory_delay = (4, 30)
        self.write_ack_delay = (2, 20)
        self.credit_delay = (0, 4)
        self.upgrade_rate = 0.5
        self.writeback_rate = 0.3
        self.drop_rate = 0.1
        self.store_rate = 0.7
        self.lookup_rate = 0.0
        self.stale_rate = 0.0
        self.swap_beats = True
        self.fill_error_lines = set()
        self.cores = None
        # Requests, credits, answers and acks of an agent take its ring trip (snoops do not)
        self.ring_trips = False
        for name, value in values.items():
            if not hasattr(self, name):
                raise ValueError(f"unknown knob {name}")
            setattr(self, name, value)


class Agent:
    """One cluster agent with the L1s of its two cores."""

    def __init__(self, bench, cluster):
        self.bench = bench
        self.cluster = cluster
        self.ep = bench.flits.agent_ep(cluster)
        self.cores = (2 * cluster, 2 * cluster + 1)
        self.trip = 0
        if bench.knobs.ring_trips:
            # Hops plus the injection queue, and one cycle in the agent
            geometry = bench.geometry
            self.trip = geometry.hops(geometry.cluster_stop(cluster), geometry.bank_stop(bench.bank)) + 2
        self.clear()

    def clear(self):
        self.credits = AGENT_CREDITS
        self.free_ids = {core: list(range(IDS)) for core in self.cores}
        self.requests = {}
        self.send_queue = deque()
        self.snoop_held = False
        self.open_acks = set()
        self.lookups = {}

    def deliver(self, function, *args):
        """A flit between this agent and the bank, after its ring trip."""
        if self.trip:
            self.bench.later(self.trip, function, *args)
        else:
            function(*args)

    def busy_lines(self, core):
        return {line for (c, _), request in self.requests.items() if c == core
                for line in (request["line"],)}

    def new_request(self, core, op, line):
        ident = self.free_ids[core].pop(0)
        self.bench.model.issue(core, ident, op, line)
        request = {"op": op, "line": line, "issued": self.bench.cycle}
        self.requests[(core, ident)] = request
        self.send_queue.append((core, ident))
        return ident

    def send(self):
        """Inject at most one request per cycle, each under a credit."""
        if not self.send_queue or self.credits == 0:
            return
        core, ident = self.send_queue[0]
        if core is None:
            due = self.lookups[ident]["due"]
            if due > self.bench.cycle:
                return
            self.send_queue.popleft()
            self.credits -= 1
            page = self.lookups[ident]["page"]
            self.bench.to_bank_ctrl(self.bench.flits.ctrl(
                lane=LANE_REQ, dst=self.bench.bank_ep, src=self.ep, op=OP_REMAP_LOOKUP,
                core=self.cores[0], txn=ident, addr=page << 6, cpn=page))
            return
        request = self.requests[(core, ident)]
        if request.get("due", 0) > self.bench.cycle:
            return
        self.send_queue.popleft()
        self.credits -= 1
        line = request["line"]
        self.bench.model.accepted(core, ident)
        cpn = self.bench.request_frame(line)
        if self.bench.rng.random() < self.bench.knobs.stale_rate:
            # A stale remap entry names another bank, so the request is forwarded back here
            cpn ^= 1
        flit = self.bench.flits.ctrl(lane=LANE_REQ, dst=self.bench.bank_ep, src=self.ep, op=request["op"], core=core,
                                     txn=ident, addr=line, cpn=cpn)
        self.deliver(self.bench.to_bank_ctrl, flit)

    def finish(self, core, ident):
        del self.requests[(core, ident)]
        self.free_ids[core].append(ident)

    def receive(self, fields, line_bytes=None):
        bench = self.bench
        model = bench.model
        op = fields["op"]
        core = fields["core"]
        check(core in self.cores, f"{fields} sent to agent {self.cluster}")
        if op == OP_CREDIT:
            raise BenchError("agents take no credits from a bank here")
        if op == OP_REMAP_FILL:
            lookup = self.lookups.pop(fields["txn"], None)
            check(lookup is not None, f"remap fill without a lookup: {fields}")
            check(fields["cpn"] == lookup["page"], f"remap fill of page {lookup['page']:#x} "
                  f"gives frame {fields['cpn']:#x}, expected identity")
            bench.lookups_done += 1
            return
        ident = fields["txn"]
        request = self.requests.get((core, ident))
        check(request is not None, f"answer to core {core} tag {ident} with nothing outstanding: {fields}")
        line = request["line"]
        check(fields["addr"] == line, f"answer for {fields['addr']:#x} to a request of {line:#x}")
        err = bool((fields["aux"] >> AUX_ERR_BIT) & 1)
        if err:
            check(line in bench.error_lines, f"error flag on line {line << 6:#x} without an injected error")
            model_request = model.requests.get((core, ident))
            if model_request is not None:
                model_request.read_error = True
        if op == OP_RETRY:
            bench.retries += 1
            request["due"] = bench.cycle + bench.rng.randint(4, 24)
            self.send_queue.append((core, ident))
            return
        if op == OP_RD_DATA:
            if err:
                # An error answer grants nothing, whatever its state field says
                bench.error_answers += 1
                model.requests.pop((core, ident), None)
                model._set_state(core, line, I)
            else:
                if request["op"] == UPGRADE and model.state(core, line) == I:
                    bench.lost_upgrades += 1
                model.grant_begin(core, ident, fields["aux"] & 3, err)
                model.grant_end(core, ident, line_bytes, err)
                bench.record_grant(core, request, err)
            self.finish(core, ident)
            if not err:
                self.after_grant(core, line)
            self.send_ack(core, ident, line)
            return
        if op == OP_GRANT:
            if err:
                bench.error_answers += 1
                model.requests.pop((core, ident), None)
                self.finish(core, ident)
                self.send_ack(core, ident, line)
                return
            model.upgrade_begin(core, ident, err)
            model.upgrade_end(core, ident)
            bench.record_grant(core, request, err)
            self.finish(core, ident)
            self.after_grant(core, line)
            self.send_ack(core, ident, line)
            return
        if op == OP_WB_GO:
            model.writeback_go(core, ident)
            data = model.value(line)
            model.writeback_data(core, ident, data)
            self.finish(core, ident)
            bench.to_bank_line(data, lane=LANE_DAT, dst=bench.bank_ep, src=self.ep, op=OP_WB_DATA,
                               core=core, txn=ident, addr=line, cpn=line >> 6)
            return
        if op == OP_WB_ACK:
            if err:
                bench.error_answers += 1
                model.requests.pop((core, ident), None)
                model._set_state(core, line, I)
            else:
                model.writeback_ack(core, ident)
            self.finish(core, ident)
            return
        raise BenchError(f"agent {self.cluster} got unexpected {fields}")

    def after_grant(self, core, line):
        bench = self.bench
        if bench.model.state(core, line) == M and bench.rng.random() < bench.knobs.store_rate:
            bench.model.store(core, line, bench.random_line())

    def send_ack(self, core, ident, line):
        self.open_acks.add((core, line))
        delay = self.bench.rng.randint(*self.bench.knobs.ack_delay) + self.trip
        self.bench.later(delay, self.ack_sent, core, ident, line)

    def ack_sent(self, core, ident, line):
        self.open_acks.discard((core, line))
        self.bench.to_bank_ctrl(self.bench.flits.ctrl(
            lane=LANE_RSP, dst=self.bench.bank_ep, src=self.ep, op=OP_COMP_ACK, core=core,
            txn=ident, addr=line, cpn=line >> 6))

    def snoop(self, fields):
        bench = self.bench
        check(not self.snoop_held, f"snoop to agent {self.cluster} beyond its credit: {fields}")
        self.snoop_held = True
        core = fields["core"]
        line = fields["addr"]
        check(core in self.cores, f"snoop for core {core} sent to agent {self.cluster}")
        check((core, line) not in self.open_acks,
              f"snoop of line {line << 6:#x} to core {core} before its completion ack")
        operation = 0 if fields["op"] == OP_SNP_INV else 1
        previous = bench.model.snoop(core, operation, line)
        bench.snoops += 1
        bench.snooped.append(line)
        bench.snoop_log.append((core, fields["op"], line))
        if fields["txn"] & 0x10:
            bench.evict_snoops += 1
        delay = bench.rng.randint(*bench.knobs.snoop_delay)
        dirty = previous in (M, W)
        data = bench.model.value(line) if dirty else None
        bench.later(delay, self.snoop_answer, core, fields["txn"], line, data)

    def snoop_answer(self, core, txn, line, data):
        bench = self.bench
        if data is None:
            bench.to_bank_ctrl(bench.flits.ctrl(lane=LANE_RSP, dst=bench.bank_ep, src=self.ep,
                                                op=OP_SNP_ACK, core=core, txn=txn, addr=line))
        else:
            bench.snoop_data += 1
            bench.to_bank_line(data, lane=LANE_DAT, dst=bench.bank_ep, src=self.ep, op=OP_SNP_DATA,
                               core=core, txn=txn, addr=line)
        self.snoop_held = False
        bench.later(bench.rng.randint(*bench.knobs.credit_delay), self.snoop_credit)

    def snoop_credit(self):
        self.bench.to_bank_ctrl(self.bench.flits.ctrl(
            lane=LANE_RSP, dst=self.bench.bank_ep, src=self.ep, op=OP_CREDIT,
            aux=CREDIT_SNP))

    def credit(self):
        check(self.credits < AGENT_CREDITS, f"agent {self.cluster} got a credit it never spent")
        self.credits += 1

    def pick_work(self):
        """One core action: a request, or a store, drop or writeback done locally."""
        bench = self.bench
        rng = bench.rng
        knobs = bench.knobs
        cores = [c for c in self.cores if knobs.cores is None or c in knobs.cores]
        if not cores or len(self.send_queue) > 2:
            return
        if knobs.lookup_rate and rng.random() < knobs.lookup_rate:
            ident = 0x80 | rng.randrange(64)
            if ident not in self.lookups:
                page = rng.choice(bench.pool) >> 6
                self.lookups[ident] = {"page": page, "due": bench.cycle}
                self.send_queue.append((None, ident))
            return
        core = rng.choice(cores)
        if not self.free_ids[core]:
            return
        line = rng.choice(bench.pool)
        if line in self.busy_lines(core):
            return
        model = bench.model
        state = model.state(core, line)
        if state == I:
            op = RD_SHARED if rng.random() < 0.6 else RD_UNIQUE
            self.new_request(core, op, line)
        elif state == "S":
            if rng.random() < knobs.drop_rate:
                model.drop(core, line)
            elif rng.random() < knobs.upgrade_rate:
                self.new_request(core, UPGRADE, line)
        elif state == "E":
            if rng.random() < knobs.drop_rate:
                model.drop(core, line)
            elif rng.random() < knobs.store_rate:
                model.store(core, line, bench.random_line())
        elif state == M:
            if rng.random() < knobs.writeback_rate:
                self.new_request(core, WRITEBACK, line)
            elif rng.random() < knobs.store_rate:
                model.store(core, line, bench.random_line())


class Home:
    """The MSHR of an OS home bank, by default the bank itself (identity pages)."""

    def __init__(self, bench, bank=None):
        self.bench = bench
        self.ep = bench.flits.bank_ep(bench.bank if bank is None else bank)
        self.clear()

    def clear(self):
        self.entries = {}
        self.credit_owed = {}
        self.free = list(range(MSHR_ENTRIES))
        self.waiting = deque()
        self.fill_credit = 1
        self.fill_queue = deque()
        self.fill_acks = 0
        self.fill_nacks = 0
        self.merges = 0
        self.merge_retries = 0
        self.misses_taken = 0
        self.fill_served = 0
        self.hold_fills = False

    def request(self, fields, credit=True):
        bench = self.bench
        if fields["op"] == OP_MERGE:
            entry = self.entries.get(fields["addr"])
            if entry is None or entry["sent"] or len(entry["merged"]) >= MERGE_MAX:
                self.merge_retries += 1
                cluster = fields["core"] // 2
                bench.to_bank_agent_rsp(cluster, fields, OP_RETRY)
            else:
                self.merges += 1
                entry["merged"].append((fields["aux"] & 3, fields["core"], fields["txn"] & 15))
            if credit:
                self.return_credit()
            return
        check(fields["op"] == OP_MISS, f"home got {fields}")
        self.misses_taken += 1
        self.credit_owed[fields["addr"]] = credit
        check(fields["addr"] not in self.entries or self.entries[fields["addr"]]["sent"],
              f"second MISS for line {fields['addr'] << 6:#x} while its entry is open")
        self.waiting.append(fields)

    def return_credit(self):
        bench = self.bench
        bench.later(bench.rng.randint(*bench.knobs.credit_delay), bench.to_bank_ctrl,
                    bench.flits.ctrl(lane=LANE_RSP, dst=bench.bank_ep, src=self.ep,
                                     op=OP_CREDIT, aux=CREDIT_REQ))

    def tick(self):
        bench = self.bench
        while self.waiting and self.free:
            fields = self.waiting[0]
            if fields["addr"] in self.entries:
                break
            self.waiting.popleft()
            index = self.free.pop(0)
            self.entries[fields["addr"]] = {"index": index, "first": fields, "merged": [],
                                           "sent": False, "due": bench.cycle
                                           + bench.rng.randint(*bench.knobs.memory_delay)}
            if self.credit_owed.pop(fields["addr"], True):
                self.return_credit()
        for line, entry in self.entries.items():
            if not entry["sent"] and not entry.get("queued") and entry["due"] <= bench.cycle:
                entry["queued"] = True
                self.fill_queue.append(line)
        if self.fill_queue and self.fill_credit and not self.hold_fills:
            self.send_fill(self.fill_queue.popleft())

    def send_fill(self, line):
        bench = self.bench
        entry = self.entries[line]
        first = entry["first"]
        error = line in bench.knobs.fill_error_lines
        bench.model.axi_read(line, error)
        data = bench.memory_line(line)
        aux = (first["aux"] & 3) | (int(error) << FILL_ERR_BIT) | (entry["index"] << FILL_MSHR_LSB)
        aux |= len(entry["merged"]) << FILL_MERGE_COUNT_LSB
        for position, (kind, core, ident) in enumerate(entry["merged"]):
            aux |= ((kind << 8) | (core << 4) | ident) << (FILL_MERGE_LSB + position * FILL_MERGE_ENTRY_W)
        entry["sent"] = True
        self.fill_credit -= 1
        bench.fills += 1
        bench.to_bank_line(data, lane=LANE_DAT, dst=bench.bank_ep, src=self.ep, op=OP_FILL,
                           core=first["core"], txn=first["txn"], addr=line, cpn=first["cpn"], aux=aux)

    def response(self, fields):
        check(self.fill_credit == 0, f"fill answer without a fill in flight: {fields}")
        self.fill_credit = 1
        line = fields["addr"]
        entry = self.entries.get(line)
        check(entry is not None and entry["sent"], f"{fields} for line with no fill sent")
        check(fields["txn"] == entry["index"], f"fill answer names MSHR {fields['txn']}, "
              f"expected {entry['index']}")
        if fields["op"] == OP_FILL_ACK:
            self.fill_acks += 1
            if line not in self.bench.knobs.fill_error_lines:
                self.fill_served += 1 + len(entry["merged"])
            del self.entries[line]
            self.free.append(entry["index"])
        else:
            self.fill_nacks += 1
            entry["sent"] = False
            entry["queued"] = False
            entry["due"] = self.bench.cycle + 4


class OwnHome:
    """The bank's own MSHR seen from the stop's bypass: fills and their answers are counted, held or refused."""

    def __init__(self, bench):
        self.bench = bench
        self.clear()

    def clear(self):
        self.fills = {}
        self.held = []
        self.refuse = {}
        self.hold_fills = False
        self.fill_acks = 0
        self.fill_nacks = 0
        self.merges = 0
        self.misses_taken = 0
        self.fill_served = 0

    def fill(self, flit, fields):
        """A FILL beat on its way back into the bank. Returns the flit to pass on, or None to hold it."""
        line = fields["addr"]
        merged = (fields["aux"] >> FILL_MERGE_COUNT_LSB) & 7
        self.fills[line] = {"merged": merged, "error": bool(fields["aux"] >> FILL_ERR_BIT & 1)}
        if self.hold_fills:
            self.held.append(flit)
            return None
        if self.refuse.get(line, 0) > 0:
            # Another transaction than the record holds, so the bank must refuse the fill
            fields = dict(fields, txn=fields["txn"] ^ 1)
            payload = fields.pop("payload")
            if fields["beat"] == self.bench.flits.beats - 1:
                self.refuse[line] -= 1
            return self.bench.flits.data(payload=payload, **fields)
        return flit

    def release(self):
        self.hold_fills = False
        self.bench.data_queue.extend(self.held)
        self.held = []

    def answer(self, fields):
        line = fields["addr"]
        if fields["op"] == OP_FILL_NACK:
            self.fill_nacks += 1
            return
        self.fill_acks += 1
        self.misses_taken += 1
        fill = self.fills.pop(line, {"merged": 0, "error": False})
        self.merges += fill["merged"]
        if not fill["error"] and line not in self.bench.knobs.fill_error_lines:
            self.fill_served += 1 + fill["merged"]

    def holds(self, line):
        return any(self.bench.flits.data_fields(flit)["addr"] == line for flit in self.held)


class Bridges:
    """Both memory bridges: line writes land in memory, WR_ACK returns the credit."""

    def __init__(self, bench):
        self.bench = bench
        self.assembler = LineAssembler(bench.flits)
        self.clear()

    def clear(self):
        self.assembler.partial.clear()
        self.outstanding = [0, 0]
        self.reads = [0, 0]
        self.writes = 0
        self.hold_acks = False
        self.held = deque()

    def receive(self, fields, bridge):
        bench = self.bench
        check(fields["op"] == OP_MEM_WR, f"bridge {bridge} got {fields}")
        line = fields["addr"]
        check((line >> 6) & 1 == bridge, f"line {line << 6:#x} written through bridge {bridge}")
        data = self.assembler.add((bridge, fields["txn"]), fields)
        if data is None:
            return
        check(self.outstanding[bridge] == 0, f"second write to bridge {bridge} without its WR_ACK")
        self.outstanding[bridge] += 1
        # A maintenance write (aux[0]) of a clean leaves the L1 copies in place,
        # and a poisoned line is written as it is
        maint_write = bool(fields["aux"] & 1)
        bench.write_log.append((line, data, maint_write, dict(bench.model.holders(line))))
        if not maint_write:
            bench.model.axi_write_address(line)
        if line not in bench.raw_write_lines:
            bench.model.axi_write(line, data)
        bench.memory[line] = data
        if not maint_write:
            bench.model.axi_write_response(line)
        self.writes += 1
        self.held.append((bridge, fields))

    def read(self, fields, bridge):
        """A memory read from the bank's own MSHR: credit back once issued, data later."""
        bench = self.bench
        check(fields["op"] == OP_MEM_RD, f"bridge {bridge} got {fields}")
        line = fields["addr"]
        check((line >> 6) & 1 == bridge, f"line {line << 6:#x} read through bridge {bridge}")
        self.reads[bridge] += 1
        check(self.reads[bridge] <= 4, f"more than four reads outstanding at bridge {bridge}")
        error = line in bench.knobs.fill_error_lines
        bench.later(bench.rng.randint(1, 4), self.read_credit, bridge)
        bench.later(bench.rng.randint(*bench.knobs.memory_delay), self.read_data, bridge, fields, error)

    def read_credit(self, bridge):
        bench = self.bench
        self.reads[bridge] -= 1
        bench.to_bank_ctrl(bench.flits.ctrl(lane=LANE_RSP, dst=bench.bank_ep,
                                            src=bench.flits.bridge_ep(bridge), op=OP_CREDIT,
                                            aux=CREDIT_MEM_RD))

    def read_data(self, bridge, fields, error):
        bench = self.bench
        line = fields["addr"]
        bench.model.axi_read(line, error)
        bench.to_bank_line(bench.memory_line(line), lane=LANE_DAT, dst=bench.bank_ep,
                           src=bench.flits.bridge_ep(bridge), op=OP_MEM_DATA, txn=fields["txn"],
                           addr=line, aux=int(error))

    def tick(self):
        while self.held and not self.hold_acks:
            bridge, fields = self.held.popleft()
            bench = self.bench
            bench.later(bench.rng.randint(*bench.knobs.write_ack_delay), self.ack, bridge, fields)

    def ack(self, bridge, fields):
        bench = self.bench
        self.outstanding[bridge] -= 1
        error = fields["addr"] in bench.write_error_lines
        bench.to_bank_ctrl(bench.flits.ctrl(lane=LANE_RSP, dst=bench.bank_ep,
                                            src=bench.flits.bridge_ep(bridge), op=OP_WR_ACK,
                                            txn=fields["txn"], addr=fields["addr"],
                                            aux=int(error) << AUX_ERR_BIT))


class BankBench:
    def __init__(self, dut, seed, knobs=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.knobs = knobs or Knobs()
        self.num_banks = int(os.environ["ZL2_NUM_BANKS"])
        self.bank_bytes = int(os.environ["ZL2_BANK_BYTES"])
        self.ring_data_w = int(os.environ["ZL2_RING_DATA_W"])
        self.bank = int(os.environ["ZL2_BANK_ID"])
        dut.bank_id.value = self.bank
        self.geometry = Geometry(self.num_banks, self.bank_bytes, self.ring_data_w)
        self.flits = Flits(self.num_banks, self.ring_data_w)
        self.bank_ep = self.flits.bank_ep(self.bank)
        self.memory = {}
        self.model = ReferenceModel(self.geometry, self.memory_read, log=dut._log)
        self.agents = [Agent(self, c) for c in range(self.num_banks // 2)]
        self.home = OwnHome(self)
        self.bridges = Bridges(self)
        self.data_assembler = LineAssembler(self.flits)
        self.cycle = 0
        self.events = []
        self.ctrl_queue = deque()
        self.data_queue = deque()
        self.in_reset = True
        self.traffic = False
        self.pool = []
        self.error_lines = set()
        self.errors_seen = []
        self.error_records = []
        self.latencies = []
        self.grant_times = []
        self.request_starts = {}
        self.retries = 0
        self.lost_upgrades = 0
        self.evict_snoops = 0
        self.snooped = []
        self.snoop_log = []
        self.write_log = []
        self.raw_write_lines = set()
        self.write_error_lines = set()
        self.other_bank_flits = []
        self.allow_other_banks = False
        self.accesses = []
        self.snoops = 0
        self.snoop_data = 0
        self.fills = 0
        self.error_answers = 0
        self.lookups_done = 0
        self.local_grants = 0
        self.remote_grants = 0
        self.ready_override = None
        self.held_lanes = set()
        self.page_offset = 0
        self.first_request_cycle = None
        self.request_eject_cycle = None
        self.trace = bool(os.environ.get("ZL2_TRACE"))

    # Memory

    def memory_line(self, line):
        if line not in self.memory:
            self.memory[line] = bytes(random.Random(line * 7919 + 17).getrandbits(8) for _ in range(64))
        return self.memory[line]

    def memory_read(self, address, length):
        return self.memory_line(address >> 6)[:length]

    def random_line(self):
        return bytes(self.rng.getrandbits(8) for _ in range(64))

    # Address pool: lines of this bank's identity pages

    def request_frame(self, line):
        """Frame an agent names in a request for this line."""
        return line >> 6

    def pages(self, count, page_set=0):
        """Pages homed and living in this bank, all in one page set."""
        base = self.bank | (page_set << self.geometry.bank_bits)
        step = self.num_banks * self.geometry.page_sets
        return [base + step * (index * 37 + 3 + self.page_offset) for index in range(count)]

    def set_pool(self, pages, lines_per_page):
        self.pool = [(page << 6) | offset for page in pages for offset in range(lines_per_page)]

    # Scheduling

    def later(self, delay, function, *args):
        self.events.append((self.cycle + delay, function, args))

    def to_bank_ctrl(self, flit):
        self.ctrl_queue.append(flit)

    def to_bank_line(self, data, **fields):
        flits = self.flits.line_flits(data, **fields)
        if self.knobs.swap_beats and len(flits) > 1 and self.rng.random() < 0.5:
            flits.reverse()
        self.data_queue.extend(flits)

    def to_bank_agent_rsp(self, cluster, fields, op):
        """A message to an agent on behalf of the home (RETRY of a late merge)."""
        agent = self.agents[cluster]
        self.later(1, agent.receive, {"op": op, "core": fields["core"], "txn": fields["txn"],
                                      "addr": fields["addr"], "aux": 0})

    def record_grant(self, core, request, err):
        self.latencies.append(self.cycle - request["issued"])
        self.grant_times.append(self.cycle)
        if not err:
            if self.geometry.is_local(core, self.bank):
                self.local_grants += 1
            else:
                self.remote_grants += 1

    # Clock and reset

    async def start(self, reset_cycles=5):
        dut = self.dut
        from cocotb import start_soon
        start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)
            self.check_reset_outputs()
        dut.rst_n.value = 1
        self.in_reset = False

    def idle_inputs(self):
        dut = self.dut
        dut.s_ring_ctrl_valid.value = 0
        dut.s_ring_ctrl_flit.value = 0
        dut.s_ring_data_valid.value = 0
        dut.s_ring_data_flit.value = 0
        for lane in LANES:
            getattr(dut, f"m_ring_{lane}_ready").value = 0
        dut.s_sb_valid.value = 0
        dut.s_sb_write.value = 0
        dut.s_sb_addr.value = 0
        dut.s_sb_wdata.value = 0
        dut.cfg_ctrl.value = 0xE | 0x8
        dut.cfg_thresh.value = 0
        dut.cfg_rate_cap.value = 256
        # No arbiter, proximity table or register block here: a trigger's swap
        # never gets its permit, and no pin or page query arrives
        for name in ("arb_rsp_valid", "arb_rsp_ok", "load_vector", "prox_rsp_valid", "prox_rsp_entry",
                     "s_pin_valid", "s_pin_unpin", "s_pin_page", "s_pin_bank", "s_query_valid",
                     "s_query_page", "s_maint_valid", "s_maint_op", "s_maint_setway", "s_maint_addr",
                     "s_maint_set", "s_maint_way"):
            getattr(dut, name).value = 0

    def check_reset_outputs(self):
        for lane in LANES:
            check(int(getattr(self.dut, f"m_ring_{lane}_valid").value) == 0,
                  f"{lane} injection valid during reset")

    async def reset_mid_traffic(self, cycles=6):
        """A clk reset: every model forgets its state, memory keeps what was written."""
        dut = self.dut
        dut.rst_n.value = 0
        self.in_reset = True
        self.idle_inputs()
        self.events.clear()
        self.ctrl_queue.clear()
        self.data_queue.clear()
        for agent in self.agents:
            agent.clear()
        self.home.clear()
        self.bridges.clear()
        self.data_assembler.partial.clear()
        self.model.reset()
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.check_reset_outputs()
        dut.rst_n.value = 1
        self.in_reset = False

    async def wait_init(self, limit=5000):
        for _ in range(limit):
            await self.step()
            if int(self.dut.init_done.value):
                return
        raise BenchError("init_done never rose")

    # One cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.model.cycle = self.cycle

        # Injection lanes
        for lane in LANES:
            ready = self.rng.random() < self.knobs.ready_rate
            if self.ready_override is not None:
                ready = self.ready_override
            if lane in self.held_lanes:
                ready = False
            getattr(dut, f"m_ring_{lane}_ready").value = int(ready)
            if ready and int(getattr(dut, f"m_ring_{lane}_valid").value):
                check(lane != "mig", "migration lane used")
                flit = getattr(dut, f"m_ring_{lane}_flit").value.to_unsigned()
                self.injected(lane, flit)

        if int(dut.m_err_valid.value):
            self.errors_seen.append((self.cycle, int(dut.m_err_cause.value), int(dut.m_err_addr.value)))
            self.error_records.append((self.cycle, int(dut.m_err_causes.value), int(dut.m_err_count.value)))
        if int(dut.m_acc_valid.value):
            self.accesses.append((int(dut.m_acc_cpn.value), int(dut.m_acc_core.value),
                                  int(dut.m_acc_hit.value)))

        # Events due now
        due = [event for event in self.events if event[0] <= self.cycle]
        if due:
            self.events = [event for event in self.events if event[0] > self.cycle]
            for _, function, args in due:
                function(*args)

        # Models. Agents hold their requests until the bank has finished its sweep.
        init_done = int(dut.init_done.value)
        if self.traffic and init_done:
            for agent in self.agents:
                if self.rng.random() < self.knobs.issue_rate:
                    agent.pick_work()
        if init_done:
            if self.first_request_cycle is None and any(a.send_queue for a in self.agents):
                self.first_request_cycle = self.cycle
            for agent in self.agents:
                agent.send()
        self.bridges.tick()

        # Ejection
        self.eject(self.ctrl_queue, dut.s_ring_ctrl_valid, dut.s_ring_ctrl_flit, self.flits.cf_w)
        self.eject(self.data_queue, dut.s_ring_data_valid, dut.s_ring_data_flit, self.flits.df_w)

    def eject(self, queue, valid_signal, flit_signal, width):
        valid = 0
        word = 0
        for port in range(2):
            if queue and self.rng.random() < self.knobs.eject_rate:
                flit = queue.popleft()
                if width == self.flits.cf_w and flit >> (width - 2) == LANE_REQ:
                    self.request_eject_cycle = self.cycle
                word |= flit << (port * width)
                valid |= 1 << port
        valid_signal.value = valid
        flit_signal.value = word

    # Flits from the bank

    def injected(self, lane, flit):
        flits = self.flits
        if lane == "dat":
            fields = flits.data_fields(flit)
            check(fields["lane"] == LANE_DAT, f"data lane flit with lane {fields['lane']}")
        else:
            fields = flits.ctrl_fields(flit)
        if self.trace:
            shown = {k: (hex(v) if k == "addr" else v) for k, v in fields.items() if k != "payload"}
            self.dut._log.info(f"cycle {self.cycle} {lane} {shown}")
        if lane != "dat":
            expected = {"req": 0, "snp": 1, "rsp": 2}[lane]
            check(fields["lane"] == expected, f"{lane} flit with lane field {fields['lane']}")
        check(fields["src"] == self.bank_ep, f"{lane} flit with source {fields['src']}")
        kind, index = flits.endpoint(fields["dst"])
        if kind == "bank" and index != self.bank and self.allow_other_banks:
            self.other_bank_flits.append((lane, fields))
            return
        if kind == "bank":
            # The stop's bypass hands the bank its own flits, so its own MSHR serves the misses
            check(index == self.bank, f"flit to bank {index}: {fields}")
            check(fields["op"] not in (OP_MISS, OP_MERGE), f"MISS or MERGE on the ring to the own MSHR: {fields}")
            if lane == "dat":
                if fields["op"] == OP_FILL:
                    if fields["beat"] == 0:
                        self.fills += 1
                    flit = self.home.fill(flit, fields)
                if flit is not None:
                    self.data_queue.append(flit)
            elif fields["op"] == OP_CREDIT:
                self.later(self.rng.randint(*self.knobs.credit_delay), self.to_bank_ctrl, flit)
            else:
                if fields["op"] in (OP_FILL_ACK, OP_FILL_NACK):
                    self.home.answer(fields)
                self.ctrl_queue.append(flit)
            return
        if kind == "bridge":
            if lane == "req":
                self.bridges.read(fields, index)
                return
            check(lane == "dat", f"{lane} flit to a bridge: {fields}")
            self.bridges.receive(fields, index)
            return
        agent = self.agents[index]
        if lane == "snp":
            check(fields["op"] in (OP_SNP_INV, OP_SNP_DOWN), f"snoop lane carries {fields}")
            agent.snoop(fields)
        elif lane == "rsp":
            if fields["op"] == OP_CREDIT:
                check(fields["aux"] & 7 == CREDIT_REQ, f"credit of class {fields['aux'] & 7} to an agent")
                agent.deliver(agent.credit)
            else:
                check(fields["op"] in (OP_GRANT, OP_WB_GO, OP_WB_ACK, OP_RETRY, OP_REMAP_FILL),
                      f"response lane carries {fields}")
                agent.deliver(agent.receive, fields)
        elif lane == "dat":
            check(fields["op"] == OP_RD_DATA, f"data lane to an agent carries {fields}")
            data = self.data_assembler.add((fields["core"], fields["txn"]), fields)
            if data is not None:
                agent.deliver(agent.receive, fields, data)
        else:
            raise BenchError(f"request lane flit to an agent: {fields}")

    # Running

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        """Stop new work and wait until every request and message has finished."""
        self.traffic = False
        for _ in range(limit):
            await self.step()
            busy = (self.model.requests or self.events or self.ctrl_queue or self.data_queue
                    or any(agent.send_queue or agent.lookups for agent in self.agents)
                    or self.home.held or self.bridges.held)
            if not busy:
                for _ in range(30):
                    await self.step()
                return
        pending = ", ".join(f"core {r.core} tag {r.ident} op {r.op} line {r.line << 6:#x} issued {r.issued}"
                            for r in self.model.requests.values())
        raise BenchError(f"watchdog: traffic did not drain in {limit} cycles; pending {pending}; "
                         f"{len(self.home.held)} fills held, {len(self.events)} events")

    async def flush_cores(self, limit=20000):
        """Write back every dirty L1 line and drop the clean ones."""
        for line in list(self.model.states):
            for core, state in list(self.model.states.get(line, {}).items()):
                if state == M:
                    self.agents[core // 2].new_request(core, WRITEBACK, line)
                elif state in ("S", "E"):
                    self.model.drop(core, line)
        await self.drain(limit)

    async def read_back(self, lines, core=0, limit=20000):
        """Read every line once through one core and let the model check its value."""
        agent = self.agents[core // 2]
        for line in lines:
            if self.model.state(core, line) == I:
                agent.new_request(core, RD_SHARED, line)
                await self.drain(limit)
                if self.model.state(core, line) != I:
                    self.model.drop(core, line)

    async def sideband_read(self, word):
        dut = self.dut
        dut.s_sb_valid.value = 1
        dut.s_sb_write.value = 0
        dut.s_sb_addr.value = word
        await self.step()
        dut.s_sb_valid.value = 0
        for _ in range(20):
            if int(dut.m_sb_valid.value):
                value = int(dut.m_sb_rdata.value)
                await self.step()
                return value
            await self.step()
        raise BenchError(f"side-band read of word {word} never answered")
