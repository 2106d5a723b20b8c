"""Models around zl2_tagdir alone: ingress slots, remap tables, data array and the ring.

The agents, OS homes and bridges are the bank testbench's models. Here the
remap tables are a Python page map, so pages homed in other banks can live
in this bank's frames and requests can arrive with stale frames.
"""

import sys
from collections import deque
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "bank"))

from zl2_bank_bench import CLOCK_NS, BankBench, BenchError, Home, Knobs, check  # noqa: E402
from zl2_bank_flits import (  # noqa: E402
    CREDIT_REQ, LANE_REQ, LANE_RSP, OP_CREDIT, OP_FILL_ACK, OP_FILL_NACK, OP_MERGE, OP_MISS)

LANES = ("req", "snp", "rsp", "dat", "home")
A_FREE, A_READY, A_WAIT_LINE, A_WAIT_ANY, A_WAIT_EVICT = range(5)
REMAP_LATENCY = 2
DATA_LATENCY = 3
ERR_POISON_REMOVED = 5


class OtherBank:
    """Another bank that redirects requests for pages living here."""

    def __init__(self, bench, bank):
        self.bench = bench
        self.bank = bank
        self.ep = bench.flits.bank_ep(bank)
        self.credits = 1
        self.queue = deque()
        self.redirected = 0

    def take(self, fields):
        """A request reached this bank. Its credit goes back and it is sent on to the live bank."""
        bench = self.bench
        self.queue.append(fields)
        kind, index = bench.flits.endpoint(fields["src"])
        if kind == "agent":
            bench.later(bench.rng.randint(1, 4), bench.agents[index].credit)
        else:
            check(index == bench.bank, f"bank {self.bank} got a request from bank {index}")
            bench.later(bench.rng.randint(1, 6), bench.to_tagdir_ctrl, bench.flits.ctrl(
                lane=LANE_RSP, dst=bench.bank_ep, src=self.ep, op=OP_CREDIT, aux=CREDIT_REQ))

    def tick(self):
        if self.queue and self.credits:
            bench = self.bench
            fields = dict(self.queue.popleft())
            fields["cpn"] = bench.model.pages.frame_of(fields["addr"] >> 6)
            check(fields["cpn"] & (bench.num_banks - 1) == bench.bank,
                  f"redirect of {fields} to a page not living in the bank under test")
            fields["src"] = self.ep
            fields["dst"] = bench.bank_ep
            self.credits -= 1
            self.redirected += 1
            bench.enter_slot(bench.flits.ctrl(**fields))


class TagdirBench(BankBench):
    def __init__(self, dut, seed, knobs=None):
        super().__init__(dut, seed, knobs)
        flits = self.flits
        self.home = Home(self)
        self.homes = {self.bank: self.home}
        self.others = {}
        clusters = self.num_banks // 2
        self.slot_source = []
        for cluster in range(clusters):
            self.slot_source += [flits.agent_ep(cluster)] * 2
        for bank in range(self.num_banks):
            self.slot_source.append(flits.bank_ep(bank))
        self.slots = [None] * len(self.slot_source)
        self.slot_state = ["free"] * len(self.slot_source)
        self.slot_wait = [0] * len(self.slot_source)
        self.slot_turn = 0
        self.remap_pending = deque()
        self.remap_error_pages = set()
        self.inv_error_frames = set()
        self.inv_pending = deque()
        self.data_pending = deque()
        self.le_data_pending = deque()
        self.samplers = []
        self.lane_e_data = 0
        self.data = {}
        self.ecc_double = set()
        self.stale_rate = 0.0
        self.scrub_rate = 0.0
        # Cycles in which another unit takes the bank's error log
        self.err_busy_rate = 0.0
        self.forwarded = 0
        self.self_forwarded = 0
        self.stale_sent = 0
        self.data_reads = 0
        self.mapped = {}

    # Page maps: page Q of another home lives in this bank's frame F

    def map_in(self, home_page, local_page):
        """Swap a page of another home with one of this bank's identity pages."""
        self.model.pages.swap(home_page, local_page)
        self.mapped[home_page] = local_page

    def home_for(self, bank):
        if bank not in self.homes:
            self.homes[bank] = Home(self, bank)
        return self.homes[bank]

    def other(self, bank):
        if bank not in self.others:
            self.others[bank] = OtherBank(self, bank)
        return self.others[bank]

    def request_frame(self, line):
        page = line >> 6
        frame = self.model.pages.frame_of(page)
        if self.stale_rate and self.rng.random() < self.stale_rate:
            self.stale_sent += 1
            if page in self.mapped:
                return page if self.rng.random() < 0.5 else self.mapped[page] ^ (self.num_banks << 3)
            return page ^ (self.num_banks << 2)
        return frame

    # Ejection routing: requests go to slots, the rest to the control port

    def to_bank_ctrl(self, flit):
        fields = self.flits.ctrl_fields(flit)
        if fields["lane"] != LANE_REQ:
            self.ctrl_queue.append(flit)
            return
        frame_bank = fields["cpn"] & (self.num_banks - 1)
        if frame_bank != self.bank:
            self.other(frame_bank).take(fields)
            return
        self.enter_slot(flit)

    def to_tagdir_ctrl(self, flit):
        self.ctrl_queue.append(flit)

    def enter_slot(self, flit):
        fields = self.flits.ctrl_fields(flit)
        for index, source in enumerate(self.slot_source):
            if source == fields["src"] and self.slot_state[index] == "free":
                self.slots[index] = flit
                self.slot_state[index] = "ready"
                return
        raise BenchError(f"request from {fields['src']} with no free slot: {fields}")

    def free_slot(self, index):
        source = self.slot_source[index]
        self.slot_state[index] = "owed"
        kind, number = self.flits.endpoint(source)
        delay = self.rng.randint(*self.knobs.credit_delay)
        if kind == "agent":
            self.later(delay, self.credit_agent, index, number)
        elif number == self.bank:
            self.later(delay, self.credit_self, index)
        else:
            self.later(delay, self.credit_other, index, number)

    def credit_agent(self, index, cluster):
        self.slot_state[index] = "free"
        self.agents[cluster].credit()

    def credit_self(self, index):
        self.slot_state[index] = "free"
        self.ctrl_queue.append(self.flits.ctrl(lane=LANE_RSP, dst=self.bank_ep, src=self.bank_ep,
                                               op=OP_CREDIT, aux=CREDIT_REQ))

    def credit_other(self, index, bank):
        self.slot_state[index] = "free"
        self.other(bank).credits += 1

    # Reset and inputs

    async def start(self, reset_cycles=5):
        from cocotb import start_soon
        dut = self.dut
        start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.idle_inputs()
        dut.rst_n.value = 0
        for _ in range(reset_cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False

    def idle_inputs(self):
        dut = self.dut
        for name in ("slot_valid", "slot_index", "slot_flit", "s_ctrl_valid", "s_ctrl_flit",
                     "s_data_valid", "s_data_flit", "lk_rsp_valid", "lk_rsp_stale", "lk_rsp_fwd_cpn",
                     "lk_rsp_error", "inv_ready", "inv_rsp_valid", "inv_rsp_page",
                     "inv_rsp_no_occupant", "inv_rsp_error", "rd_rsp_valid", "rd_rsp_data",
                     "rd_rsp_uncorrectable", "le_rd_rsp_data",
                     "le_rd_rsp_uncorrectable", "eop_install_addr", "scrub_pending", "m_req_ready", "m_snp_ready",
                     "m_rsp_ready", "m_dat_ready", "m_home_ready", "lock_valid", "lock_frame",
                     "park_ready", "rsv_ways", "err_busy", "maint_waiting", "slot_promised"):
            getattr(dut, name).value = 0
        # The bench keeps no tracker queue, so every free entry is spare
        dut.tracker_spare.value = 1

    # One cycle

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        self.model.cycle = self.cycle

        # Inputs for this cycle
        readies = {}
        for lane in LANES:
            readies[lane] = self.rng.random() < self.knobs.ready_rate
            getattr(dut, f"m_{lane}_ready").value = int(readies[lane])
        self.drive_remap()
        self.drive_inverse()
        self.drive_data()
        dut.scrub_pending.value = int(self.rng.random() < self.scrub_rate)
        err_busy = self.rng.random() < self.err_busy_rate
        dut.err_busy.value = int(err_busy)

        due = [event for event in self.events if event[0] <= self.cycle]
        if due:
            self.events = [event for event in self.events if event[0] > self.cycle]
            for _, function, args in due:
                function(*args)
        init_done = int(dut.init_done.value)
        if self.traffic and init_done:
            for agent in self.agents:
                if self.rng.random() < self.knobs.issue_rate:
                    agent.pick_work()
        if init_done:
            for agent in self.agents:
                agent.send()
        for home in list(self.homes.values()):
            home.tick()
        for other in list(self.others.values()):
            other.tick()
        self.bridges.tick()
        presented = self.present_slot()
        self.eject(self.ctrl_queue, dut.s_ctrl_valid, dut.s_ctrl_flit, self.flits.cf_w)
        self.eject(self.data_queue, dut.s_data_valid, dut.s_data_flit, self.flits.df_w)

        # Outputs of this cycle
        await ReadOnly()
        if presented is not None and int(dut.slot_take.value):
            self.slot_state[presented] = "pipe"
        retire = int(dut.tracker_retire.value)
        release = int(dut.evict_release.value)
        if int(dut.res_slot_valid.value):
            self.slot_result(int(dut.res_slot_index.value), int(dut.res_slot_action.value),
                             int(dut.res_slot_wait.value), retire, release)
        for index, state in enumerate(self.slot_state):
            if state == "wait_line" and retire >> self.slot_wait[index] & 1:
                self.slot_state[index] = "ready"
            elif state == "wait_any" and retire:
                self.slot_state[index] = "ready"
            elif state == "wait_evict" and release >> self.slot_wait[index] & 1:
                self.slot_state[index] = "ready"
        self.sample_remap()
        self.sample_inverse()
        self.sample_data()
        for sampler in self.samplers:
            sampler()
        if int(dut.m_err_valid.value):
            cause = int(dut.m_err_cause.value)
            check(not (err_busy and cause == ERR_POISON_REMOVED),
                  "a poisoned line was reported in a cycle that another unit's error takes")
            self.errors_seen.append((self.cycle, cause, int(dut.m_err_addr.value)))
        for lane in LANES:
            if readies[lane] and int(getattr(dut, f"m_{lane}_valid").value):
                self.injected(lane, getattr(dut, f"m_{lane}_flit").value.to_unsigned())

    def present_slot(self):
        dut = self.dut
        count = len(self.slots)
        for offset in range(count):
            index = (self.slot_turn + offset) % count
            if self.slot_state[index] == "ready":
                self.slot_turn = (index + 1) % count
                dut.slot_valid.value = 1
                dut.slot_index.value = index
                dut.slot_flit.value = self.slots[index]
                return index
        dut.slot_valid.value = 0
        return None

    def slot_result(self, index, action, wait, retire, release):
        check(self.slot_state[index] == "pipe", f"result for slot {index} in state {self.slot_state[index]}")
        self.slot_wait[index] = wait
        if action == A_FREE:
            self.free_slot(index)
        elif action == A_WAIT_LINE:
            self.slot_state[index] = "ready" if retire >> wait & 1 else "wait_line"
        elif action == A_WAIT_ANY:
            self.slot_state[index] = "ready" if retire else "wait_any"
        elif action == A_WAIT_EVICT:
            self.slot_state[index] = "ready" if release >> wait & 1 else "wait_evict"
        else:
            self.slot_state[index] = "ready"

    # Remap tables

    def drive_remap(self):
        dut = self.dut
        if self.remap_pending and self.remap_pending[0][0] == self.cycle:
            _, stale, frame, error = self.remap_pending.popleft()
            dut.lk_rsp_valid.value = 1
            dut.lk_rsp_stale.value = int(stale)
            dut.lk_rsp_fwd_cpn.value = frame
            dut.lk_rsp_error.value = int(error)
        else:
            dut.lk_rsp_valid.value = 0
            dut.lk_rsp_stale.value = self.rng.getrandbits(1)
            dut.lk_rsp_fwd_cpn.value = self.rng.getrandbits(33)
            dut.lk_rsp_error.value = 0

    def sample_remap(self):
        dut = self.dut
        if not int(dut.lk_valid.value):
            return
        page = int(dut.lk_page.value)
        cpn = int(dut.lk_cpn.value)
        pages = self.model.pages
        stale = pages.occupant_of(cpn) != page
        error = page in self.remap_error_pages
        self.remap_pending.append((self.cycle + REMAP_LATENCY, stale, pages.frame_of(page), error))

    def drive_inverse(self):
        dut = self.dut
        dut.inv_ready.value = int(self.rng.random() < 0.7)
        if self.inv_pending and self.inv_pending[0][0] <= self.cycle:
            _, frame = self.inv_pending.popleft()
            dut.inv_rsp_valid.value = 1
            dut.inv_rsp_page.value = self.model.pages.occupant_of(frame) & ((1 << 32) - 1)
            dut.inv_rsp_no_occupant.value = 0
            dut.inv_rsp_error.value = int(frame in self.inv_error_frames)
        else:
            dut.inv_rsp_valid.value = 0

    def sample_inverse(self):
        dut = self.dut
        if int(dut.inv_valid.value) and int(dut.inv_ready.value):
            due = max(self.cycle + 2 + self.rng.randint(0, 3),
                      self.inv_pending[-1][0] + 1 if self.inv_pending else 0)
            self.inv_pending.append((due, int(dut.inv_cpn.value)))

    # Data array

    def drive_data(self):
        dut = self.dut
        # Lane E has no valid input: its reads are answered at a fixed stage
        for prefix, pending in (("", self.data_pending), ("le_", self.le_data_pending)):
            valid = bool(pending) and pending[0][0] == self.cycle
            if valid:
                _, line, uncorrectable = pending.popleft()
                getattr(dut, f"{prefix}rd_rsp_data").value = line
                getattr(dut, f"{prefix}rd_rsp_uncorrectable").value = int(uncorrectable)
            else:
                getattr(dut, f"{prefix}rd_rsp_uncorrectable").value = 0
            if not prefix:
                dut.rd_rsp_valid.value = int(valid)

    def sample_data(self):
        """Both lanes' reads and writes; the four accesses of a cycle must use
        four different sub-banks (set bits 1:0)."""
        dut = self.dut
        accesses = []
        for prefix in ("", "le_"):
            for kind in ("rd", "wr"):
                if int(getattr(dut, f"{prefix}{kind}_valid").value):
                    key = (int(getattr(dut, f"{prefix}{kind}_set").value),
                           int(getattr(dut, f"{prefix}{kind}_way").value))
                    accesses.append((prefix, kind, key))
        subs = [key[0] & 3 for _, _, key in accesses]
        check(len(subs) == len(set(subs)), f"data accesses in one sub-bank in one cycle: {accesses}")
        if any(prefix for prefix, _, _ in accesses):
            self.lane_e_data += 1
        for prefix, kind, key in accesses:
            if kind == "wr":
                self.data[key] = getattr(dut, f"{prefix}wr_data").value.to_unsigned()
                self.ecc_double.discard(key)
        for prefix, kind, key in accesses:
            if kind == "rd":
                self.data_reads += 1
                line = self.data.get(key, self.rng.getrandbits(512))
                pending = self.le_data_pending if prefix else self.data_pending
                pending.append((self.cycle + DATA_LATENCY, line, key in self.ecc_double))

    # Flits from the tag block

    def injected(self, lane, flit):
        if lane == "home":
            # MISS and MERGE for the bank's own MSHR, which takes no REQ credit
            fields = self.flits.ctrl_fields(flit)
            check(fields["op"] in (OP_MISS, OP_MERGE), f"home queue carries {fields}")
            check(fields["dst"] == self.bank_ep, f"home queue flit to another bank: {fields}")
            check((fields["addr"] >> 6) & (self.num_banks - 1) == self.bank, f"home queue flit for another home: {fields}")
            self.home.request(fields, credit=False)
            return
        if lane in ("req", "rsp"):
            fields = self.flits.ctrl_fields(flit)
            kind, index = self.flits.endpoint(fields["dst"])
            if kind == "bank":
                if lane == "rsp":
                    check(fields["op"] in (OP_FILL_ACK, OP_FILL_NACK), f"response to a bank: {fields}")
                    self.home_for(index).response(fields)
                    return
                if fields["op"] in (OP_MISS, OP_MERGE):
                    home = (fields["addr"] >> 6) & (self.num_banks - 1)
                    check(index == home, f"miss sent to bank {index}, home is {home}")
                    check(index != self.bank, f"miss for the own MSHR sent on the ring: {fields}")
                    self.home_for(index).request(fields)
                    return
                self.forwarded += 1
                if index == self.bank:
                    self.self_forwarded += 1
                    self.later(self.rng.randint(1, 3), self.enter_slot, flit)
                else:
                    self.other(index).take(fields)
                return
        super().injected(lane, flit)

    async def drain(self, limit=20000):
        self.traffic = False
        for _ in range(limit):
            await self.step()
            busy = (self.model.requests or self.events or self.ctrl_queue or self.data_queue
                    or any(agent.send_queue for agent in self.agents)
                    or any(home.entries or home.waiting for home in self.homes.values())
                    or any(other.queue for other in self.others.values())
                    or self.bridges.held or any(state != "free" for state in self.slot_state))
            if not busy:
                for _ in range(30):
                    await self.step()
                return
        pending = ", ".join(f"core {r.core} tag {r.ident} op {r.op} line {r.line << 6:#x}"
                            for r in self.model.requests.values())
        raise BenchError(f"watchdog: traffic did not drain in {limit} cycles; pending {pending}; "
                         f"slots {self.slot_state}")


__all__ = ["TagdirBench", "Knobs", "check", "BenchError"]
