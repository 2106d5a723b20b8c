"""Top-level tests of misses caught by swaps and of a line that every core fights over."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from bench import Bench
from model import I, M, OP_NAMES, SNOOP_INVALIDATE, WRITEBACK
from model import registers as regs
from zl2_mig_tests import cause_of, finish, flush_cores, is_done, line_address
from zl2_top_tests import page_in_bank, record, scaled

SEED = int(os.environ.get("ZL2_SEED", "1"))
SEEDS = [int(seed) for seed in os.environ.get("ZL2_SEEDS", str(SEED)).split(",")]

# Line indexes of the exchange test, odd for odd seeds and even for even
# ones, so that each bank of the pair extracts the line in some seed
EXCHANGE_INDEXES = {1: 0x35, 0: 0x36}

# Counter entries of one page set
COUNTER_WAYS = 16

# The specification gives no bound for a busy line, so a waiting request may
# see the line granted once to every other core
GRANTS_PER_OTHER_CORE = 1

# Cycles that every request still open may take once memory answers again
ANSWER_LIMIT = 4000


def unanswered(bench):
    requests = bench.model.outstanding()
    return "; ".join(f"core {r.core} tag {r.ident} {OP_NAMES[r.op]} {r.line << 6:#x} issued {r.issued} "
                     f"taken {r.accepted}" for r in requests) or "none"


async def wait_answers(bench, accesses, limit, what):
    """Wait until every access is done; fail with the requests left open after limit cycles."""
    start = bench.cycle
    while not all(access.done.is_set() for access in accesses):
        await RisingEdge(bench.dut.clk)
        if bench.cycle - start > limit:
            bench.fail(f"{what}: requests still open {limit} cycles later: {unanswered(bench)}")


async def wait_pin(bench, limit, what):
    """Poll PIN_STATUS until BUSY falls; fail with the open requests after limit cycles."""
    start = bench.cycle
    while True:
        status = await bench.reg_read(regs.PIN_STATUS)
        if not status & regs.PIN_BUSY:
            return status
        if bench.cycle - start > limit:
            bench.fail(f"{what}: PIN_STATUS still BUSY after {limit} cycles ({status:#x}), "
                       f"requests open: {unanswered(bench)}")


async def wait_miss(bench, access, limit=2000):
    """Wait until the request of access has made its AXI read."""
    start = bench.cycle
    while access.request is None or not access.request.miss:
        await RisingEdge(bench.dut.clk)
        if bench.cycle - start > limit:
            bench.fail(f"miss of {access.address:#x} made no AXI read within {limit} cycles")


def check_single_reads(bench, lines):
    """Each line is read from memory once, and again only after the L2 has evicted it.

    A swap evicts a moving line that finds no way in its destination set, with back-invalidation
    (doc/interface.rst, Swaps and maintenance), for example a line filled into its frame after the
    swap's scan (doc/architecture.rst, Line mover), and the next request for the line then reads
    memory again. Cores only load while the trace is kept, so an eviction shows in it as an AXI write of
    the line or as an invalidating snoop of a core that holds it. A read counts as a second read of
    the line unless such an eviction lies between it and the line's previous read.
    """
    reads = {line: [] for line in lines}
    evictions = {line: [] for line in lines}
    for event in bench.model.trace:
        cycle, kind, line = event[:3]
        if line not in reads:
            continue
        if kind == "read":
            reads[line].append(cycle)
        elif kind == "write" or (kind == "snoop" and event[4] == SNOOP_INVALIDATE):
            evictions[line].append(cycle)
    for line, cycles in reads.items():
        again = [later for earlier, later in zip(cycles, cycles[1:])
                 if not any(earlier < cycle < later for cycle in evictions[line])]
        if not cycles or again:
            bench.fail(f"line {line << 6:#x} was read from memory {len(cycles)} times (AXI read address at cycles "
                       f"{cycles}, L2 evictions at {evictions[line]}), expected once, or again only after an "
                       f"eviction")


async def warm(bench, page, lines):
    """Store to and read some lines of the page, so that its frame holds lines in several states."""
    cores = len(bench.cores)
    for number, index in enumerate(lines):
        address = line_address(page, index)
        await bench.access(number % cores, "store", address)
        await bench.access((number + 1) % cores, "load", address)


async def pin_away_and_back(bench, page, bank):
    """Pin the page to the bank and unpin it, so that it lives there unpinned; give its frame."""
    await bench.pin_checked(page, bank, expect="done")
    await bench.pin_checked(page, bank, unpin=True, expect="done")
    frame = bench.model.pages.frame_of(page)
    if bench.model.pages.bank_of_frame(frame) != bank:
        bench.fail(f"page {page:#x} lives in frame {frame:#x} after its pin to bank {bank}")
    return frame


# Exchange of a line whose two sides both have a miss open

@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_exchange_open_misses(dut, seed):
    """Page A (home 2) lives in frame F0 of bank 0 and page B (home 0) in frame F2 of bank 2. The
    same line of both pages misses while memory holds its data, two merged reads on A and one read
    on B, and a pin sends B to bank 0 into F0, so the swap exchanges F0 and F2 with a pending-miss
    record on each side of that line index."""
    bench = Bench(dut, seed, capacity=20)
    bench.options["cycle_limit"] = 60000
    geometry = bench.geometry
    index = EXCHANGE_INDEXES[seed % 2]
    page_a = page_in_bank(bench, 2, 900)
    page_b = page_in_bank(bench, 0, 901)
    fillers = [page_in_bank(bench, 0, 910 + k) for k in range(COUNTER_WAYS - 1)]
    await bench.start(memory_pages=[page_a, page_b] + fillers)
    bench.model.history = []
    warm_lines = [0x00, 0x01, 0x20, 0x3F, index ^ 1]
    touched = [line_address(page, line) for page in (page_a, page_b) for line in warm_lines]
    await warm(bench, page_a, warm_lines)
    await warm(bench, page_b, warm_lines)
    await flush_cores(bench)

    frame_a = await pin_away_and_back(bench, page_a, 0)
    frame_b = await pin_away_and_back(bench, page_b, 2)

    # Fifteen more pages fill bank 0's counter set, with A's entry the oldest
    filler_lines = [line_address(page, number) for number, page in enumerate(fillers)]
    for number, address in enumerate(filler_lines):
        await bench.access(number % 2, "load", address)
        await bench.access(number % 2, "evict", address)

    # Misses on the line of both pages while memory holds the data
    bench.model.trace = []
    bench.hold_read_data()
    address_a = line_address(page_a, index)
    address_b = line_address(page_b, index)
    first_a = bench.cores[2].load(address_a)
    await wait_miss(bench, first_a)
    second_a = bench.cores[3].load(address_a)
    miss_b = bench.cores[0].load(address_b)
    await wait_miss(bench, miss_b)
    await bench.clk_cycles(20)

    # The fillers hit in the L2 again, which leaves A's counter entry the oldest
    for number, address in enumerate(filler_lines):
        await bench.access(1, "load", address)
        await bench.access(1, "evict", address)
    for access in (first_a, second_a, miss_b):
        if access.done.is_set():
            bench.fail(f"read of {access.address:#x} completed while memory held its data")

    # B goes to bank 0. Memory answers after the pin has ended in seeds 1, 4,
    # 5 and 8, and while the swap runs in the others.
    written = await bench.pin_start(page_b, 0)
    bench.log.info("line %#x: pin of page B written at cycle %d", index, written)
    if (seed // 2) % 2 == 0:
        status = await wait_pin(bench, ANSWER_LIMIT, f"pin of page B {page_b:#x} to bank 0 with memory held")
        pin_ended = bench.cycle
        await bench.clk_cycles(bench.rng.randint(0, 100))
        released = bench.cycle
        bench.release_read_data()
    else:
        await bench.clk_cycles(bench.rng.randint(60, 400))
        released = bench.cycle
        bench.release_read_data()
        status = await wait_pin(bench, ANSWER_LIMIT, f"pin of page B {page_b:#x} to bank 0")
        pin_ended = bench.cycle
    bench.pin_log.append({"page": page_b, "bank": 0, "unpin": False, "status": status, "written": written,
                          "ended": bench.cycle, "moved": is_done(status)})
    bench.log.info("line %#x: pin written at cycle %d, ended %d, memory released %d", index, written, pin_ended,
                   released)
    if not is_done(status):
        bench.fail(f"pin of page B {page_b:#x} to bank 0 failed with cause {cause_of(status)}")
    answer = await bench.map_query(page_b)
    if answer.frame != frame_a:
        bench.fail(f"pin of page B took frame {answer.frame:#x}, not A's frame {frame_a:#x}: the counter set "
                   f"of bank 0 did not give up A's entry, so the exchange was not reached")
    bench.model.pages.pin_done(page_b, 0, answer)
    await wait_answers(bench, [first_a, second_a, miss_b], ANSWER_LIMIT, "exchange with open misses")
    check_single_reads(bench, [address_a >> 6, address_b >> 6])

    # Both fills sit where their pages now live, so another core hits
    await bench.access(1, "load", address_a)
    await bench.access(2, "load", address_b)
    check_single_reads(bench, [address_a >> 6, address_b >> 6])

    await bench.pin_checked(page_b, 0, unpin=True, expect="done")
    await flush_cores(bench)
    await bench.sync_maps([page_a, page_b])
    if bench.model.pages.frame_of(page_a) != frame_b:
        bench.fail(f"page A answers frame {bench.model.pages.frame_of(page_a):#x} after the swap, "
                   f"expected B's old frame {frame_b:#x}")
    await bench.read_back(touched + [address_a, address_b] + filler_lines, core_index=seed % len(bench.cores))
    await bench.drain()
    record(f"exchange_open_misses_seed{seed}", {"build": geometry.parameters(), "index": index,
                                                "release_after_pin": released - written,
                                                "pin_cycles": pin_ended - written, "frame_a": frame_a,
                                                "frame_b": frame_b, "cycles": bench.cycle})
    finish(bench, f"exchange_open_misses_seed{seed}")


# Swap whose incoming records meet a tracker full of demand records

@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_swap_records_meet_full_tracker(dut, seed):
    """Page Q (home 3) lives in bank 1 with sixteen misses open on it, and sixteen more misses of
    other pages of bank 3 load that bank's tracker, while memory holds every read. A pin then sends
    Q home to bank 3, which must find tracker entries for Q's records."""
    bench = Bench(dut, seed, capacity=24)
    bench.options["cycle_limit"] = 40000
    geometry = bench.geometry
    page_q = page_in_bank(bench, 3, 930)
    fresh = [page_in_bank(bench, 3, 940 + k) for k in range(16)]
    await bench.start(memory_pages=[page_q] + fresh)
    bench.model.history = []
    warm_lines = [0x20, 0x21, 0x3E]
    await warm(bench, page_q, warm_lines)
    await flush_cores(bench)
    await pin_away_and_back(bench, page_q, 1)

    # Sixteen lines of Q, each read by both cores of cluster 0
    bench.model.trace = []
    bench.hold_read_data()
    q_lines = [line_address(page_q, index) for index in range(16)]
    accesses = []
    for address in q_lines:
        accesses.append(bench.cores[0].load(address))
        accesses.append(bench.cores[1].load(address))
    await bench.clk_cycles(150)

    # One line of each of eight fresh pages of bank 3 per core of cluster 1
    fresh_lines = [line_address(page, bench.rng.randrange(64)) for page in fresh]
    for number, address in enumerate(fresh_lines):
        accesses.append(bench.cores[2 + number % 2].load(address))
    await bench.clk_cycles(150)

    written = await bench.pin_start(page_q, 3)
    await bench.clk_cycles(bench.rng.randint(200, 600))
    released = bench.cycle
    bench.log.info("pin of page Q written at cycle %d, memory released %d", written, released)
    bench.release_read_data()
    status = await wait_pin(bench, ANSWER_LIMIT, f"pin of page Q {page_q:#x} to bank 3")
    bench.pin_log.append({"page": page_q, "bank": 3, "unpin": False, "status": status, "written": written,
                          "ended": bench.cycle, "moved": is_done(status)})
    if not is_done(status):
        bench.fail(f"pin of page Q {page_q:#x} to bank 3 failed with cause {cause_of(status)}")
    bench.model.pages.pin_done(page_q, 3, await bench.map_query(page_q))
    await wait_answers(bench, accesses, ANSWER_LIMIT, "swap into a full tracker")
    check_single_reads(bench, [address >> 6 for address in q_lines + fresh_lines])

    await bench.pin_checked(page_q, 3, unpin=True, expect="done")
    await flush_cores(bench)
    await bench.sync_maps([page_q])
    touched = [line_address(page_q, index) for index in warm_lines]
    await bench.read_back(q_lines + fresh_lines + touched, core_index=seed % len(bench.cores))
    await bench.drain()
    record(f"swap_records_meet_full_tracker_seed{seed}", {"build": geometry.parameters(),
                                                          "release_after_pin": released - written,
                                                          "cycles": bench.cycle})
    finish(bench, f"swap_records_meet_full_tracker_seed{seed}")


# Every core fights over one line

def other_grants(requests):
    """For each answered request, the grants of the line to other cores while it waited."""
    grants = [(r.core, r.granted) for r in requests if r.op != WRITEBACK]
    counts = []
    for request in requests:
        seen = sum(1 for core, cycle in grants
                   if core != request.core and request.accepted < cycle < request.granted)
        counts.append((seen, request))
    return counts


@cocotb.test()
async def test_busy_line_starvation(dut):
    """Every core loops read unique, store and writeback on one line of the middle bank, and asks
    again as soon as its writeback go is taken. No request may see the line granted to the other
    cores more than once each while it waits."""
    bench = Bench(dut, SEED, capacity=6, rdat_stall=0.0, rsp_stall=0.0, snp_stall=0.0, req_gap=0.0,
                  wdat_gap=0.0, snoop_delay=0, data_delay=0, axi_stall=0.0, hints=0.0)
    geometry = bench.geometry
    cores = len(bench.cores)
    limit = GRANTS_PER_OTHER_CORE * (cores - 1)
    bench.options["cycle_limit"] = 40000
    home = geometry.num_banks // 2
    page = page_in_bank(bench, home, 960)
    address = line_address(page, 0x11)
    line = address >> 6
    await bench.start(memory_pages=[page])
    bench.model.history = []
    for core in bench.cores:
        core.reissue_after_go = True

    def step():
        for core in bench.cores:
            if core.busy(line) or len(core.free_tags) < 2:
                continue
            state = core.state(line)
            if state == I:
                core.store(address)
            elif state == M:
                core.evict(address)

    loop_cycles = scaled(2500)
    bench.traffic = step
    await bench.clk_cycles(loop_cycles)
    bench.stop_traffic()
    await bench.drain(limit=ANSWER_LIMIT)

    requests = [r for r in bench.model.history if r.line == line]
    counts = other_grants(requests)
    grants = [sum(1 for r in requests if r.core == core and r.op != WRITEBACK and r.granted >= 0)
              for core in range(cores)]
    worst, waiting = max(counts, key=lambda item: item[0])
    record("busy_line_starvation", {"build": geometry.parameters(), "cycles": loop_cycles, "grants": grants,
                                    "limit": limit, "worst": worst,
                                    "worst_request": f"core {waiting.core} {OP_NAMES[waiting.op]} taken "
                                                     f"{waiting.accepted} answered {waiting.granted}"})
    starved = [(seen, r) for seen, r in counts if seen > limit]
    if starved:
        listing = ", ".join(f"core {r.core} {OP_NAMES[r.op]} taken {r.accepted} answered {r.granted} saw {seen}"
                            for seen, r in sorted(starved, key=lambda item: -item[0])[:6])
        bench.fail(f"{len(starved)} requests for {address:#x} saw the line granted to other cores more than "
                   f"{limit} times while they waited (grants per core {grants}): {listing}")
    if min(grants) == 0:
        bench.fail(f"a core was never granted {address:#x} in {loop_cycles} cycles (grants per core {grants})")
    await bench.read_back([address])
    await bench.drain()
    finish(bench, "busy_line_starvation")
