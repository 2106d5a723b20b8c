"""cocotb testbench for the ECC counts of zl2_data in zl2_bank_csr."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from zl2_data_tb import CODE_BITS, LINE_BITS, WAY_W, ram_index, sub_of

R_ECC_CORRECTED = 5
R_ECC_UNCORRECTABLE = 6


class CountBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sets = 1 << len(dut.rd_set)

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.drive()
        self.dut.s_sb_valid.value = 0
        self.dut.s_sb_addr.value = 0
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def drive(self, rd=None, wr=None, le_rd=None, le_poisoned=False):
        dut = self.dut
        for port, line in (("rd", rd), ("wr", wr and wr[0]), ("le_rd", le_rd)):
            getattr(dut, f"{port}_valid").value = int(line is not None)
            getattr(dut, f"{port}_set").value = 0 if line is None else line >> WAY_W
            getattr(dut, f"{port}_way").value = 0 if line is None else line & ((1 << WAY_W) - 1)
        dut.wr_data.value = wr[1] if wr is not None else 0
        dut.le_rd_poisoned.value = int(le_poisoned)

    async def step(self, **ports):
        self.drive(**ports)
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    def line_in(self, sub):
        while True:
            line = self.rng.randrange(self.sets << WAY_W)
            if sub_of(line) == sub:
                return line

    def flip(self, line, count):
        """Flip count bits of the first code word of line in the RAM."""
        handle = self.dut.u_data.g_sub[sub_of(line)].u_ram.mem[ram_index(line)]
        value = int(handle.value)
        for bit in self.rng.sample(range(CODE_BITS), count):
            value ^= 1 << bit
        handle.value = value

    async def counter(self, address):
        self.dut.s_sb_valid.value = 1
        self.dut.s_sb_addr.value = address
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.s_sb_valid.value = 0
        assert int(self.dut.m_sb_valid.value) == 1
        return int(self.dut.m_sb_rdata.value)


@cocotb.test()
async def both_lanes_every_cycle(dut):
    """Demand and lane-E reads with ECC events in every cycle, corrected and
    uncorrectable at once, with poisoned lane-E reads now and then; the two
    counters must hold exactly the events of both lanes."""
    bench = CountBench(dut, 21)
    await bench.start()
    rng = bench.rng

    # one line per sub-bank: demand reads 0 and 1, lane E reads 2 and 3
    lines = [bench.line_in(sub) for sub in range(4)]
    for line in lines:
        await bench.step(wr=(line, rng.getrandbits(LINE_BITS)))
    for _ in range(3):
        await bench.step()
    bench.flip(lines[0], 1)
    bench.flip(lines[1], 2)
    bench.flip(lines[2], 1)
    bench.flip(lines[3], 2)

    # corrected on both lanes in every cycle, then uncorrectable, then mixed
    expected = [0, 0]
    cycles = 600
    for cycle in range(cycles):
        if cycle < 200:
            demand, lane = 0, 0
        elif cycle < 400:
            demand, lane = 1, 1
        else:
            demand, lane = rng.randrange(2), rng.randrange(2)
        poisoned = lane == 1 and rng.random() < 0.2
        await bench.step(rd=lines[demand], le_rd=lines[2 + lane], le_poisoned=poisoned)
        expected[demand] += 1
        if not poisoned:
            expected[lane] += 1
    for _ in range(8):
        await bench.step()

    corrected = await bench.counter(R_ECC_CORRECTED)
    uncorrectable = await bench.counter(R_ECC_UNCORRECTABLE)
    dut._log.info("corrected %d of %d, uncorrectable %d of %d",
                  corrected, expected[0], uncorrectable, expected[1])
    assert expected[0] > 500 and expected[1] > 450
    assert (corrected, uncorrectable) == tuple(expected)
