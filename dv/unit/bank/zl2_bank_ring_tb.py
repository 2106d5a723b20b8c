"""Read-hit throughput of one bank with each agent's flits on their ring trip."""

import json
import os
from pathlib import Path

import cocotb

from model.coherence import I, RD_SHARED
from zl2_bank_bench import BankBench, Knobs, check

SEED = int(os.environ.get("ZL2_SEED", "1"))
FIGURES = os.environ.get("ZL2_FIGURES")

# The figure that test_bank_throughput asks of bank 0
HITS_PER_CYCLE = 0.8
LINES_PER_CORE = 8
WARMUP = 100
WINDOW = 400


@cocotb.test()
async def ring_hit_throughput(dut):
    """Every core reads each of its own lines again as soon as the last read of it is answered."""
    bench = BankBench(dut, SEED + 33, Knobs(ready_rate=1.0, eject_rate=1.0, ack_delay=(2, 2), credit_delay=(0, 0),
                                            snoop_delay=(1, 2), swap_beats=False, ring_trips=True))
    await bench.start()
    await bench.wait_init()
    cores = range(bench.geometry.num_cores)
    pages = bench.pages(len(cores))
    lines = {core: [pages[core] << 6 | offset * 7 for offset in range(LINES_PER_CORE)] for core in cores}

    # Bring every line in, then read it again as a hit once the copy is dropped
    for core in cores:
        for line in lines[core]:
            bench.agents[core // 2].new_request(core, RD_SHARED, line)
    await bench.drain()

    def issue():
        for core in cores:
            agent = bench.agents[core // 2]
            busy = agent.busy_lines(core)
            for line in lines[core]:
                if line in busy:
                    continue
                if bench.model.state(core, line) != I:
                    bench.model.drop(core, line)
                if agent.free_ids[core]:
                    agent.new_request(core, RD_SHARED, line)

    ingress = dut.u_ingress
    for _ in range(WARMUP):
        issue()
        await bench.step()

    # Where the requests wait: cycles without an offer, cycles with a
    # request in the tracker queue and the picks made in them
    start = len(bench.grant_times)
    empty = 0
    picks = 0
    queued = 0
    queued_picks = 0
    for _ in range(WINDOW):
        issue()
        await bench.step()
        offer = int(dut.u_tagdir.slot_valid.value)
        take = offer and int(dut.u_tagdir.slot_take.value)
        busy = int(ingress.queued_reg.value) != 0
        empty += not offer
        picks += take
        queued += busy
        queued_picks += busy and take
    served = len(bench.grant_times) - start
    await bench.drain()

    rate = served / WINDOW
    figures = {"hits": served, "cycles": WINDOW, "per_cycle": round(rate, 3), "offer_empty": empty,
               "picks": picks, "queue_busy": queued, "picks_while_queued": queued_picks, "retries": bench.retries}
    dut._log.info(f"ring hit throughput: {figures}")
    if FIGURES:
        Path(FIGURES).write_text(json.dumps(figures, indent=1, sort_keys=True))
    check(rate >= HITS_PER_CYCLE, f"{served} hits in {WINDOW} cycles, {rate:.3f} per cycle, "
          f"below {HITS_PER_CYCLE}")
