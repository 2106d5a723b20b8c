"""RAM wrappers against a dictionary of written words."""

import os
import random

import cocotb
import pytest

from common_bench import build_and_run, rtl, sample, settle, start_clock

WIDTH = 20
DEPTH = 24
CYCLES = 8000


@cocotb.test()
async def ram_sp_random(dut):
    rng = random.Random(51)
    start_clock(dut, CYCLES + 100)
    latency = 1 + int(os.environ["RAM_INPUT_REG"])
    contents = {}
    pending = [None] * latency
    reads = 0
    for cycle in range(CYCLES):
        await settle(dut)
        enable = int(rng.random() < 0.8)
        write = int(rng.random() < 0.5)
        address = rng.randrange(DEPTH) if rng.random() < 0.7 else rng.randrange(4)
        data = rng.getrandbits(WIDTH)
        dut.en.value = enable
        dut.we.value = write
        dut.addr.value = address
        dut.wdata.value = data
        await sample()

        # Read launched latency cycles ago
        expected = pending.pop(0)
        if expected is not None:
            assert int(dut.rdata.value) == expected, f"cycle {cycle}: rdata"
            reads += 1

        launched = None
        if enable and write:
            contents[address] = data
        elif enable and address in contents:
            launched = contents[address]
        pending.append(launched)
    assert reads > CYCLES // 4


@cocotb.test()
async def ram_1r1w_random(dut):
    rng = random.Random(53)
    start_clock(dut, CYCLES + 100)
    contents = {}
    pending = None
    reads = 0
    collisions = 0
    for cycle in range(CYCLES):
        await settle(dut)
        read = int(rng.random() < 0.7)
        write = int(rng.random() < 0.6)
        read_address = rng.randrange(DEPTH)
        write_address = read_address if rng.random() < 0.2 else rng.randrange(DEPTH)
        data = rng.getrandbits(WIDTH)
        dut.re.value = read
        dut.raddr.value = read_address
        dut.we.value = write
        dut.waddr.value = write_address
        dut.wdata.value = data
        await sample()

        if pending is not None:
            assert int(dut.rdata.value) == pending, f"cycle {cycle}: rdata"
            reads += 1

        # A read of the word written in the same cycle sees the old word
        pending = None
        if read and read_address in contents:
            pending = contents[read_address]
            if write and write_address == read_address:
                collisions += 1
        if write:
            contents[write_address] = data
    assert reads > CYCLES // 4 and collisions > 100


@pytest.mark.parametrize("input_reg", [0, 1])
def test_common_ram_sp(input_reg):
    build_and_run(
        f"common_ram_sp_{input_reg}",
        "zl2_ram_sp",
        rtl("zl2_ram_sp.v"),
        "test_common_ram",
        parameters={"WIDTH": WIDTH, "DEPTH": DEPTH, "INPUT_REG": input_reg},
        extra_env={"COCOTB_TEST_FILTER": "ram_sp_random", "RAM_INPUT_REG": str(input_reg)},
    )


def test_common_ram_1r1w():
    build_and_run(
        "common_ram_1r1w",
        "zl2_ram_1r1w",
        rtl("zl2_ram_1r1w.v"),
        "test_common_ram",
        parameters={"WIDTH": WIDTH, "DEPTH": DEPTH},
        extra_env={"COCOTB_TEST_FILTER": "ram_1r1w_random"},
    )
