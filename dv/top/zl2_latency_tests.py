"""Swap latency at the top level: open-loop traffic, passes from reset, swap against no swap."""

import itertools
import json
import os
import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from model import LINES_PER_PAGE
from model import registers as regs
from model.traffic import (LOAD, STORE, Planned, Served, bank_load, compare_passes, first_difference, fingerprint,
                           held_phases, most_outstanding, operations_per_request, plan_traffic, relative)
from zl2_mig_tests import (OTHER_PAGE_GAIN_LIMIT, QUIET, SWAP_SERVICE_LIMIT, bank_counters, cause_of, far_bank,
                           forward_set_family, is_done, line_address, new_bench)
from zl2_top_tests import OUT, page_in_bank, record

SEED = int(os.environ.get("ZL2_SEED", "1"))

TEST_LOAD = 0.55
LOAD_RANGE = (0.40, 0.60)
HIGH_LOAD = 0.8
BACKGROUND_LOAD = 0.1
STORES = 0.5
COLD = 0.5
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
                 dirty_page=False, fill_destination=False, parked=0):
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

        pages = [self.page] + self.family + [line >> 12 for line in self.fillers] + list(self.lines)
        for page in pages:
            bench.memories[page & 1].write(page << 12, rng.randbytes(4096))

    def plan(self, load, stores=STORES, cold=COLD):
        bench = self.bench
        cores = list(range(len(bench.cores)))
        page_load = len(cores) * self.page_rate * operations_per_request(self.page_stores)
        loads = {bank: (load if bank in self.banks else BACKGROUND_LOAD) for bank in self.bank_pages}
        loads[self.source] = max(0.0, loads[self.source] - page_load)
        cold_lines = {bank: self.cold_lines(bank) for bank in self.bank_pages}
        return plan_traffic(self.seed * 7919 + int(load * 100), cores, PLAN_CYCLES, self.bank_pages, self.lines,
                            loads, stores, self.page_lines, self.page_rate, self.page_stores, cold, cold_lines)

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
        lines += [(address, LOAD) for address in self.fillers]
        lines += [(address, LOAD) for page_lines in self.lines.values() for address in page_lines]
        plan = {core: [] for core in range(cores)}
        for number, (address, kind) in enumerate(lines):
            core = number % cores
            plan[core].append(Planned(2 * (number // cores), core, kind, address, False))
        return plan


class DataRingShare:
    """What each data ring link carries in every cycle of a window: a DAT flit, a MIG flit or nothing.

    A slot is {valid, reserved, reserving stop, flit}, and a flit's lane bit
    is the top bit of its header, which sits above the data.
    """

    def __init__(self, bench):
        self.dut = bench.dut
        self.stops = bench.geometry.num_stops
        self.slot_w = len(self.dut.cw_data_slot) // self.stops
        self.lane_bit = self.slot_w - 2 - 4 - 1
        self.counts = {(direction, stop): [0, 0, 0] for direction in ("cw", "ccw") for stop in range(self.stops)}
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
                    else:
                        kind = (slot >> self.lane_bit) & 1
                    self.counts[(direction, stop)][kind] += 1

    def figures(self):
        """Per link that carried MIG flits: the shares of DAT, MIG and empty slots, and what DAT left to MIG."""
        links = {}
        for (direction, stop), (dat, mig, empty) in self.counts.items():
            if mig and self.cycles:
                links[f"{direction} out of stop {stop}"] = {
                    "dat": round(dat / self.cycles, 3), "mig": round(mig / self.cycles, 3),
                    "empty": round(empty / self.cycles, 3), "left_to_mig": round(1 - dat / self.cycles, 3)}
        least = min((link["left_to_mig"] for link in links.values()), default=None)
        return {"cycles": self.cycles, "links": links, "least_left_to_mig": least}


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
    share = DataRingShare(bench)
    cocotb.start_soon(share.run())
    await bench.reg_write(regs.PIN_CMD, case.source if case.one_bank else case.dest)
    status = await bench.pin_wait()
    ended = bench.cycle
    idle = await status_idle(bench, ended, homing=case.one_bank)
    share.running = False
    return {"status": status, "written": written, "pin_end": ended, "idle": idle, "ring": share.figures()}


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

    result = {"start": start, "runner": runner, "served": runner.served(), "history": list(bench.model.history),
              "bank_of_page": bank_of_page, "swap": swap}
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
    """Operations per cycle that the plan asks of each bank of the pair before the stop."""
    per_store = operations_per_request(1.0)
    totals = {}
    for entries in plan.values():
        for entry in entries:
            if entry.cycle >= case.stop:
                continue
            bank = case.source if entry.page_request else entry.address >> 12 & (case.bench.geometry.num_banks - 1)
            cold = not entry.page_request and entry.address >> 12 not in case.lines
            totals[bank] = totals.get(bank, 0) + (per_store if entry.kind == STORE else 1) + cold
    return {bank: totals.get(bank, 0) / case.stop for bank in case.banks}


def check_identical(bench, case, first, second, label):
    difference = first_difference(fingerprint(first["history"], first["start"]),
                                  fingerprint(second["history"], second["start"]))
    if difference is not None:
        bench.fail(f"{case.name} at {label} load: the two passes without a swap differ, first at "
                   f"{difference[0]} against {difference[1]} (core, op, line, issued, taken, answered, miss)")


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
    waits = [request.accepted - request.planned for request in first["served"].values()]
    figures.update({
        "offered_load": {str(bank): round(value, 3) for bank, value in offered_load(case, plan).items()},
        "baseline_port_wait_max": max(waits, default=None),
        "baseline_port_wait_mean": round(sum(waits) / len(waits), 1) if waits else None,
        "load": {str(bank): round(first["load"].get(bank, 0.0), 3) for bank in case.banks},
        "load_swap_pass": {str(bank): round(swapped["load"].get(bank, 0.0), 3) for bank in case.banks},
        "phases": phases,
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
            failures.append(f"bank {bank} took {value:.3f} operations per cycle without the swap, outside {low} "
                            f"to {top}")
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
    await latency_case(dut, "one_bank_sixteen_parked", one_bank=True, page_rate=0.12, page_stores=0.0,
                       parked=16)

