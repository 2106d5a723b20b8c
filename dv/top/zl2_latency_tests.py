"""Swap latency at the top level: open-loop traffic, passes from reset, swap against no swap."""

import itertools
import json
import os
import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from model import LINES_PER_PAGE
from model import registers as regs
from model.traffic import (LOAD, STORE, Planned, Served, bank_load, compare_passes, first_difference, fingerprint,
                           held_phases, most_outstanding, picks_per_request, plan_traffic, relative)
from bench import bank_probes
from zl2_mig_tests import (OTHER_PAGE_GAIN_LIMIT, QUIET, SWAP_SERVICE_LIMIT, bank_counters, cause_of, far_bank,
                           forward_set_family, is_done, line_address, new_bench)
from zl2_top_tests import OUT, page_in_bank, record

SEED = int(os.environ.get("ZL2_SEED", "1"))

# Loads are lane-D picks per cycle
TEST_LOAD = 0.5
LOAD_RANGE = (0.40, 0.60)
HIGH_LOAD = 0.8
BACKGROUND_LOAD = 0.05
STORES = 0.5
COLD = 0.25

# Below saturation at the test load
R_BUSY_LIMIT = 0.5
MSHR_SHARE_LIMIT = 0.5
PORT_WAIT_LIMIT = 3
PAGES_PER_PAIR_BANK = 6
PAGES_PER_OTHER_BANK = 2
LINES_PER_TRAFFIC_PAGE = 16
PIN_OFFSET = 200
PLAN_CYCLES = 6000
TAIL = 100
RESET_CYCLES = 10

# The lock budget at the test load holds while DAT leaves MIG two slots in three on the path
MIG_SHARE_BUDGET = 2 / 3

# pclk is 13 ns against 10 ns for clk, so the two line up again every 130 ns
PHASE_NS = 130


class Runner:
    """Hands each planned request to its core at its cycle, as far as the core and the port allow.

    A request whose core has no free tag, or has its line busy, waits and
    goes as soon as it can, and later requests of the core do not wait for
    it. A request to the swapped page is dropped instead when its core
    already has page_limit of them outstanding. Requests wait in the
    cluster's queue while s_req_ready is low and keep their planned cycle,
    so that wait shows as port wait. Every line an L1 holds is dropped at
    once, a dirty one by a writeback, so that every request reaches the L2.
    """

    def __init__(self, bench, plan, start, page_limit=None):
        self.bench = bench
        self.start = start
        self.page_limit = page_limit
        self.waiting = {core: deque(((core, index), entry) for index, entry in enumerate(entries))
                        for core, entries in plan.items()}
        self.ready = {core: [] for core in plan}
        self.page_open = {core: [] for core in plan}
        self.accesses = {}
        self.dropped = 0

    def empty(self):
        return not any(self.waiting.values()) and not any(self.ready.values())

    def stop_at(self, offset):
        """Forget the requests planned at or after offset cycles."""
        for queue in self.waiting.values():
            while queue and queue[-1][1].cycle >= offset:
                queue.pop()

    def step(self):
        bench = self.bench
        offset = bench.cycle - self.start
        for core_index, queue in self.waiting.items():
            core = bench.cores[core_index]
            for line in core.held_lines():
                core.evict(line << 6)
            while queue and queue[0][1].cycle <= offset:
                self.ready[core_index].append(queue.popleft())
            if not self.ready[core_index]:
                continue
            kept = []
            for key, entry in self.ready[core_index]:
                if entry.page_request and self.page_limit is not None:
                    self.page_open[core_index] = [a for a in self.page_open[core_index] if not a.done.is_set()]
                    if len(self.page_open[core_index]) >= self.page_limit:
                        self.dropped += 1
                        continue
                if not core.can_start(entry.address >> 6):
                    kept.append((key, entry))
                    continue
                access = core.store(entry.address) if entry.kind == STORE else core.load(entry.address)
                self.accesses[key] = (entry, access)
                if entry.page_request:
                    self.page_open[core_index].append(access)
            self.ready[core_index] = kept

    def served(self):
        records = {}
        for key, (entry, access) in self.accesses.items():
            request = access.request
            if request is None:
                continue
            records[key] = Served(key, entry.address, entry.kind, self.start + entry.cycle, request.issued,
                                  request.accepted, request.granted, request.miss)
        return records


class Case:
    """One latency test: its pages, its setup and the swap it makes."""

    def __init__(self, bench, name, seed, one_bank=False, page_rate=0.08, page_stores=0.3, page_limit=2,
                 dirty_page=False, fill_destination=False, parked=0, full_frames=False):
        geometry = bench.geometry
        self.bench = bench
        self.name = name
        self.seed = seed
        self.one_bank = one_bank
        self.page_rate = page_rate / len(bench.cores)
        self.page_stores = page_stores
        self.page_limit = parked // len(bench.cores) + 1 if parked else page_limit
        self.dirty_page = dirty_page
        self.parked = parked
        self.full_frames = full_frames
        self.occupant_lines = []
        self.source = 0
        self.dest = self.source if one_bank else far_bank(bench, self.source)
        self.banks = sorted({self.source, self.dest})
        rng = random.Random(seed)

        # The page and, for the one-bank swap, the pages of its forward set
        if one_bank:
            family = forward_set_family(bench, self.source, 9)
            self.page = family[0]
            self.family = family[1:]
        else:
            self.page = page_in_bank(bench, self.source, 200)
            self.family = []

        # Traffic pages and lines
        self.bank_pages = {}
        for bank in range(geometry.num_banks):
            count = PAGES_PER_PAIR_BANK if bank in self.banks else PAGES_PER_OTHER_BANK
            self.bank_pages[bank] = [page_in_bank(bench, bank, 201 + k) for k in range(count)]
        self.lines = {page: sorted(line_address(page, line) for line in rng.sample(range(LINES_PER_PAGE),
                                                                                      LINES_PER_TRAFFIC_PAGE))
                      for pages in self.bank_pages.values() for page in pages}
        self.page_lines = [line_address(self.page, line) for line in range(LINES_PER_PAGE)]

        # One line of 16 pages per counter set of the destination, so that its frame choice finds no
        # invalid entry and the pin takes a frame that holds a page
        self.fillers = []
        if fill_destination:
            count = 16 * min(geometry.page_sets, 8)
            self.fillers = [line_address(page_in_bank(bench, self.dest, 700 + k), 5) for k in range(count)]

        # For a one-bank swap of two full frames the same is done at the far bank, so that the page's first
        # pin leaves a page in its own frame, whose lines the warm-up then fills
        self.far_fillers = []
        if full_frames:
            far = far_bank(bench, self.source)
            count = 16 * min(geometry.page_sets, 8)
            self.far_fillers = [line_address(page_in_bank(bench, far, 700 + k), 5) for k in range(count)]

        pages = [self.page] + self.family + [line >> 12 for line in self.fillers + self.far_fillers] + list(self.lines)
        for page in pages:
            bench.memories[page & 1].write(page << 12, rng.randbytes(4096))

    def plan(self, load, stores=STORES, cold=COLD):
        bench = self.bench
        cores = list(range(len(bench.cores)))
        page_load = len(cores) * self.page_rate * picks_per_request(self.page_stores)
        loads = {bank: (load if bank in self.banks else BACKGROUND_LOAD) for bank in self.bank_pages}
        loads[self.source] = max(0.0, loads[self.source] - page_load)
        cold_lines = {bank: self.cold_lines(bank) for bank in self.bank_pages}
        return plan_traffic(self.seed * 7919 + int(load * 100), cores, PLAN_CYCLES, self.bank_pages, self.lines,
                            loads, stores, self.page_lines, self.page_rate, self.page_stores, cold, cold_lines,
                            per_request=picks_per_request(stores, cold))

    def cold_lines(self, bank):
        """Lines of pages that nothing else uses, one after another."""
        for index in itertools.count():
            page = page_in_bank(self.bench, bank, 1000 + index)
            for line in range(LINES_PER_PAGE):
                yield line_address(page, line)

    def warm_plan(self):
        """Every traffic line, the whole page and the fillers, spread over the cores."""
        cores = len(self.bench.cores)
        entries = []
        lines = [(address, STORE if self.dirty_page and number % 2 else LOAD)
                 for number, address in enumerate(self.page_lines)]
        lines += [(address, LOAD) for address in self.fillers + self.occupant_lines]
        lines += [(address, LOAD) for page_lines in self.lines.values() for address in page_lines]
        plan = {core: [] for core in range(cores)}
        for number, (address, kind) in enumerate(lines):
            core = number % cores
            plan[core].append(Planned(2 * (number // cores), core, kind, address, False))
        return plan


DEFS = Path(__file__).resolve().parents[2] / "rtl" / "include" / "zl2_defs.vh"


def codes(prefix, skip=()):
    """Names of the sized localparams PREFIX_* of zl2_defs.vh, lower case without the prefix, by value."""
    found = re.findall(rf"localparam\s+{prefix}_(\w+)\s*=\s*\d+'d(\d+)\s*;", DEFS.read_text())
    named = {int(value): name.lower() for name, value in found if name not in skip}
    assert named and sorted(named) == list(range(len(named))), f"{prefix} codes of zl2_defs.vh are not 0 to N-1"
    return tuple(named[value] for value in range(len(named)))


# Ring ops that sort the ingress slot picks
SLOT_OPS = {"RD_SHARED": "request", "RD_UNIQUE": "request", "UPGRADE": "request", "WRITEBACK": "writeback",
            "MAINT": "maintenance", "SNP_ACK": "snoop_answer", "COMP_ACK": "completion_ack"}
SLOT_KINDS = {int(re.search(rf"localparam\s+OP_{op}\s*=\s*\d+'d(\d+)", DEFS.read_text()).group(1)): kind
              for op, kind in SLOT_OPS.items()}
LANE_D_SOURCES = ("repair", "tracker", "fill", "replay")
LANE_D_KINDS = LANE_D_SOURCES + ("request", "writeback", "maintenance", "snoop_answer", "completion_ack",
                                 "other_slot")
XF_OPS = codes("XF")
MIG_SUBS = codes("MIG", skip=("SUB_DATAPATH_MIN",))
EOP_KINDS = codes("EOP")
MOVER_OUTSTANDING = 16


def mig_sub(flit, ring_data_w):
    """Sub-operation of a MIG flit, the low bits of its aux field just above the data."""
    sub = (flit >> ring_data_w) & 0x1f
    return MIG_SUBS[sub] if sub < len(MIG_SUBS) else f"sub_{sub}"


def bank_endpoint(geometry, bank):
    return geometry.bank_stop(bank) << 2 | (1 + (bank & 1))


class DataRingShare:
    """What each data ring link carries in every cycle of a window: a DAT flit, a MIG flit or nothing.

    A slot is {valid, reserved, reserving stop, flit}, and a flit's header
    sits above the data with lane, dst and src at its top. DAT flits from
    or to a bank of the pair are counted apart from those in transit.
    """

    def __init__(self, bench, banks):
        self.dut = bench.dut
        self.stops = bench.geometry.num_stops
        self.slot_w = len(self.dut.cw_data_slot) // self.stops
        self.lane_bit = self.slot_w - 2 - 4 - 1
        self.pair = {bank_endpoint(bench.geometry, bank) for bank in banks}
        self.counts = {(direction, stop): [0, 0, 0, 0] for direction in ("cw", "ccw") for stop in range(self.stops)}
        self.cycles = 0
        self.running = False

    async def run(self):
        self.running = True
        while self.running:
            await RisingEdge(self.dut.clk)
            self.cycles += 1
            for direction, signal in (("cw", self.dut.cw_data_slot), ("ccw", self.dut.ccw_data_slot)):
                slots = int(signal.value)
                for stop in range(self.stops):
                    slot = slots >> (stop * self.slot_w)
                    if not (slot >> (self.slot_w - 1)) & 1:
                        kind = 2
                    elif (slot >> self.lane_bit) & 1:
                        kind = 1
                    else:
                        dst = (slot >> (self.lane_bit - 6)) & 0x3f
                        src = (slot >> (self.lane_bit - 12)) & 0x3f
                        kind = 0 if dst in self.pair or src in self.pair else 3
                    self.counts[(direction, stop)][kind] += 1

    def figures(self):
        """Per link that carried MIG flits: the shares of DAT (pair and transit), MIG and empty slots."""
        links = {}
        for (direction, stop), (pair, mig, empty, transit) in self.counts.items():
            if mig and self.cycles:
                links[f"{direction} out of stop {stop}"] = {
                    "dat_pair": round(pair / self.cycles, 3), "dat_transit": round(transit / self.cycles, 3),
                    "mig": round(mig / self.cycles, 3), "empty": round(empty / self.cycles, 3),
                    "left_to_mig": round(1 - (pair + transit) / self.cycles, 3)}
        least = min((link["left_to_mig"] for link in links.values()), default=None)
        return {"cycles": self.cycles, "links": links, "least_left_to_mig": least}


class PassCounters:
    """Lane-D and lane-E picks and MSHR occupancy of every bank, and AXI R beats of both bridges.

    Counting starts at the traffic start and ends case.stop cycles later,
    the window of the port load, once the pass has set that stop.
    """

    NAMES = ("pick_repair", "pick_tracker", "pick_fill", "pick_replay", "pick_slot", "slot_flit", "pick_engine",
             "mshr_entry_free", "mshr_miss_valid", "mshr_miss_ready")

    def __init__(self, bench, case):
        self.bench = bench
        self.case = case
        self.banks = range(bench.geometry.num_banks)
        self.handles = {bank: bank_probes(bench, bank, self.NAMES) for bank in self.banks}
        self.mshr_entries = len(self.handles[0]["mshr_entry_free"])

        # A control flit ends with op, src, dst and lane (5, 6, 6 and 2 bits)
        self.op_lsb = len(self.handles[0]["slot_flit"]) - 19
        self.picks = {bank: dict.fromkeys(LANE_D_KINDS, 0) for bank in self.banks}
        self.engine = dict.fromkeys(self.banks, 0)
        self.mshr = dict.fromkeys(self.banks, 0)
        self.mshr_stalled = dict.fromkeys(self.banks, 0)
        self.r_busy = [0, 0]
        self.cycles = 0
        self.running = True

    async def run(self):
        dut = self.bench.dut
        rvalid = (dut.m_axi0_rvalid, dut.m_axi1_rvalid)
        rready = (dut.m_axi0_rready, dut.m_axi1_rready)
        while self.running:
            await RisingEdge(dut.clk)
            if self.case.stop is not None and self.cycles >= self.case.stop:
                break
            self.cycles += 1
            for bridge in range(2):
                if int(rvalid[bridge].value) and int(rready[bridge].value):
                    self.r_busy[bridge] += 1
            for bank, handle in self.handles.items():
                picks = self.picks[bank]
                for source in LANE_D_SOURCES:
                    if int(handle[f"pick_{source}"].value):
                        picks[source] += 1
                if int(handle["pick_slot"].value):
                    op = (int(handle["slot_flit"].value) >> self.op_lsb) & 0x1f
                    picks[SLOT_KINDS.get(op, "other_slot")] += 1
                if int(handle["pick_engine"].value):
                    self.engine[bank] += 1
                free = bin(int(handle["mshr_entry_free"].value)).count("1")
                self.mshr[bank] += self.mshr_entries - free
                if int(handle["mshr_miss_valid"].value) and not int(handle["mshr_miss_ready"].value):
                    self.mshr_stalled[bank] += 1
        self.running = False

    def figures(self):
        cycles = max(self.cycles, 1)
        return {
            "cycles": self.cycles,
            "lane_d": {str(bank): round(sum(picks.values()) / cycles, 3) for bank, picks in self.picks.items()},
            "lane_d_kinds": {str(bank): {kind: count for kind, count in picks.items() if count}
                             for bank, picks in self.picks.items()},
            "lane_e": {str(bank): round(count / cycles, 3) for bank, count in self.engine.items()},
            "mshr_mean": {str(bank): round(total / cycles, 2) for bank, total in self.mshr.items()},
            "mshr_entries": self.mshr_entries,
            "mshr_input_stalled": {str(bank): round(count / cycles, 3) for bank, count in self.mshr_stalled.items()},
            "r_busy": [round(count / cycles, 3) for count in self.r_busy],
        }


class SwapProbe:
    """Events of one swap at each bank of the pair, counted from the PIN_CMD write.

    The permit, the mover's commands and their ends, the lock, the lane-E
    picks of the stream and why lane E lost a cycle, the MIG lines and
    handoffs, the swap engine's messages and the replays after the unlock.
    Each lost cycle is put down to the first rule that holds, in the order
    of LOST_CAUSES, and a cycle without an offer to the mover's state.
    """

    NAMES = ("xf_cmd_valid", "xf_cmd_ready", "xf_cmd_op", "xf_done_valid", "lock_valid", "mover_rx_valid",
             "mover_rx_flit", "mover_tx_valid", "mover_tx_ready", "mover_tx_flit", "eop_rsp_valid", "eop_rsp_retry",
             "eop_rsp_kind", "park_valid", "park_ready", "mover_credits",
             "mover_inflight", "window_head_valid", "mover_seq_running", "mover_retry_valid", "engine_rx_valid",
             "engine_rx_flit", "engine_tx_valid", "engine_tx_ready", "engine_tx_flit", "table_rsp_valid",
             "pick_repair", "pick_tracker", "pick_fill", "pick_slot", "pick_replay", "pick_engine", "tag_read",
             "engine_offer", "engine_room",
             "engine_wbuf_room", "demand_held_by_engine", "engine_queue_valid",
             "engine_ev_quota_full", "drained", "drain_tracker", "drain_evict")
    LOST_CAUSES = ("sub_bank_or_ports", "write_buffer", "held_by_demand", "holding_register", "other")
    IDLE_CAUSES = ("outstanding", "credits", "window", "retry", "mover")

    def __init__(self, bench, banks, written):
        self.bench = bench
        self.written = written
        self.ring_data_w = bench.geometry.ring_data_w
        self.df_w = len(bank_probes(bench, banks[0], ["mover_tx_flit"])["mover_tx_flit"])
        self.handles = {bank: bank_probes(bench, bank, self.NAMES) for bank in banks}
        self.state = {bank: {"op": None, "commands": [], "events": {}, "lock": [],
                             "lane_e": {"cycles": 0, "offered": 0, "picks": 0, "installs": 0, "queue": 0,
                                        "quota_full": 0,
                                        "lost": dict.fromkeys(self.LOST_CAUSES, 0),
                                        "idle": dict.fromkeys(self.IDLE_CAUSES, 0), "retries": {}},
                             "rx": {}, "tx": {}, "parked": 0, "replays": 0, "locked": False}
                      for bank in banks}
        self.running = True

    def mark(self, bank, name, first_only=False):
        events = self.state[bank]["events"]
        if first_only and name in events:
            return
        events[name] = self.bench.cycle - self.written

    def tally(self, table, key):
        now = self.bench.cycle - self.written
        entry = table.setdefault(key, [now, now, 0])
        entry[1] = now
        entry[2] += 1

    async def run(self):
        dut = self.bench.dut
        while self.running:
            await RisingEdge(dut.clk)
            request = int(dut.arb_req_valid.value)
            answer = int(dut.arb_rsp_valid.value) & int(dut.arb_rsp_ok.value)
            release = int(dut.arb_release.value)
            for bank, handle in self.handles.items():
                self.sample(bank, handle, request >> bank & 1, answer >> bank & 1, release >> bank & 1)

    def sample(self, bank, handle, request, answer, release):
        state = self.state[bank]
        if request:
            self.mark(bank, "permit_request", first_only=True)
        if answer:
            self.mark(bank, "permit", first_only=True)
        if release:
            self.mark(bank, "permit_release")

        # Mover commands and locks
        if int(handle["xf_cmd_valid"].value) and int(handle["xf_cmd_ready"].value):
            op = XF_OPS[int(handle["xf_cmd_op"].value)]
            state["op"] = op
            state["commands"].append([op, self.bench.cycle - self.written, None])
            self.mark(bank, f"{op}_start")
        if int(handle["xf_done_valid"].value) and state["commands"]:
            state["commands"][-1][2] = self.bench.cycle - self.written
            self.mark(bank, f"{state['op']}_done")
        lock = int(handle["lock_valid"].value)
        locked = lock != 0
        if locked != state["locked"]:
            state["lock"].append(self.bench.cycle - self.written)
            self.mark(bank, "lock" if locked else "unlock")
            state["locked"] = locked

        # The drain runs beside the stream. The last cycle in which a tracker
        # entry or an eviction entry held a line of a locked frame shows
        # which of the two set its length.
        if locked and "drained" not in state["events"]:
            if int(handle["drain_tracker"].value) & lock:
                self.mark(bank, "drain_tracker_last")
            if int(handle["drain_evict"].value) & lock:
                self.mark(bank, "drain_evict_last")
            if int(handle["drained"].value):
                self.mark(bank, "drained")

        # Lane E while the stream runs
        streaming = state["op"] == "stream" and "stream_done" not in state["events"]
        lane = state["lane_e"]
        if streaming:
            lane["cycles"] += 1
            queued = bin(int(handle["engine_queue_valid"].value)).count("1")
            lane["queue"] += queued
            lane["quota_full"] += int(handle["engine_ev_quota_full"].value)
            # Lane D reads a tag word without a demand pick only for an install
            demand = any(int(handle[f"pick_{source}"].value)
                         for source in ("repair", "tracker", "fill", "slot", "replay"))
            lane["installs"] += int(handle["tag_read"].value) and not demand
            if int(handle["pick_engine"].value):
                lane["picks"] += 1
                lane["offered"] += 1
                self.mark(bank, "first_lane_e", first_only=True)
                self.mark(bank, "last_lane_e")
            elif int(handle["engine_offer"].value):
                lane["offered"] += 1
                lane["lost"][self.lost_cause(handle)] += 1
            elif queued:
                # Queued, but no entry fits beside lane D's pick and the
                # stage B writes, or every fitting entry needs the shared
                # ports while lane D picks
                lane["offered"] += 1
                lane["lost"]["sub_bank_or_ports"] += 1
            else:
                lane["idle"][self.idle_cause(handle)] += 1
        if int(handle["eop_rsp_valid"].value) and int(handle["eop_rsp_retry"].value):
            kind = EOP_KINDS[int(handle["eop_rsp_kind"].value)]
            lane["retries"][kind] = lane["retries"].get(kind, 0) + 1

        # MIG flits of the mover and of the swap engine
        rx = int(handle["mover_rx_valid"].value)
        if rx:
            flits = int(handle["mover_rx_flit"].value)
            for port in range(2):
                if rx >> port & 1:
                    sub = mig_sub(flits >> (port * self.df_w), self.ring_data_w)
                    self.tally(state["rx"], sub)
        if int(handle["mover_tx_valid"].value) and int(handle["mover_tx_ready"].value):
            self.tally(state["tx"], mig_sub(int(handle["mover_tx_flit"].value), self.ring_data_w))
        rx = int(handle["engine_rx_valid"].value)
        if rx:
            flits = int(handle["engine_rx_flit"].value)
            for port in range(2):
                if rx >> port & 1:
                    self.tally(state["rx"], "engine_" + mig_sub(flits >> (port * self.df_w), self.ring_data_w))
        if int(handle["engine_tx_valid"].value) and int(handle["engine_tx_ready"].value):
            self.tally(state["tx"], "engine_" + mig_sub(int(handle["engine_tx_flit"].value), self.ring_data_w))
        if int(handle["table_rsp_valid"].value):
            self.tally(state["rx"], "table_answer")

        # Parked requests and replays
        if int(handle["park_valid"].value) and int(handle["park_ready"].value):
            state["parked"] += 1
        if int(handle["pick_replay"].value):
            state["replays"] += 1
            self.mark(bank, "first_replay", first_only=True)
            self.mark(bank, "last_replay")

    @staticmethod
    def lost_cause(handle):
        if not int(handle["engine_wbuf_room"].value):
            return "write_buffer"
        if int(handle["pick_replay"].value) or int(handle["demand_held_by_engine"].value):
            return "held_by_demand"
        if not int(handle["engine_room"].value):
            return "holding_register"
        return "other"

    @staticmethod
    def idle_cause(handle):
        if int(handle["mover_inflight"].value) >= MOVER_OUTSTANDING:
            return "outstanding"
        if int(handle["mover_retry_valid"].value):
            return "retry"
        if int(handle["mover_seq_running"].value) and not int(handle["mover_credits"].value):
            return "credits"
        if not int(handle["window_head_valid"].value):
            return "window"
        return "mover"

    def figures(self):
        banks = {}
        for bank, state in self.state.items():
            events = dict(state["events"])
            for table, prefix in ((state["rx"], "rx"), (state["tx"], "tx")):
                for sub, (first, last, count) in table.items():
                    events[f"{prefix}_{sub}_first"] = first
                    events[f"{prefix}_{sub}_last"] = last
            lane = state["lane_e"]
            offered = lane["offered"]
            banks[str(bank)] = {
                "events": dict(sorted(events.items(), key=lambda item: item[1])),
                "commands": state["commands"],
                "lock_changes": state["lock"],
                "flits": {f"rx_{sub}": entry[2] for sub, entry in state["rx"].items()}
                | {f"tx_{sub}": entry[2] for sub, entry in state["tx"].items()},
                "lane_e": {"stream_cycles": lane["cycles"], "offered": offered, "picks": lane["picks"],
                           "lane_d_installs": lane["installs"],
                           "pick_rate_offered": round(lane["picks"] / offered, 3) if offered else None,
                           "queue_mean": round(lane["queue"] / lane["cycles"], 2) if lane["cycles"] else None,
                           "lost": lane["lost"], "idle": lane["idle"], "retries": lane["retries"],
                           "eviction_quota_full": lane["quota_full"]},
                "parked": state["parked"],
                "replays": state["replays"],
                "lock_segments": self.segments(events),
            }
        return banks

    @staticmethod
    def segments(events):
        """Lengths of the lock's phases at one bank, and the longest."""
        marks = [("lock", "settle"), ("lock_done", "to_first_lane_e"), ("first_lane_e", "stream"),
                 ("last_lane_e", "stream_end"), ("stream_done", "to_unlock"), ("unlock_start", "unlock")]
        ends = [name for name, _ in marks[1:]] + ["unlock"]
        segments = {}
        for (begin, label), end in zip(marks, ends):
            if begin in events and end in events:
                segments[label] = events[end] - events[begin]
        if "lock" in events and "unlock" in events:
            segments["lock_time"] = events["unlock"] - events["lock"]
        # The drain overlaps the phases above, so it is not one of them
        if "lock" in events and "drained" in events:
            segments["drain"] = events["drained"] - events["lock"]
        phases = {name: value for name, value in segments.items() if name not in ("lock_time", "drain")}
        if phases:
            segments["longest"] = max(phases, key=phases.get)
        return segments


async def restart(bench, seed):
    """clk reset at the same pclk phase every time, with the bench's random state started over."""
    dut = bench.dut
    if not hasattr(bench, "phase_origin"):
        bench.phase_origin = get_sim_time("ns")
    while (get_sim_time("ns") - bench.phase_origin) % PHASE_NS:
        await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.rng.seed(seed)
    await bench.clk_cycles(RESET_CYCLES)
    dut.rst_n.value = 1
    await bench.wait_init()


async def run_plan(bench, plan, page_limit=None):
    runner = Runner(bench, plan, bench.cycle, page_limit)
    bench.traffic = runner.step
    while not runner.empty():
        await RisingEdge(bench.dut.clk)
    bench.stop_traffic()
    await settle(bench)
    return runner


async def settle(bench):
    """Drain, drop every L1 line, and drain again."""
    await bench.drain()
    for core in bench.cores:
        for line in list(core.held_lines()):
            core.evict(line << 6)
    await bench.drain()


async def one_bank_setup(bench, case):
    """Put the page in a frame of its own home bank other than its own, unpinned, behind seven pins.

    The page goes to the far bank and back, which leaves it in a frame that
    its home bank's frame choice gives it. Seven pages of its forward set
    are then pinned in place, so the set holds the page's mapping and seven
    pinned ones, and a pin in place of an eighth page must name the page's
    mapping as its victim.
    """
    page = case.page
    far = far_bank(bench, case.source)
    if case.far_fillers:
        await run_plan(bench, filler_plan(bench, case.far_fillers))
    await bench.pin_checked(page, far, expect="done")
    await bench.pin_checked(page, far, unpin=True, expect="done")
    await bench.pin_checked(page, case.source, expect="done")
    frame = bench.model.pages.frame_of(page)
    if frame == page:
        bench.fail(f"page {page:#x} pinned back to bank {case.source} came back to its own frame, "
                   f"so no one-bank swap can be made")
    await bench.pin_checked(page, case.source, unpin=True, expect="done")
    for other in case.family[:7]:
        await bench.pin_checked(other, case.source, expect="done")
    if case.full_frames:
        occupant = bench.model.pages.occupant_of(page)
        if occupant is None or occupant == page:
            bench.fail(f"frame {page:#x} holds {occupant} after the setup, expected another page so that the "
                       f"homing swap exchanges two full frames")
        case.occupant_lines = [line_address(occupant, line) for line in range(LINES_PER_PAGE)]


def filler_plan(bench, lines):
    """Loads of lines spread over the cores, two cycles apart on each."""
    cores = len(bench.cores)
    plan = {core: [] for core in range(cores)}
    for number, address in enumerate(lines):
        plan[number % cores].append(Planned(2 * (number // cores), number % cores, LOAD, address, False))
    return plan


async def status_idle(bench, after, homing=False, limit=20000):
    """Poll STATUS until bit 1 reads low, and give the cycle of that read.

    A homing swap starts only after the refused pin has ended, so for one
    the bit must first be seen high, within 300 cycles of cycle after.
    """
    start = bench.cycle
    seen = not homing
    while True:
        status = await bench.reg_read(regs.STATUS)
        if status & regs.STATUS_MIGRATING:
            seen = True
        elif seen:
            return bench.cycle
        elif bench.cycle - after > 300:
            bench.fail("no migration seen in STATUS within 300 cycles of the refused pin")
        if bench.cycle - start > limit:
            bench.fail(f"STATUS shows a migration running for {limit} cycles")


async def make_swap(bench, case, start):
    """Write PIN_CMD at its planned cycle and follow the swap to its end through the registers."""
    while bench.cycle < start + PIN_OFFSET:
        await RisingEdge(bench.dut.clk)
    written = bench.cycle
    share = DataRingShare(bench, case.banks)
    cocotb.start_soon(share.run())
    probe = SwapProbe(bench, case.banks, written)
    cocotb.start_soon(probe.run())
    await bench.reg_write(regs.PIN_CMD, case.source if case.one_bank else case.dest)
    status = await bench.pin_wait()
    ended = bench.cycle
    idle = await status_idle(bench, ended, homing=case.one_bank)
    share.running = False
    return {"status": status, "written": written, "pin_end": ended, "idle": idle, "ring": share.figures(),
            "probe": probe}


async def run_pass(bench, case, plan, swap):
    """One pass from reset: setup, warm-up, the planned traffic, and the swap if asked for."""
    await restart(bench, case.seed)
    if case.one_bank:
        await one_bank_setup(bench, case)
    target = case.family[7] if case.one_bank else case.page
    await bench.reg_write(regs.PIN_PAGE, target)
    migrations_before = await bank_counters(bench, regs.BANK_MIGRATIONS)
    await run_plan(bench, case.warm_plan())
    pages = bench.model.pages
    frames = dict(pages.forward)
    bank_of_page = {page: pages.bank_of_frame(frames.get(page, page)) for page in [case.page] + list(case.lines)}

    bench.model.history = []
    start = bench.cycle
    runner = Runner(bench, plan, start, case.page_limit)
    if swap is None:
        runner.stop_at(case.stop)
    bench.traffic = runner.step
    counters = PassCounters(bench, case)
    cocotb.start_soon(counters.run())
    task = cocotb.start_soon(make_swap(bench, case, start)) if swap else None
    while not runner.empty():
        await RisingEdge(bench.dut.clk)
        if task is not None and task.done() and case.stop is None:
            swap = task.result()
            case.stop = swap["idle"] - start + TAIL
            runner.stop_at(case.stop)
    if task is not None and not task.done():
        bench.fail(f"{case.name}: the planned traffic ({PLAN_CYCLES} cycles) ended before the swap")
    bench.stop_traffic()
    await settle(bench)
    counters.running = False
    if counters.cycles < case.stop:
        bench.fail(f"{case.name}: {counters.cycles} cycles of the pass were counted, fewer than the {case.stop} "
                   f"cycles of its load window")
    if swap is not None:
        swap["probe"].running = False
        swap["phases"] = swap.pop("probe").figures()

    result = {"start": start, "runner": runner, "served": runner.served(), "history": list(bench.model.history),
              "bank_of_page": bank_of_page, "swap": swap, "counters": counters.figures()}
    def bank_of_line(line):
        return pages.bank_of_frame(frames.get(line >> 6, line >> 6))

    result["load"] = bank_load(result["history"], bank_of_line, start, case.stop)
    if swap is not None:
        result["migrations"] = [after - before for after, before in
                                zip(await bank_counters(bench, regs.BANK_MIGRATIONS), migrations_before)]
        result["swapped"] = await learn_swap(bench, case, swap)
    return result


async def learn_swap(bench, case, swap):
    """Update the model's maps after the swap and give the pages it moved."""
    status = swap["status"]
    pages = bench.model.pages
    if case.one_bank:
        target = case.family[7]
        if is_done(status) or cause_of(status) != regs.PIN_CAUSE_TABLE_FULL:
            bench.fail(f"pin in place of page {target:#x} into a forward set of seven pins and one mapping "
                       f"ended with status {status:#x}, expected FAILED with cause {regs.PIN_CAUSE_TABLE_FULL}")
        pages.pin_failed(target, await bench.map_query(target))
        await bench.reg_write(regs.IRQ_STATUS, 1 << regs.IRQ_PIN_FAILED)
        before = pages.frame_of(case.page)
        await bench.sync_maps([case.page] + case.family)
        if pages.frame_of(case.page) != case.page:
            bench.fail(f"page {case.page:#x} still in frame {pages.frame_of(case.page):#x} after the refused pin, "
                       f"expected the homing swap to bring it back to its own frame")
        displaced = pages.occupant_of(before)
        return sorted({case.page} | ({displaced} if displaced is not None else set()))
    if not is_done(status):
        bench.fail(f"pin of page {case.page:#x} to bank {case.dest} failed with cause {cause_of(status)}")
    old = pages.frame_of(case.page)
    pages.pin_done(case.page, case.dest, await bench.map_query(case.page))
    displaced = pages.occupant_of(old)
    await bench.read_back(case.page_lines[::4])
    await settle(bench)
    return sorted({case.page} | ({displaced} if displaced is not None else set()))


def offered_load(case, plan):
    """Lane-D picks per cycle that the plan asks of each bank of the pair before the stop."""
    totals = {}
    for entries in plan.values():
        for entry in entries:
            if entry.cycle >= case.stop:
                continue
            bank = case.source if entry.page_request else entry.address >> 12 & (case.bench.geometry.num_banks - 1)
            cold = not entry.page_request and entry.address >> 12 not in case.lines
            totals[bank] = totals.get(bank, 0) + picks_per_request(float(entry.kind == STORE), float(cold))
    return {bank: totals.get(bank, 0) / case.stop for bank in case.banks}


def check_identical(bench, case, first, second, label):
    difference = first_difference(fingerprint(first["history"], first["start"]),
                                  fingerprint(second["history"], second["start"]))
    if difference is not None:
        bench.fail(f"{case.name} at {label} load: the two passes without a swap differ, first at "
                   f"{difference[0]} against {difference[1]} (core, op, line, issued, taken, answered, miss)")


def phase_table(phases, ring):
    """The swap's events at each bank, its lane-E figures and lock phases, and the ring links, as text rows."""
    banks = list(phases)
    names = {}
    for bank in banks:
        for name, cycle in phases[bank]["events"].items():
            names[name] = min(cycle, names.get(name, cycle))
    rows = [f"{'cycle from PIN_CMD':28}" + "".join(f"{'bank ' + bank:>12}" for bank in banks)]
    for name in sorted(names, key=names.get):
        cells = [phases[bank]["events"].get(name) for bank in banks]
        rows.append(f"{name:28}" + "".join(f"{'-' if cell is None else cell:>12}" for cell in cells))
    for bank in banks:
        lane = phases[bank]["lane_e"]
        rows.append(f"bank {bank} lane E in the stream: {lane['picks']} picks and {lane['lane_d_installs']} installs "
                    f"in lane D in {lane['stream_cycles']} cycles, "
                    f"{lane['offered']} offered (rate {lane['pick_rate_offered']}), queue mean {lane['queue_mean']}, "
                    f"lost {lane['lost']}, nothing offered {lane['idle']}, retries by kind {lane['retries']}, "
                    f"eviction quota full {lane['eviction_quota_full']} cycles")
        rows.append(f"bank {bank} lock phases {phases[bank]['lock_segments']}, parked {phases[bank]['parked']}, "
                    f"replays {phases[bank]['replays']}")
    for link, share in ring["links"].items():
        rows.append(f"{link}: DAT of the pair {share['dat_pair']}, DAT in transit {share['dat_transit']}, "
                    f"MIG {share['mig']}, empty {share['empty']}")
    return rows


def gains_by_phase(swap, baseline, window, swapped_pages, bank_of_page, events):
    """Other-page gains of each bank of the pair before its lock, under it and after the last unlock.

    After the commit the swapped page's own requests load the destination and
    leave the source, which the pass without the swap does not see, so the
    gains after the unlock mix the swap's cost with that move.
    """
    first, last = window
    locks = {bank: (first + marks["lock"], first + marks["unlock"]) for bank, marks in events.items()
             if "lock" in marks and "unlock" in marks}
    if not locks:
        return {}
    unlocked = max(end for _, end in locks.values())
    split = {}
    for key, request in swap.items():
        before = baseline.get(key)
        page = request.address >> 12
        bank = str(bank_of_page(page))
        if (bank not in locks or page in swapped_pages or before is None or request.granted < 0
                or before.granted < 0 or before.miss != request.miss or not first <= request.accepted <= last):
            continue
        phase = ("before_lock" if request.accepted < locks[bank][0]
                 else "locked" if request.accepted < unlocked else "after_unlock")
        gain = (request.granted - request.accepted) - (before.granted - before.accepted)
        split.setdefault(bank, {}).setdefault(phase, []).append(gain)
    return {bank: {phase: {"requests": len(gains), "max": max(gains), "mean": round(sum(gains) / len(gains), 1)}
                   for phase, gains in phases.items()}
            for bank, phases in split.items()}


async def measure(bench, case, load, label):
    """The swap pass and two passes without it at one load, and their figures."""
    plan = case.plan(load)
    case.stop = None
    swapped = await run_pass(bench, case, plan, swap=True)
    first = await run_pass(bench, case, plan, swap=None)
    second = await run_pass(bench, case, plan, swap=None)
    check_identical(bench, case, first, second, label)

    # Before the PIN_CMD write the passes must agree, and an answer that comes after it may differ
    written = swapped["swap"]["written"]
    early = []
    for key, request in swapped["served"].items():
        if request.accepted >= written:
            continue
        before = first["served"].get(key)
        fields = 4 if request.granted < written else 2
        if before is None or relative(request)[:fields] != relative(before)[:fields]:
            early.append(key)
    if early:
        bench.fail(f"{case.name} at {label} load: {len(early)} requests taken before the PIN_CMD write differ "
                   f"between the passes with and without the swap, first {swapped['served'][early[0]]} against "
                   f"{first['served'].get(early[0])}")

    swap = swapped["swap"]
    window = (swap["written"], swap["idle"])
    pages = set(swapped["swapped"])
    bank_of_page = first["bank_of_page"]
    figures = compare_passes(swapped["served"], first["served"], window, pages, case.banks,
                             lambda page: bank_of_page.get(page, -1), SWAP_SERVICE_LIMIT, OTHER_PAGE_GAIN_LIMIT)
    phases = {"pin_written": 0, "pin_end": swap["pin_end"] - swap["written"],
              "migration_idle": swap["idle"] - swap["written"]}
    for name, cycle in held_phases(swapped["served"], first["served"], window, pages).items():
        phases[name] = cycle if name == "held_requests" else cycle - swap["written"]
    swap_requests = list(swapped["served"].values())
    late = [request for key, request in swapped["served"].items()
            if request.address >> 12 in pages and request.accepted > window[1] and key in first["served"]
            and request.granted - request.accepted > first["served"][key].granted - first["served"][key].accepted + 8]
    waits = [request.accepted - request.issued for request in first["served"].values()]
    core_waits = [request.issued - request.planned for request in first["served"].values()]
    counters = first["counters"]
    figures.update({
        "offered_load": {str(bank): round(value, 3) for bank, value in offered_load(case, plan).items()},
        "baseline_port_wait_max": max(waits, default=None),
        "baseline_port_wait_mean": round(sum(waits) / len(waits), 1) if waits else None,
        "baseline_core_wait_mean": round(sum(core_waits) / len(core_waits), 1) if core_waits else None,
        "load": {str(bank): counters["lane_d"][str(bank)] for bank in case.banks},
        "load_swap_pass": {str(bank): swapped["counters"]["lane_d"][str(bank)] for bank in case.banks},
        "lane_e_load": {str(bank): counters["lane_e"][str(bank)] for bank in case.banks},
        "lane_e_load_swap_pass": {str(bank): swapped["counters"]["lane_e"][str(bank)] for bank in case.banks},
        "lane_d_kinds": {str(bank): counters["lane_d_kinds"][str(bank)] for bank in case.banks},
        "port_load": {str(bank): round(first["load"].get(bank, 0.0), 3) for bank in case.banks},
        "r_busy": counters["r_busy"],
        "mshr_mean": counters["mshr_mean"],
        "mshr_entries": counters["mshr_entries"],
        "counters_swap_pass": swapped["counters"],
        "swap_phases": swap["phases"],
        "phase_table": phase_table(swap["phases"], swap["ring"]),
        "phases": phases,
        "other_gain_by_phase": gains_by_phase(swapped["served"], first["served"], window, pages,
                                              lambda page: bank_of_page.get(page, -1),
                                              {bank: part["events"] for bank, part in swap["phases"].items()}),
        "swapped_pages": [f"{page:#x}" for page in sorted(pages)],
        "page_requests_dropped": swapped["runner"].dropped - first["runner"].dropped,
        "page_most_outstanding": most_outstanding(swap_requests, pages, window),
        "page_held_after_window": len(late),
        "migrations": swapped["migrations"],
        "data_ring_during_swap": swap["ring"],
        "traffic_cycles": case.stop,
        "identical_baselines": True,
    })
    bench.log.info("%s at %s load: %s", case.name, label, figures)
    if os.environ.get("ZL2_LATENCY_DUMP"):
        dump = {name: [list(request) for request in run["served"].values()]
                for name, run in (("swap", swapped), ("first", first))}
        (OUT / f"passes_{case.name}_{label}.json").write_text(json.dumps(dump))
    return figures


async def latency_case(dut, name, **options):
    bench = await new_bench(dut, SEED, capacity=32, **QUIET)
    case = Case(bench, name, SEED, **options)
    geometry = bench.geometry
    figures = {"build": geometry.parameters(), "pair": [case.source, case.dest],
               "hops": geometry.hops(geometry.bank_stop(case.source), geometry.bank_stop(case.dest)),
               "one_bank": case.one_bank, "page": f"{case.page:#x}"}
    # A pass run straight after the power-on reset differs from the same pass run after another one, so a
    # setup and warm-up without traffic goes first
    case.stop = 0
    await run_pass(bench, case, {core: [] for core in range(len(bench.cores))}, None)
    test = await measure(bench, case, TEST_LOAD, "test")
    high = await measure(bench, case, HIGH_LOAD, "high")
    figures["test_load"] = test
    figures["high_load"] = high

    # Checks of the measurement itself
    failures = []
    low, top = LOAD_RANGE
    for bank, value in test["load"].items():
        if not low <= value <= top:
            failures.append(f"bank {bank} picked a lane-D operation in {value:.3f} of the cycles without the swap, "
                            f"outside {low} to {top}")
    for bridge, value in enumerate(test["r_busy"]):
        if value > R_BUSY_LIMIT:
            failures.append(f"the R channel of bridge {bridge} was busy in {value:.3f} of the cycles without the "
                            f"swap, above {R_BUSY_LIMIT}")
    mshr_limit = MSHR_SHARE_LIMIT * test["mshr_entries"]
    for bank, value in test["mshr_mean"].items():
        if value > mshr_limit:
            failures.append(f"the MSHR of bank {bank} held {value:.2f} entries on average without the swap, "
                            f"above {mshr_limit:g}")
    if test["baseline_port_wait_mean"] is None or test["baseline_port_wait_mean"] > PORT_WAIT_LIMIT:
        failures.append(f"requests waited {test['baseline_port_wait_mean']} cycles on average at the cluster ports "
                        f"without the swap, above {PORT_WAIT_LIMIT}")
    if test["page_requests"] == 0 or test["other_requests"] == 0:
        failures.append(f"{test['page_requests']} requests to the swapped pages and {test['other_requests']} to "
                        f"other pages were compared")
    if case.parked and test["page_most_outstanding"] < case.parked:
        failures.append(f"at most {test['page_most_outstanding']} requests to the swapped page were outstanding "
                        f"at once, expected {case.parked}")
    if not all(test["migrations"][bank] >= 1 for bank in case.banks):
        failures.append(f"BANK_MIGRATIONS rose by {test['migrations']} over the swap")
    least = test["data_ring_during_swap"]["least_left_to_mig"]
    if not case.one_bank and (least is None or least < MIG_SHARE_BUDGET):
        failures.append(f"DAT left MIG {least} of the slots on the swap's path at the test load, below the "
                        f"{MIG_SHARE_BUDGET:.3f} that the lock budget assumes")

    # Targets
    misses = []
    if test["page_over_limit"]:
        misses.append(f"{test['page_over_limit']} of {test['page_requests']} requests to the swapped pages took "
                      f"more than {SWAP_SERVICE_LIMIT} cycles, the longest {test['page_serve_max']}")
    if test["other_over_limit"]:
        misses.append(f"{test['other_over_limit']} of {test['other_requests']} requests to other pages of banks "
                      f"{case.banks} gained more than {OTHER_PAGE_GAIN_LIMIT} cycles, the most "
                      f"{test['other_gain_max']}")
    figures["checks_passed"] = not failures
    figures["check_failures"] = failures
    figures["misses"] = misses
    record(name, figures)
    bench.finish(name)
    if failures or misses:
        bench.fail(f"{name}: " + "; ".join(failures + misses))


@cocotb.test()
async def test_swap_latency(dut):
    await latency_case(dut, "swap_latency")


@cocotb.test()
async def test_r1_farthest_pair(dut):
    await latency_case(dut, "r1_farthest_pair", dirty_page=True, fill_destination=True)


@cocotb.test()
async def test_r3_sixteen_parked(dut):
    await latency_case(dut, "r3_sixteen_parked", page_rate=0.2, page_stores=0.0, parked=16)


@cocotb.test()
async def test_one_bank_sixteen_parked(dut):
    await latency_case(dut, "one_bank_sixteen_parked", one_bank=True, page_rate=0.2, page_stores=0.0,
                       parked=16)


@cocotb.test()
async def test_one_bank_full_frames(dut):
    await latency_case(dut, "one_bank_full_frames", one_bank=True, page_rate=0.2, page_stores=0.0, parked=16,
                       full_frames=True)

