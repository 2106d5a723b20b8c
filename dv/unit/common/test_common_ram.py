"""RAM wrappers against a dictionary of written words.

Read data is valid in the cycle after the read only, as on the macros. In
every later cycle the model must return another value, so a late use fails.
"""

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
    held = None
    reads = 0
    stale = set()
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

        # Read launched latency cycles ago, else the last word read must be gone
        launched_read, expected = pending.pop(0) or (False, None)
        if expected is not None:
            assert int(dut.rdata.value) == expected, f"cycle {cycle}: rdata"
            reads += 1
            held = expected
        elif launched_read:
            held = None
        elif held is not None:
            assert int(dut.rdata.value) != held, f"cycle {cycle}: rdata held past its cycle"
            stale.add(int(dut.rdata.value))

        launch = None
        if enable and write:
            contents[address] = data
        elif enable:
            launch = (True, contents.get(address))
        pending.append(launch)
    assert reads > CYCLES // 4 and len(stale) > CYCLES // 10


@cocotb.test()
async def ram_1r1w_random(dut):
    rng = random.Random(53)
    start_clock(dut, CYCLES + 100)
    contents = {}
    pending = None
    held = None
    reads = 0
    stale = set()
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
        elif held is not None:
            assert int(dut.rdata.value) != held, f"cycle {cycle}: rdata held past its cycle"
            stale.add(int(dut.rdata.value))

        # A read of the word written in the same cycle sees the old word
        pending = None
        if read:
            pending = contents.get(read_address)
            held = pending
            if pending is not None and write and write_address == read_address:
                collisions += 1
        if write:
            contents[write_address] = data
    assert reads > CYCLES // 4 and collisions > 100 and len(stale) > CYCLES // 10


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
