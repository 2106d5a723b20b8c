"""Cluster and ring models around zl2_agent, advanced one clock cycle at a time."""

import os

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import cocotb
from zl2_agent_model import (
    CREDIT_REQ, CREDIT_SNP, CREDITS_AGENT_BANK, INF, LANE_DAT, LANE_MIG, LANE_REQ, LANE_RSP,
    LANE_SNP, OP_COMP_ACK, OP_CREDIT, OP_GRANT, OP_MAP_ACK, OP_MAP_UPDATE, OP_RD_DATA,
    OP_RD_SHARED, OP_RD_UNIQUE, OP_REMAP_FILL, OP_REMAP_LOOKUP, OP_RETRY, OP_SNP_ACK,
    OP_SNP_DATA, OP_SNP_DOWN, OP_SNP_INV, OP_UPGRADE, OP_WB_ACK, OP_WB_DATA, OP_WB_GO,
    OP_WRITEBACK, STATE_E, STATE_M, STATE_S, Config, RemapView, identity)

CLOCK_NS = 10
BEAT_MASK = (1 << 256) - 1
IDS = 16
FILL_SETTLE = 16
HINT_QUIET = 400
REQUEST_LIMIT = 4000
SNOOP_LIMIT = 2000

RSP_GRANT = 0
RSP_WB_GO = 1
RSP_WB_ACK = 2


class BenchError(AssertionError):
    pass


def check(condition, message):
    if not condition:
        raise BenchError(message)


class Knobs:
    """Traffic mix and backpressure of one test."""

    def __init__(self, **values):
        self.request = 0.3
        self.hint = 0.05
        self.snoop = 0.01
        self.update = 0.004
        self.retry = 0.1
        self.error = 0.05
        self.ready = {"rsp": 0.7, "rdat": 0.7, "snp": 0.7, "req": 0.7, "ring_rsp": 0.7,
                      "dat": 0.7, "mig": 0.7}
        self.bank_delay = (1, 24)
        self.credit_delay = (0, 6)
        self.answer_delay = (0, 8)
        self.eject_slots = (0, 1, 2, 2, 2)
        self.snoop_answer_delay = (0, 8)
        self.reset = 0.0
        self.reset_cycles = (1, 4)
        self.sweep_cycles = (2, 40)
        self.ops = ((OP_RD_SHARED, 4), (OP_RD_UNIQUE, 3), (OP_UPGRADE, 2), (OP_WRITEBACK, 2))
        for name, value in values.items():
            check(hasattr(self, name), f"unknown knob {name}")
            setattr(self, name, value)


class Request:
    def __init__(self, core, ident, op, address):
        self.core = core
        self.ident = ident
        self.op = op
        self.address = address
        self.line = address >> 6
        self.page = address >> 12
        self.state = "present"
        self.accept_cycle = None
        self.window_start = None
        self.attempt = 0
        self.first_seen = {}
        self.sent_cpn = None
        self.responder = None
        self.answer = None
        self.delivered = False
        self.data = None
        self.granted = None
        self.err = 0
        self.arrival = {}
        self.rdat_seen = {}
        self.beats_taken = []
        self.wb_data = None
        self.wb_flits = set()


class Snoop:
    def __init__(self, bank, core, line, txn, op):
        self.bank = bank
        self.core = core
        self.line = line
        self.txn = txn
        self.op = op
        self.sent_cycle = None
        self.delivered = False
        self.taken = None
        self.ident = None
        self.credit_returned = False
        self.answer = None
        self.data = None
        self.data_flits = set()


class AgentBench:
    def __init__(self, dut, rng, knobs=None):
        self.dut = dut
        self.rng = rng
        self.knobs = knobs or Knobs()
        self.cfg = Config(int(os.environ["AGENT_NUM_BANKS"]), int(os.environ["AGENT_RING_DATA_W"]),
                          int(os.environ["AGENT_CLUSTER"]))
        dut.cluster_id.value = self.cfg.cluster
        self.cycle = 0
        self.pages = self._page_pool()
        self.hold_banks = set()
        self.hold_lookups = False
        self.held_fills = []
        self.stats = {"accepted": 0, "completed": 0, "retries": 0, "snoops": 0, "updates": 0,
                      "lookups": 0, "lookups_refused": 0, "fills_dropped": 0, "resets": 0,
                      "remap_hits": 0, "wb_data": 0, "inject_latency": []}
        self.in_reset = 0
        self.sweep = 0
        self.init_done = 0
        self.first_access = False
        self.clear()

    # Set-up

    def _page_pool(self):
        """Three pages per remap cache set, so no core's cache ever evicts."""
        pages = []
        for remap_set in range(16):
            for _ in range(3):
                pages.append((self.rng.getrandbits(28) << 4) | remap_set)
        return pages

    def clear(self):
        self.requests = {}
        self.tails = {}
        self.presenting = None
        self.cluster_ids = {0: set(), 1: set()}
        self.cluster_lines = {0: set(), 1: set()}
        self.credit_used = [0] * self.cfg.num_banks
        self.inbox = []
        self.ctrl_queue = []
        self.data_queue = []
        self.snoop_credit = [1] * self.cfg.num_banks
        self.snoops = []
        self.snoop_ids = {}
        self.srsp_queue = []
        self.srsp_presenting = None
        self.stray_srsp = None
        self.wdat_queue = []
        self.wdat_presenting = None
        self.hint_presenting = None
        self.hints = {}
        self.lookups = {}
        self.lookup_seen = set()
        self.fwd = {}
        self.updates = {}
        self.update_pages = {}
        self.update_delivered = {}
        self.remap = RemapView()
        self.line_values = {}
        self.req_seen = set()
        self.mig_seen = set()
        self.ejected_ctrl = []
        self.ejected_data = []

    async def start(self, cycles):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.drive_idle()
        self.dut.rst_n.value = 0
        self.dut.init_done.value = 0
        self.in_reset = 3
        self.sweep = self.rng.randint(*self.knobs.sweep_cycles)
        self.limit = cycles

    def drive_idle(self):
        dut = self.dut
        for name in ("s_req_valid", "m_rsp_ready", "m_rdat_ready", "m_snp_ready", "s_srsp_valid",
                     "s_wdat_valid", "s_hint_valid", "m_ring_req_ready", "m_ring_rsp_ready",
                     "m_ring_dat_ready", "m_ring_mig_ready"):
            getattr(dut, name).value = 0
        dut.s_ring_ctrl_valid.value = 0
        dut.s_ring_data_valid.value = 0

    # One clock cycle

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        check(self.cycle < self.limit, f"cycle watchdog expired at {self.cycle}")
        self.drive()
        await ReadOnly()
        self.observe()
        if self.running():
            self.bank_work()
            self.progress()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, cycles=2000):
        for _ in range(cycles):
            if condition():
                return
            await self.step()
        check(condition(), f"condition not met within {cycles} cycles")

    def running(self):
        return not self.in_reset and self.init_done

    def start_reset(self):
        self.in_reset = self.rng.randint(*self.knobs.reset_cycles)
        self.stats["resets"] += 1
        self.clear()

    # Inputs

    def drive(self):
        dut = self.dut
        rng = self.rng
        if not self.in_reset and self.init_done and rng.random() < self.knobs.reset:
            self.start_reset()

        if self.in_reset:
            self.in_reset -= 1
            dut.rst_n.value = 0
            dut.init_done.value = rng.getrandbits(1)
            self.init_done = 0
            self.drive_random()
            if not self.in_reset:
                self.sweep = rng.randint(*self.knobs.sweep_cycles)
            return

        dut.rst_n.value = 1
        if not self.init_done:
            if self.sweep:
                self.sweep -= 1
                dut.init_done.value = 0
                self.drive_random_cluster()
                dut.s_ring_ctrl_valid.value = 0
                dut.s_ring_data_valid.value = 0
                return
            # First cycle after the sweep: a request must be taken at once
            self.init_done = 1
            self.first_access = True
        dut.init_done.value = 1

        self.drive_cluster()
        self.drive_ring()

    def drive_random(self):
        self.drive_random_cluster()
        dut = self.dut
        dut.s_ring_ctrl_valid.value = self.rng.getrandbits(2)
        dut.s_ring_ctrl_flit.value = self.rng.getrandbits(2 * self.cfg.ctrl_width)
        dut.s_ring_data_valid.value = self.rng.getrandbits(2)
        dut.s_ring_data_flit.value = self.rng.getrandbits(2 * self.cfg.data_width)
        for name in ("m_ring_req_ready", "m_ring_rsp_ready", "m_ring_dat_ready",
                     "m_ring_mig_ready"):
            getattr(dut, name).value = self.rng.getrandbits(1)

    def drive_random_cluster(self):
        dut = self.dut
        rng = self.rng
        for name in ("s_req_valid", "m_rsp_ready", "m_rdat_ready", "m_snp_ready", "s_srsp_valid",
                     "s_wdat_valid", "s_hint_valid", "s_req_core", "s_srsp_core", "s_wdat_core",
                     "s_wdat_kind", "s_wdat_beat", "s_wdat_last", "s_hint_core"):
            getattr(dut, name).value = rng.getrandbits(1)
        dut.s_req_op.value = rng.getrandbits(2)
        dut.s_req_id.value = rng.getrandbits(4)
        dut.s_req_addr.value = rng.getrandbits(44)
        dut.s_srsp_id.value = rng.getrandbits(8)
        dut.s_wdat_id.value = rng.getrandbits(8)
        dut.s_wdat_data.value = rng.getrandbits(256)
        dut.s_hint_page.value = rng.getrandbits(32)

    def new_request(self, core=None, op=None, page=None, line=None):
        rng = self.rng
        core = rng.getrandbits(1) if core is None else core
        free = [ident for ident in range(IDS) if ident not in self.cluster_ids[core]]
        if not free:
            return None
        if op is None:
            choices = [choice for choice, weight in self.knobs.ops for _ in range(weight)]
            op = rng.choice(choices)
        for _ in range(8):
            chosen_page = rng.choice(self.pages) if page is None else page
            chosen_line = rng.randrange(64) if line is None else line
            address = (chosen_page << 12) | (chosen_line << 6) | rng.getrandbits(6)
            if (address >> 6) not in self.cluster_lines[core]:
                break
        else:
            return None
        request = Request(core, rng.choice(free), op, address)
        self.cluster_ids[core].add(request.ident)
        self.cluster_lines[core].add(request.line)
        return request

    def drive_cluster(self):
        dut = self.dut
        rng = self.rng
        knobs = self.knobs

        if self.presenting is None and (self.first_access or rng.random() < knobs.request):
            self.presenting = self.new_request()
        request = self.presenting
        if request is not None:
            dut.s_req_valid.value = 1
            dut.s_req_core.value = request.core
            dut.s_req_op.value = request.op
            dut.s_req_id.value = request.ident
            dut.s_req_addr.value = request.address
        else:
            dut.s_req_valid.value = 0
            dut.s_req_addr.value = rng.getrandbits(44)

        dut.m_rsp_ready.value = int(rng.random() < knobs.ready["rsp"])
        dut.m_rdat_ready.value = int(rng.random() < knobs.ready["rdat"])
        dut.m_snp_ready.value = int(rng.random() < knobs.ready["snp"])

        # Clean snoop answers
        if self.srsp_presenting is None and self.srsp_queue and self.srsp_queue[0][0] <= self.cycle:
            self.srsp_presenting = self.srsp_queue.pop(0)[1]
        snoop = self.srsp_presenting
        stray = self.stray_srsp if snoop is None else None
        dut.s_srsp_valid.value = int(snoop is not None or stray is not None)
        if snoop is not None:
            dut.s_srsp_core.value = snoop.core
            dut.s_srsp_id.value = snoop.ident
        elif stray is not None:
            dut.s_srsp_core.value, dut.s_srsp_id.value = stray

        # Writeback and dirty snoop data, the two beats of a line back to back
        if self.wdat_presenting is None and self.wdat_queue and self.wdat_queue[0]["due"] <= self.cycle:
            self.wdat_presenting = self.wdat_queue.pop(0)
        beat = self.wdat_presenting
        dut.s_wdat_valid.value = int(beat is not None)
        if beat is not None:
            dut.s_wdat_core.value = beat["core"]
            dut.s_wdat_kind.value = beat["kind"]
            dut.s_wdat_id.value = beat["id"]
            dut.s_wdat_beat.value = beat["beat"]
            dut.s_wdat_last.value = beat["last"]
            dut.s_wdat_data.value = beat["data"]

        # TLB-fill hints, never for a page whose map update is still open
        if self.hint_presenting is None and rng.random() < knobs.hint:
            page = rng.choice(self.pages)
            if self.update_pages.get(page, -1) < self.cycle:
                self.hint_presenting = (rng.getrandbits(1), page)
        hint = self.hint_presenting
        dut.s_hint_valid.value = int(hint is not None)
        if hint is not None:
            dut.s_hint_core.value = hint[0]
            dut.s_hint_page.value = hint[1]

    def drive_ring(self):
        dut = self.dut
        rng = self.rng
        ready = self.knobs.ready
        dut.m_ring_req_ready.value = int(rng.random() < ready["req"])
        dut.m_ring_rsp_ready.value = int(rng.random() < ready["ring_rsp"])
        dut.m_ring_dat_ready.value = int(rng.random() < ready["dat"])
        dut.m_ring_mig_ready.value = int(rng.random() < ready["mig"])

        self.ejected_ctrl = self.eject(self.ctrl_queue, dut.s_ring_ctrl_valid, dut.s_ring_ctrl_flit,
                                       self.cfg.ctrl_width)
        self.ejected_data = self.eject(self.data_queue, dut.s_ring_data_valid, dut.s_ring_data_flit,
                                       self.cfg.data_width)

    def eject(self, queue, valid_signal, flit_signal, width):
        slots = self.rng.choice(self.knobs.eject_slots)
        ready = [item for item in queue if item[0] <= self.cycle][:slots]
        for item in ready:
            queue.remove(item)
        ports = [0, 1]
        if len(ready) == 1:
            ports = [self.rng.getrandbits(1)]
        valid = 0
        flits = self.rng.getrandbits(2 * width)
        for port, item in zip(ports, ready):
            valid |= 1 << port
            flits &= ~(((1 << width) - 1) << (port * width))
            flits |= item[1] << (port * width)
        valid_signal.value = valid
        flit_signal.value = flits
        return [item[1] for item in ready]

    # Outputs

    def observe(self):
        dut = self.dut
        if self.in_reset or not self.init_done:
            if not self.in_reset:
                for name in ("s_req_ready", "s_srsp_ready", "s_wdat_ready", "s_hint_ready"):
                    check(int(getattr(dut, name).value) == 0,
                          f"cycle {self.cycle}: {name} high before init_done")
            return

        # Injection first, so that nothing the agent sends can lean on a
        # transfer of the same clock edge
        self.watch_outputs()
        self.observe_injection()
        self.observe_request()
        self.observe_cluster()
        for flit in self.ejected_ctrl:
            self.deliver_ctrl(self.cfg.unpack_ctrl(flit))
        for flit in self.ejected_data:
            self.deliver_data(self.cfg.unpack_data(flit))

    def watch_outputs(self):
        """First cycle each injected request and each rdat beat is visible."""
        dut = self.dut
        if int(dut.m_ring_req_valid.value):
            flit = self.cfg.unpack_ctrl(int(dut.m_ring_req_flit.value))
            if flit["op"] != OP_REMAP_LOOKUP:
                request = self.requests.get((flit["core"] & 1, flit["txn"] & 0xF))
                if request is not None and request.attempt not in request.first_seen:
                    request.first_seen[request.attempt] = self.cycle
        if int(dut.m_rdat_valid.value):
            request = self.requests.get((int(dut.m_rdat_core.value), int(dut.m_rdat_id.value)))
            beat = int(dut.m_rdat_beat.value)
            if request is not None and beat not in request.rdat_seen:
                request.rdat_seen[beat] = self.cycle
        if int(dut.m_ring_mig_valid.value):
            flit = self.cfg.unpack_data(int(dut.m_ring_mig_flit.value))
            key = (self.cfg.ep_bank(flit["dst"]), flit["txn"])
            update = self.updates.get(key)
            if update is not None and key not in self.mig_seen:
                self.mig_seen.add(key)
                for core in update["changed"]:
                    self.remap.settle(core, update["page"], self.cycle)

    def observe_request(self):
        dut = self.dut
        request = self.presenting
        ready = int(dut.s_req_ready.value)
        if self.first_access:
            self.first_access = False
            check(request is not None and ready,
                  f"cycle {self.cycle}: first request after the sweep not taken")
        if request is None or not ready:
            return
        key = (request.core, request.ident)
        check(key not in self.requests,
              f"cycle {self.cycle}: request {key} taken while the agent still holds that id "
              f"in {self.requests[key].state if key in self.requests else ''}")
        request.state = "accepted"
        request.accept_cycle = self.cycle
        request.window_start = self.cycle
        self.requests[key] = request
        self.presenting = None
        self.stats["accepted"] += 1

    def observe_cluster(self):
        dut = self.dut
        if int(dut.m_rdat_valid.value) and int(dut.m_rdat_ready.value):
            self.take_rdat()
        if int(dut.m_rsp_valid.value) and int(dut.m_rsp_ready.value):
            self.take_rsp()
        if int(dut.m_snp_valid.value) and int(dut.m_snp_ready.value):
            self.take_snoop()
        if self.srsp_presenting is not None and int(dut.s_srsp_ready.value):
            snoop = self.srsp_presenting
            snoop.answer = "clean"
            del self.snoop_ids[snoop.ident]
            self.srsp_presenting = None
        elif self.stray_srsp is not None and int(dut.s_srsp_ready.value):
            self.stray_srsp = None
        if self.wdat_presenting is not None and int(dut.s_wdat_ready.value):
            beat = self.wdat_presenting
            if beat["kind"] == 1 and beat["last"]:
                del self.snoop_ids[beat["id"]]
            self.wdat_presenting = None
        if self.hint_presenting is not None and int(dut.s_hint_ready.value):
            core, page = self.hint_presenting
            self.hints[(core, page)] = (self.cycle, self.remap.allowed(core, page, self.cycle,
                                                                       self.cycle))
            self.hint_presenting = None

    def take_rdat(self):
        dut = self.dut
        core = int(dut.m_rdat_core.value)
        ident = int(dut.m_rdat_id.value)
        beat = int(dut.m_rdat_beat.value)
        where = f"cycle {self.cycle}: rdat core {core} id {ident} beat {beat}"
        request = self.requests.get((core, ident))
        check(request is not None and request.state == "data", f"{where}: no read data expected")
        flit_beat = beat if self.cfg.flits_per_line == 2 else 0
        check(flit_beat in request.arrival, f"{where}: beat sent before its RD_DATA arrived")
        check(beat not in request.beats_taken, f"{where}: beat sent twice")
        check(int(dut.m_rdat_data.value) == (request.data >> (256 * beat)) & BEAT_MASK,
              f"{where}: data")
        check(int(dut.m_rdat_state.value) == request.granted, f"{where}: state")
        check(int(dut.m_rdat_err.value) == request.err, f"{where}: err")
        last = len(request.beats_taken) == 1
        check(int(dut.m_rdat_last.value) == int(last), f"{where}: last")
        request.beats_taken.append(beat)
        if last:
            self.to_tail(request, "ack_due")
            self.cluster_done(request)

    def take_rsp(self):
        dut = self.dut
        core = int(dut.m_rsp_core.value)
        ident = int(dut.m_rsp_id.value)
        where = f"cycle {self.cycle}: rsp core {core} id {ident}"
        request = self.requests.get((core, ident))
        check(request is not None and request.state == "rsp" and request.delivered,
              f"{where}: no response expected")
        check(int(dut.m_rsp_op.value) == request.answer, f"{where}: op")
        check(int(dut.m_rsp_err.value) == request.err, f"{where}: err")
        if request.answer == RSP_GRANT:
            self.to_tail(request, "ack_due")
        elif request.answer == RSP_WB_GO:
            self.to_tail(request, "wb_data")
            request.wb_data = self.rng.getrandbits(512)
            self.queue_line(0, request.core, request.ident, request.wb_data, self.cycle + 1)
        else:
            self.finish(request)
        self.cluster_done(request)

    def queue_line(self, kind, core, ident, data, due):
        order = [0, 1] if self.rng.getrandbits(1) else [1, 0]
        for index, beat in enumerate(order):
            self.wdat_queue.append({"kind": kind, "core": core, "id": ident, "beat": beat,
                                    "last": index, "data": (data >> (256 * beat)) & BEAT_MASK,
                                    "due": due})

    def to_tail(self, request, state):
        """The cluster is done with the request, and the agent owes one more flit for it."""
        key = (request.core, request.ident)
        del self.requests[key]
        request.state = state
        self.tails.setdefault(key, []).append(request)

    def tail(self, core, txn, state):
        for request in self.tails.get((core, txn), []):
            if request.state == state:
                return request
        return None

    def cluster_done(self, request):
        self.cluster_ids[request.core].discard(request.ident)
        self.cluster_lines[request.core].discard(request.line)

    def finish(self, request):
        key = (request.core, request.ident)
        if request.state in ("ack_due", "wb_data"):
            self.tails[key].remove(request)
            if not self.tails[key]:
                del self.tails[key]
        else:
            del self.requests[key]
        self.stats["completed"] += 1

    def take_snoop(self):
        dut = self.dut
        core = int(dut.m_snp_core.value)
        line = int(dut.m_snp_addr.value) >> 6
        ident = int(dut.m_snp_id.value)
        where = f"cycle {self.cycle}: snoop core {core} line {line:#x}"
        check(int(dut.m_snp_addr.value) & 0x3F == 0, f"{where}: address offset")
        matches = [snoop for snoop in self.snoops
                   if snoop.core == core and snoop.line == line and snoop.delivered and
                   snoop.taken is None]
        check(len(matches) == 1, f"{where}: no such snoop delivered")
        snoop = matches[0]
        check(int(dut.m_snp_op.value) == int(snoop.op == OP_SNP_DOWN), f"{where}: op")
        check(ident not in self.snoop_ids, f"{where}: id {ident} still open")
        snoop.taken = self.cycle
        snoop.ident = ident
        self.snoop_ids[ident] = snoop
        due = self.cycle + 1 + self.rng.randint(*self.knobs.snoop_answer_delay)
        if self.rng.random() < 0.6:
            self.srsp_queue.append((due, snoop))
            self.srsp_queue.sort(key=lambda item: item[0])
        else:
            snoop.answer = "dirty"
            snoop.data = self.rng.getrandbits(512)
            self.queue_line(1, core, ident, snoop.data, due)

    def observe_injection(self):
        dut = self.dut
        if int(dut.m_ring_req_valid.value) and int(dut.m_ring_req_ready.value):
            self.check_req(self.cfg.unpack_ctrl(int(dut.m_ring_req_flit.value)))
        if int(dut.m_ring_rsp_valid.value) and int(dut.m_ring_rsp_ready.value):
            self.check_rsp(self.cfg.unpack_ctrl(int(dut.m_ring_rsp_flit.value)))
        if int(dut.m_ring_dat_valid.value) and int(dut.m_ring_dat_ready.value):
            self.check_dat(self.cfg.unpack_data(int(dut.m_ring_dat_flit.value)))
        if int(dut.m_ring_mig_valid.value) and int(dut.m_ring_mig_ready.value):
            self.check_mig(self.cfg.unpack_data(int(dut.m_ring_mig_flit.value)))

    # Flits from the agent

    def check_source(self, flit, lane, where):
        check(flit["lane"] == lane, f"{where}: lane {flit['lane']}")
        check(flit["src"] == self.cfg.agent_ep(), f"{where}: src {flit['src']:#x}")

    def use_credit(self, bank, where):
        check(self.credit_used[bank] < CREDITS_AGENT_BANK, f"{where}: no REQ credit for bank {bank}")
        self.credit_used[bank] += 1

    def check_req(self, flit):
        where = f"cycle {self.cycle}: REQ op {flit['op']} core {flit['core']} txn {flit['txn']:#x}"
        self.check_source(flit, LANE_REQ, where)
        check(flit["core"] >> 1 == self.cfg.cluster, f"{where}: core of another cluster")
        core = flit["core"] & 1
        if flit["op"] == OP_REMAP_LOOKUP:
            self.check_lookup(flit, core, where)
            return
        request = self.requests.get((core, flit["txn"] & 0xF))
        check(flit["txn"] >> 4 == 0, f"{where}: txn high bits")
        check(request is not None and request.state in ("accepted", "retry"),
              f"{where}: no request waiting to be sent")
        check(flit["op"] == request.op, f"{where}: op, expected {request.op}")
        check(flit["addr"] == request.line, f"{where}: addr")
        allowed = self.remap.allowed(core, request.page, request.window_start, self.cycle)
        check(flit["cpn"] in allowed,
              f"{where}: cpn {flit['cpn']:#x} for page {request.page:#x}, expected one of "
              f"{sorted(hex(value) for value in allowed)}")
        bank = self.cfg.cpn_bank(flit["cpn"])
        check(flit["dst"] == self.cfg.bank_ep(bank), f"{where}: dst")
        self.use_credit(bank, where)
        if flit["cpn"] != identity(request.page):
            self.stats["remap_hits"] += 1
        if request.attempt == 0:
            self.stats["inject_latency"].append(request.first_seen[0] - request.accept_cycle)
        request.state = "in_bank"
        request.sent_cpn = flit["cpn"]
        self.schedule(bank, ("request", request))

    def check_lookup(self, flit, core, where):
        page = flit["addr"] >> 6
        slot = flit["txn"]
        check(flit["addr"] & 0x3F == 0, f"{where}: lookup address not at line 0")
        check(flit["cpn"] == identity(page), f"{where}: lookup cpn")
        check(flit["txn"] & 0x80, f"{where}: lookup txn")
        check(slot not in self.lookups, f"{where}: lookup slot already open")
        check((core, page) not in self.lookup_seen, f"{where}: second lookup for one page")
        hint = self.hints.get((core, page))
        check(hint is not None, f"{where}: lookup without a hint")
        check(identity(page) in hint[1], f"{where}: lookup for a page the cache holds")
        bank = page & self.cfg.bank_mask
        check(flit["dst"] == self.cfg.bank_ep(bank), f"{where}: lookup dst")
        self.use_credit(bank, where)
        self.lookups[slot] = {"core": core, "page": page, "sent": self.cycle, "bank": bank}
        self.lookup_seen.add((core, page))
        self.stats["lookups"] += 1
        self.schedule(bank, ("lookup", slot))

    def check_rsp(self, flit):
        where = f"cycle {self.cycle}: RSP op {flit['op']} dst {flit['dst']:#x} txn {flit['txn']:#x}"
        self.check_source(flit, LANE_RSP, where)
        bank = self.cfg.ep_bank(flit["dst"])
        if flit["op"] == OP_COMP_ACK:
            check(flit["core"] >> 1 == self.cfg.cluster, f"{where}: core")
            request = self.tail(flit["core"] & 1, flit["txn"], "ack_due")
            check(request is not None, f"{where}: completion ack not due")
            check(bank == request.responder, f"{where}: ack to bank {bank}, data from {request.responder}")
            check(flit["addr"] == request.line, f"{where}: addr")
            self.finish(request)
        elif flit["op"] == OP_CREDIT:
            check(flit["aux"] & 7 == CREDIT_SNP, f"{where}: credit class")
            owed = [snoop for snoop in self.snoops
                    if snoop.bank == bank and snoop.taken is not None and not snoop.credit_returned]
            check(len(owed) == 1, f"{where}: no snoop credit owed to bank {bank}")
            owed[0].credit_returned = True
            self.snoop_credit[bank] = 1
            self.retire_snoop(owed[0])
        elif flit["op"] == OP_SNP_ACK:
            snoop = self.find_snoop(bank, flit, "clean", where)
            self.retire_snoop(snoop, answered=True)
        else:
            raise BenchError(f"{where}: unexpected op")

    def find_snoop(self, bank, flit, answer, where):
        matches = [snoop for snoop in self.snoops
                   if snoop.bank == bank and snoop.txn == flit["txn"] and snoop.answer == answer]
        check(len(matches) == 1, f"{where}: no {answer} answer due to bank {bank}")
        snoop = matches[0]
        check(flit["core"] == self.cfg.core_base + snoop.core, f"{where}: core")
        check(flit["addr"] == snoop.line, f"{where}: addr")
        return snoop

    def retire_snoop(self, snoop, answered=False):
        if answered:
            snoop.answer = "sent"
        if snoop.answer == "sent" and snoop.credit_returned:
            self.snoops.remove(snoop)

    def check_dat(self, flit):
        where = f"cycle {self.cycle}: DAT op {flit['op']} txn {flit['txn']:#x} beat {flit['beat']}"
        self.check_source(flit, LANE_DAT, where)
        bank = self.cfg.ep_bank(flit["dst"])
        wide = self.cfg.flits_per_line == 1
        if wide:
            check(flit["beat"] == 0, f"{where}: beat")
        if flit["op"] == OP_WB_DATA:
            request = self.tail(flit["core"] & 1, flit["txn"], "wb_data")
            check(flit["core"] >> 1 == self.cfg.cluster, f"{where}: core")
            check(request is not None, f"{where}: no writeback open")
            check(bank == request.responder, f"{where}: dst")
            check(flit["addr"] == request.line and flit["cpn"] == request.sent_cpn,
                  f"{where}: addr or cpn")
            expected = request.wb_data if wide else (request.wb_data >> (256 * flit["beat"])) & BEAT_MASK
            check(flit["payload"] == expected, f"{where}: data")
            check(flit["beat"] not in request.wb_flits, f"{where}: beat twice")
            request.wb_flits.add(flit["beat"])
            if len(request.wb_flits) == self.cfg.flits_per_line:
                self.stats["wb_data"] += 1
                self.finish(request)
        elif flit["op"] == OP_SNP_DATA:
            snoop = self.find_snoop(bank, flit, "dirty", where)
            expected = snoop.data if wide else (snoop.data >> (256 * flit["beat"])) & BEAT_MASK
            check(flit["payload"] == expected, f"{where}: data")
            check(flit["beat"] not in snoop.data_flits, f"{where}: beat twice")
            snoop.data_flits.add(flit["beat"])
            if len(snoop.data_flits) == self.cfg.flits_per_line:
                self.retire_snoop(snoop, answered=True)
        else:
            raise BenchError(f"{where}: unexpected op")

    def check_mig(self, flit):
        where = f"cycle {self.cycle}: MIG op {flit['op']} txn {flit['txn']:#x}"
        check(flit["lane"] == LANE_MIG and flit["src"] == self.cfg.agent_ep(), f"{where}: lane or src")
        check(flit["op"] == OP_MAP_ACK, f"{where}: op")
        key = (self.cfg.ep_bank(flit["dst"]), flit["txn"])
        update = self.updates.pop(key, None)
        check(update is not None, f"{where}: no map update open")
        check(flit["addr"] == update["page"] << 6 and flit["cpn"] == update["cpn"],
              f"{where}: addr or cpn")
        self.mig_seen.discard(key)
        self.update_pages[update["page"]] = self.cycle + FILL_SETTLE
        self.stats["updates"] += 1

    # Flits to the agent

    def deliver_ctrl(self, flit):
        op = flit["op"]
        if op == OP_CREDIT:
            bank = self.cfg.ep_bank(flit["src"])
            check(self.credit_used[bank] > 0, "bench returned a credit never used")
            self.credit_used[bank] -= 1
        elif op == OP_RETRY and flit["txn"] & 0x80:
            lookup = self.lookups.pop(flit["txn"])
            self.lookup_seen.discard((lookup["core"], lookup["page"]))
            self.stats["lookups_refused"] += 1
        elif op in (OP_GRANT, OP_WB_GO, OP_WB_ACK, OP_RETRY):
            request = self.requests[(flit["core"] & 1, flit["txn"])]
            if op == OP_RETRY:
                request.state = "retry"
                request.window_start = self.cycle
                request.attempt += 1
                self.stats["retries"] += 1
            else:
                request.delivered = True
        elif op == OP_REMAP_FILL:
            self.deliver_fill(flit)
        elif op in (OP_SNP_INV, OP_SNP_DOWN):
            for snoop in self.snoops:
                if snoop.bank == self.cfg.ep_bank(flit["src"]) and snoop.txn == flit["txn"]:
                    snoop.delivered = True

    def deliver_fill(self, flit):
        lookup = self.lookups.pop(flit["txn"])
        page = lookup["page"]
        core = lookup["core"]
        self.lookup_seen.discard((core, page))
        updated = [cycle for cycle in self.update_delivered.get(page, []) if cycle >= lookup["sent"]]
        if updated:
            self.stats["fills_dropped"] += 1
            return
        self.remap.change(core, page, flit["cpn"], self.cycle, self.cycle + FILL_SETTLE)

    def deliver_data(self, flit):
        if flit["op"] == OP_RD_DATA:
            request = self.requests[(flit["core"] & 1, flit["txn"])]
            request.arrival[flit["beat"]] = self.cycle
        elif flit["op"] == OP_MAP_UPDATE:
            update = self.updates[(self.cfg.ep_bank(flit["src"]), flit["txn"])]
            page = update["page"]
            self.update_delivered.setdefault(page, []).append(self.cycle)
            for core in (0, 1):
                if self.remap.change(core, page, update["cpn"], self.cycle, INF):
                    update["changed"].append(core)

    # Banks

    def schedule(self, bank, work):
        delay = self.rng.randint(*self.knobs.bank_delay)
        self.inbox.append([self.cycle + delay, bank, work])

    def send_ctrl(self, delay_range, **fields):
        fields.setdefault("dst", self.cfg.agent_ep())
        self.ctrl_queue.append([self.cycle + 1 + self.rng.randint(*delay_range),
                                self.cfg.pack_ctrl(**fields)])

    def send_data(self, delay_range, payload, **fields):
        fields.setdefault("dst", self.cfg.agent_ep())
        self.data_queue.append([self.cycle + 1 + self.rng.randint(*delay_range),
                                self.cfg.pack_data(payload, **fields)])

    def bank_work(self):
        due = [item for item in self.inbox if item[0] <= self.cycle and item[1] not in self.hold_banks]
        for item in due:
            self.inbox.remove(item)
            bank, work = item[1], item[2]
            self.send_ctrl(self.knobs.credit_delay, lane=LANE_RSP, src=self.cfg.bank_ep(bank),
                           op=OP_CREDIT, aux=CREDIT_REQ)
            if work[0] == "request":
                self.answer_request(bank, work[1])
            elif self.hold_lookups:
                self.held_fills.append((bank, work[1]))
            elif self.rng.random() < self.knobs.retry / 2:
                lookup = self.lookups[work[1]]
                self.send_ctrl(self.knobs.answer_delay, lane=LANE_RSP, src=self.cfg.bank_ep(bank),
                               op=OP_RETRY, core=self.cfg.core_base + lookup["core"],
                               txn=work[1], addr=lookup["page"] << 6, cpn=identity(lookup["page"]))
            else:
                self.answer_lookup(bank, work[1])
        self.make_snoops()
        self.make_update()

    def answer_request(self, bank, request):
        rng = self.rng
        knobs = self.knobs
        core = self.cfg.core_base + request.core
        common = {"src": self.cfg.bank_ep(bank), "core": core, "txn": request.ident,
                  "addr": request.line, "cpn": request.sent_cpn}
        if rng.random() < knobs.retry:
            request.state = "retried"
            self.send_ctrl(knobs.answer_delay, lane=LANE_RSP, op=OP_RETRY, **common)
            return
        request.responder = bank
        request.err = int(rng.random() < knobs.error)
        op = request.op
        if op == OP_WRITEBACK:
            request.state = "rsp"
            request.err = 0
            request.answer = RSP_WB_GO if rng.random() < 0.7 else RSP_WB_ACK
            self.send_ctrl(knobs.answer_delay, lane=LANE_RSP,
                           op=OP_WB_GO if request.answer == RSP_WB_GO else OP_WB_ACK, **common)
            return
        if op == OP_UPGRADE and rng.random() < 0.6:
            request.state = "rsp"
            request.answer = RSP_GRANT
            self.send_ctrl(knobs.answer_delay, lane=LANE_RSP, op=OP_GRANT,
                           aux=request.err << 2, **common)
            return
        if op == OP_RD_SHARED:
            request.granted = rng.choice((STATE_S, STATE_E))
        else:
            request.granted = STATE_M
        request.state = "data"
        request.data = self.line_values.setdefault(request.line, rng.getrandbits(512))
        aux = request.granted | (request.err << 2)
        if self.cfg.flits_per_line == 1:
            self.send_data(knobs.answer_delay, request.data, lane=LANE_DAT, op=OP_RD_DATA,
                           aux=aux, **common)
        else:
            for beat in (0, 1):
                self.send_data(knobs.answer_delay, (request.data >> (256 * beat)) & BEAT_MASK,
                               lane=LANE_DAT, op=OP_RD_DATA, aux=aux, beat=beat, **common)

    def answer_lookup(self, bank, slot, cpn=None):
        lookup = self.lookups[slot]
        page = lookup["page"]
        if cpn is None:
            cpn = self.fwd.get(page, identity(page))
        self.send_ctrl(self.knobs.answer_delay, lane=LANE_RSP, src=self.cfg.bank_ep(bank),
                       op=OP_REMAP_FILL, core=self.cfg.core_base + lookup["core"], txn=slot,
                       addr=page << 6, cpn=cpn)

    def make_snoops(self):
        rng = self.rng
        for bank in range(self.cfg.num_banks):
            if not self.snoop_credit[bank] or rng.random() >= self.knobs.snoop:
                continue
            self.send_snoop(bank)

    def send_snoop(self, bank, core=None, line=None):
        rng = self.rng
        core = rng.getrandbits(1) if core is None else core
        busy_lines = {snoop.line for snoop in self.snoops if snoop.core == core}
        busy_txns = {snoop.txn for snoop in self.snoops if snoop.bank == bank}
        if line is None:
            line = (rng.choice(self.pages) << 6) | rng.randrange(64)
        if line in busy_lines:
            return None
        txn = rng.choice([value for value in range(32) if value not in busy_txns])
        op = rng.choice((OP_SNP_INV, OP_SNP_DOWN))
        snoop = Snoop(bank, core, line, txn, op)
        snoop.sent_cycle = self.cycle
        self.snoops.append(snoop)
        self.snoop_credit[bank] = 0
        self.send_ctrl(self.knobs.answer_delay, lane=LANE_SNP, src=self.cfg.bank_ep(bank), op=op,
                       core=self.cfg.core_base + core, txn=txn, addr=line,
                       cpn=(line >> 6) & ((1 << 32) - 1))
        self.stats["snoops"] += 1
        return snoop

    def make_update(self):
        rng = self.rng
        if rng.random() >= self.knobs.update or len(self.updates) >= 4:
            return
        cached = self.remap.cached_pages(0) + self.remap.cached_pages(1)
        page = rng.choice(cached) if cached and rng.random() < 0.7 else rng.choice(self.pages)
        self.send_update(rng.randrange(self.cfg.num_banks), page)

    def update_blocked(self, page):
        if page in self.update_pages and self.update_pages[page] >= self.cycle:
            return True
        if any(lookup["page"] == page for lookup in self.lookups.values()):
            return True
        if any(hint_page == page and self.cycle - hint[0] < HINT_QUIET
               for (_, hint_page), hint in self.hints.items()):
            return True
        return self.hint_presenting is not None and self.hint_presenting[1] == page

    def send_update(self, bank, page, cpn=None, force=False):
        rng = self.rng
        if not force and self.update_blocked(page):
            return None
        busy_txns = {txn for (update_bank, txn) in self.updates if update_bank == bank}
        txn = rng.choice([value for value in range(256) if value not in busy_txns])
        if cpn is None:
            if rng.random() < 0.2:
                cpn = identity(page)
            else:
                cpn = (rng.getrandbits(1) << 32) | rng.getrandbits(32)
        self.fwd[page] = cpn
        update = {"page": page, "cpn": cpn, "changed": []}
        self.updates[(bank, txn)] = update
        self.update_pages[page] = INF
        self.send_data(self.knobs.answer_delay, 0, lane=LANE_MIG, src=self.cfg.bank_ep(bank),
                       op=OP_MAP_UPDATE, txn=txn, addr=page << 6, cpn=cpn)
        return update

    # Progress

    def progress(self):
        tails = [request for waiting in self.tails.values() for request in waiting]
        for request in list(self.requests.values()) + tails:
            check(self.cycle - request.accept_cycle < REQUEST_LIMIT,
                  f"cycle {self.cycle}: request core {request.core} id {request.ident} "
                  f"stuck in {request.state}")
        for snoop in self.snoops:
            check(self.cycle - snoop.sent_cycle < SNOOP_LIMIT,
                  f"cycle {self.cycle}: snoop to bank {snoop.bank} stuck")

    def quiet(self):
        return (not self.requests and not self.tails and not self.snoops and not self.updates and
                self.presenting is None and not self.wdat_queue and self.wdat_presenting is None)
