"""zl2_fifo against a Python queue, with random backpressure and resets."""

import os
import random
from collections import deque

import cocotb
import pytest

from common_bench import build_and_run, checker, rtl, sample, settle, start_clock

CYCLES = 12000


def traffic_phase(rng):
    """Push and pop probabilities for a stretch of cycles."""
    return rng.choice([(0.9, 0.9), (0.9, 0.2), (0.2, 0.9), (0.5, 0.5), (1.0, 0.0), (0.0, 1.0)])


@cocotb.test()
async def fifo_random_traffic(dut):
    depth = int(os.environ["FIFO_DEPTH"])
    width = int(os.environ["FIFO_WIDTH"])
    rng = random.Random(int(os.environ.get("BENCH_SEED", "11")))
    start_clock(dut, CYCLES + 200)

    queue = deque()
    dut.rst_n.value = 0
    dut.s_valid.value = rng.getrandbits(1)
    dut.s_data.value = rng.getrandbits(width)
    dut.m_ready.value = rng.getrandbits(1)
    for _ in range(3):
        await settle(dut)

    push_prob, pop_prob = traffic_phase(rng)
    in_reset = 0
    pushes = 0
    pops = 0
    full_cycles = 0
    for cycle in range(CYCLES):
        await settle(dut)
        if cycle % 97 == 0:
            push_prob, pop_prob = traffic_phase(rng)

        # Reset now and then in mid-traffic
        if in_reset:
            in_reset -= 1
        elif cycle > 100 and rng.random() < 0.002:
            in_reset = rng.randint(1, 3)
        dut.rst_n.value = 0 if in_reset else 1

        s_valid = int(rng.random() < push_prob)
        m_ready = int(rng.random() < pop_prob)
        data = rng.getrandbits(width)
        dut.s_valid.value = s_valid
        dut.s_data.value = data
        dut.m_ready.value = m_ready

        await sample()
        assert int(dut.count.value) == len(queue), f"cycle {cycle}: count"
        assert int(dut.s_ready.value) == int(len(queue) < depth), f"cycle {cycle}: s_ready"
        assert int(dut.m_valid.value) == int(len(queue) > 0), f"cycle {cycle}: m_valid"
        if queue:
            assert int(dut.m_data.value) == queue[0], f"cycle {cycle}: m_data"

        if in_reset:
            queue.clear()
            continue
        if len(queue) == depth:
            full_cycles += 1
        pop = m_ready and len(queue) > 0
        push = s_valid and len(queue) < depth
        if pop:
            queue.popleft()
            pops += 1
        if push:
            queue.append(data)
            pushes += 1

    dut._log.info("pushes %d pops %d full cycles %d", pushes, pops, full_cycles)
    assert pushes > CYCLES // 4 and pops > CYCLES // 4 and full_cycles > 100


@pytest.mark.parametrize("depth,width", [(2, 16), (5, 12)])
def test_common_fifo(depth, width):
    build_and_run(
        f"common_fifo_d{depth}",
        "zl2_fifo",
        rtl("zl2_fifo.v") + checker("zl2_fifo_checker.sv"),
        "test_common_fifo",
        parameters={"DEPTH": depth, "WIDTH": width},
        extra_env={"FIFO_DEPTH": str(depth), "FIFO_WIDTH": str(width)},
    )
