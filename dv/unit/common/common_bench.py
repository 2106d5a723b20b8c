"""Clock, cycle watchdog and build helper for the common-block benches."""

import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import zl2_sim  # noqa: E402

CLOCK_NS = 10


async def watchdog(clk, cycles):
    await ClockCycles(clk, cycles)
    raise AssertionError(f"cycle watchdog expired after {cycles} cycles")


def start_clock(dut, cycles):
    """Start the clock and a watchdog that fails the test after the given cycles."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    cocotb.start_soon(watchdog(dut.clk, cycles))


async def settle(dut):
    """Wait for the next falling edge, where the bench drives its inputs."""
    await FallingEdge(dut.clk)


async def sample():
    await ReadOnly()


def rtl(*names):
    return [ROOT / "rtl" / "common" / name for name in names]


def checker(*names):
    return [ROOT / "dv" / "sva" / name for name in names]


def bench(*names):
    return [HERE / name for name in names]


def build_and_run(name, toplevel, sources, test_module, parameters=None, extra_env=None):
    zl2_sim.run(
        name=name,
        toplevel=toplevel,
        sources=sources,
        test_module=test_module,
        test_dir=HERE,
        parameters=parameters,
        extra_env=extra_env,
    )
