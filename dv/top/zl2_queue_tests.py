"""Top-level stress of one bank whose tracker stays full, checked against the reference model."""

import os

import cocotb

from bench import Bench
from model import OP_NAMES, RD_SHARED, RD_UNIQUE, UPGRADE, WRITEBACK
from zl2_top_tests import page_in_bank, pages_of, record, scaled

SEED = int(os.environ.get("ZL2_SEED", "1"))
SEEDS = [int(seed) for seed in os.environ.get("ZL2_SEEDS", str(SEED)).split(",")]

TRACKER_ENTRIES = 16
OFFER_TO_STAGE_C = 3
FARTHEST_HIT = 28
SNOOP_ANSWER = 16
AGENT_CREDITS = 2

# Bench allowance for one memory read with every AXI channel stalled at
# random, since neither specification bounds the memory
MEMORY_READ = 64

MAX_OUTSTANDING = 8
HOT_LINES = (0x07, 0x15, 0x2A)
HOT_WEIGHT = 12
CONFLICT_LINES = (0x05, 0x06, 0x28)
CONFLICT_PAGES = 24
QUIET_LINES = (0x0C, 0x31)
QUIET_PAGES = 8


def bank_slots(geometry):
    """Credited slots of a bank for every agent and every other bank, plus its local slot."""
    return AGENT_CREDITS * geometry.num_clusters + geometry.num_banks


def answer_limit(geometry):
    # A request is passed by at most the tracker entries held when it came, the other slots of its bank in
    # ticket order, the requests between the offer and stage C, one grant of its line per other slot
    # (architecture, Waiting requests) and the requests its own cluster had taken before it. Each of these
    # holds an entry for at most a farthest hit and its completion ack, a snoop answer and a memory read.
    slots = bank_slots(geometry)
    ahead = TRACKER_ENTRIES + (slots - 1) + OFFER_TO_STAGE_C + (slots - 1) + (2 * MAX_OUTSTANDING - 1)
    entry_hold = 2 * FARTHEST_HIT + SNOOP_ANSWER + MEMORY_READ
    return (ahead + 1) * entry_hold


def stress_lines(bench, bank):
    """Hot lines on one page, and lines of many pages that overflow three sets of the bank."""
    hot_page = page_in_bank(bench, bank, 700)
    hot = [hot_page << 12 | line << 6 for line in HOT_LINES]
    others = []
    for index in range(CONFLICT_PAGES):
        page = page_in_bank(bench, bank, 720 + index * bench.geometry.page_sets)
        others.extend(page << 12 | line << 6 for line in CONFLICT_LINES)
    for index in range(QUIET_PAGES):
        page = page_in_bank(bench, bank, 760 + index)
        others.extend(page << 12 | line << 6 for line in QUIET_LINES)
    return hot, others


@cocotb.test()
@cocotb.parametrize(seed=SEEDS)
async def test_tracker_queue_stress(dut, seed):
    bench = Bench(dut, seed, capacity=2 * MAX_OUTSTANDING, rdat_stall=0.3, rsp_stall=0.3, snp_stall=0.3,
                  req_gap=0.05, wdat_gap=0.2, axi_stall=0.3)
    geometry = bench.geometry
    bank = seed % geometry.num_banks
    hot, others = stress_lines(bench, bank)
    await bench.start(memory_pages=pages_of(hot + others))
    bench.model.history = []
    limit = answer_limit(geometry)
    crowded_level = TRACKER_ENTRIES + AGENT_CREDITS * geometry.num_clusters

    # Hot lines drawn HOT_WEIGHT times as often as any other line
    bench.random_traffic(hot * HOT_WEIGHT + others, rate=1.0, stores=0.35, evictions=0.15,
                         max_outstanding=MAX_OUTSTANDING)
    generate = bench.traffic
    watch = {"cycles": 0, "crowded": 0, "worst": 0}

    def step():
        generate()
        taken = [request for request in bench.model.outstanding() if request.accepted >= 0]
        watch["cycles"] += 1
        if len(taken) > crowded_level:
            watch["crowded"] += 1
        for request in taken:
            age = bench.cycle - request.accepted
            watch["worst"] = max(watch["worst"], age)
            if age > limit:
                bench.fail(f"core {request.core} {OP_NAMES[request.op]} of {request.line << 6:#x} taken at "
                           f"{request.accepted} has no answer after {age} cycles, limit {limit}")

    bench.traffic = step
    await bench.clk_cycles(scaled(12000))
    bench.stop_traffic()
    await bench.drain(limit=limit)

    # Clean every L1, then read every line back through one core
    for core in bench.cores:
        for line in list(core.held_lines()):
            core.evict(line << 6)
    await bench.drain(limit=limit)
    await bench.read_back(hot + others, core_index=seed % len(bench.cores))
    await bench.drain()

    history = bench.model.history
    answered = [request for request in history if request.granted >= 0]
    waits = sorted(request.granted - request.accepted for request in answered)
    kinds = {name: 0 for name in OP_NAMES.values()}
    for request in history:
        kinds[OP_NAMES[request.op]] += 1
    memory_reads = sum(monitor.reads for monitor in bench.axi)
    memory_writes = sum(monitor.write_count for monitor in bench.axi)
    crowded = watch["crowded"] / max(1, watch["cycles"])
    figures = {"bank": bank, "limit": limit, "worst_wait": waits[-1] if waits else None,
               "median_wait": waits[len(waits) // 2] if waits else None, "requests": kinds,
               "crowded_share": round(crowded, 3), "memory_reads": memory_reads, "memory_writes": memory_writes}
    bench.log.info("seed %d bank %d: %s", seed, bank, figures)
    record(f"tracker_queue_seed{seed}", figures)

    if waits and waits[-1] > limit:
        bench.fail(f"a request waited {waits[-1]} cycles for its answer, limit {limit}")
    for op in (RD_SHARED, RD_UNIQUE, UPGRADE, WRITEBACK):
        if not kinds[OP_NAMES[op]]:
            bench.fail(f"the traffic made no {OP_NAMES[op]} request")
    if memory_writes == 0:
        bench.fail("no dirty line was written to memory, so the bank never evicted under the load")
    if crowded < 0.5:
        bench.fail(f"more than {crowded_level} requests were open at bank {bank} in only {crowded:.0%} of the "
                   f"traffic cycles, which is too light to keep its tracker full")
    bench.finish(f"tracker_queue_seed{seed}")
