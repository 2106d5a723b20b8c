"""zl2_sync latency and reset."""

import os
import random

import cocotb
import pytest

from common_bench import build_and_run, rtl, sample, settle, start_clock

CYCLES = 3000


@cocotb.test()
async def sync_latency(dut):
    stages = int(os.environ["SYNC_STAGES"])
    width = int(os.environ["SYNC_WIDTH"])
    rng = random.Random(61)
    start_clock(dut, CYCLES + 100)

    dut.rst_n.value = 0
    dut.d.value = rng.getrandbits(width)
    await settle(dut)
    await settle(dut)

    # Values seen at the flops' inputs, newest last. Reset fills the chain with zeros.
    history = [0] * stages
    for cycle in range(CYCLES):
        await settle(dut)
        in_reset = cycle % 700 in (350, 351)
        value = rng.getrandbits(width) if rng.random() < 0.5 else rng.choice([0, (1 << width) - 1])
        dut.rst_n.value = 0 if in_reset else 1
        dut.d.value = value
        await sample()
        assert int(dut.q.value) == history[-stages], f"cycle {cycle}: q"
        history = history + [value] if not in_reset else [0] * stages
        history = history[-stages:]


@pytest.mark.parametrize("stages", [2, 3])
def test_common_sync(stages):
    build_and_run(
        f"common_sync_s{stages}",
        "zl2_sync",
        rtl("zl2_sync.v"),
        "test_common_sync",
        parameters={"STAGES": stages, "WIDTH": 5},
        extra_env={"SYNC_STAGES": str(stages), "SYNC_WIDTH": "5"},
    )
