"""zl2_rr_arb against a rotating-pointer model, with fairness bounds."""

import os
import random

import cocotb
import pytest

from common_bench import build_and_run, checker, rtl, sample, settle, start_clock

CYCLES = 6000


class RoundRobin:
    def __init__(self, size):
        self.size = size
        self.pointer = 0

    def grant(self, request):
        for offset in range(self.size):
            candidate = (self.pointer + offset) % self.size
            if (request >> candidate) & 1:
                return candidate
        return None

    def accept(self, granted):
        self.pointer = (granted + 1) % self.size


async def reset(dut, rng, size):
    await settle(dut)
    dut.rst_n.value = 0
    dut.request.value = rng.getrandbits(size)
    dut.accept.value = rng.getrandbits(1)
    for _ in range(2):
        await settle(dut)
    dut.rst_n.value = 1


async def step(dut, model, request, accept):
    """Drives one cycle, checks the grant and returns the granted index or None."""
    await settle(dut)
    dut.request.value = request
    dut.accept.value = accept
    await sample()
    expected = model.grant(request)
    grant = int(dut.grant.value)
    expected_vector = 0 if expected is None else 1 << expected
    assert grant == expected_vector, f"request {request:#x}: grant {grant:#x}, expected {expected_vector:#x}"
    if accept and expected is not None:
        model.accept(expected)
    return expected


@cocotb.test()
async def arb_random_requests(dut):
    size = int(os.environ["ARB_N"])
    rng = random.Random(41)
    dut.rst_n.value = 0
    start_clock(dut, CYCLES + 100)
    await reset(dut, rng, size)
    model = RoundRobin(size)
    for cycle in range(CYCLES):
        if cycle % 1500 == 1499:
            await reset(dut, rng, size)
            model = RoundRobin(size)
        await step(dut, model, rng.getrandbits(size), int(rng.random() < 0.6))


@cocotb.test()
async def arb_fairness(dut):
    """Requesters hold their request until accepted. None waits more than N-1 accepts."""
    size = int(os.environ["ARB_N"])
    rng = random.Random(43)
    dut.rst_n.value = 0
    start_clock(dut, CYCLES + 100)
    await reset(dut, rng, size)
    model = RoundRobin(size)

    # Everyone asking all the time is served strictly in turn
    order = []
    for _ in range(3 * size):
        order.append(await step(dut, model, (1 << size) - 1, 1))
    assert order == [i % size for i in range(3 * size)], f"grant order {order}"

    waiting = 0
    passed_over = [0] * size
    worst = 0
    for _ in range(CYCLES):
        for requester in range(size):
            if rng.random() < 0.3:
                waiting |= 1 << requester
        accept = int(rng.random() < 0.7)
        granted = await step(dut, model, waiting, accept)
        if accept and granted is not None:
            waiting &= ~(1 << granted)
            passed_over[granted] = 0
            for requester in range(size):
                if (waiting >> requester) & 1:
                    passed_over[requester] += 1
                    worst = max(worst, passed_over[requester])
        assert worst <= size - 1, f"a requester was passed over {worst} times"
    dut._log.info("worst wait %d accepts", worst)
    assert worst == size - 1


@pytest.mark.parametrize("size", [4, 5])
def test_common_rr_arb(size):
    build_and_run(
        f"common_rr_arb_n{size}",
        "zl2_rr_arb",
        rtl("zl2_rr_arb.v") + checker("zl2_rr_arb_checker.sv"),
        "test_common_rr_arb",
        parameters={"N": size},
        extra_env={"ARB_N": str(size)},
    )
