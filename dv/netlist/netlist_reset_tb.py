"""A netlist started from X leaves reset with every control output known."""

import json
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCKS = ("clk", "pclk")
RESETS = ("rst_n", "presetn")
RESET_CYCLES = 16
CHECK_CYCLES = 32


def unknown(handle):
    return not handle.value.is_resolvable


@cocotb.test()
async def reset_from_x(dut):
    """Inputs at zero, resets low for 16 cycles, then 32 cycles with every control output known."""
    ports = json.loads(os.environ["NETLIST_PORTS"])
    clocks = [name for name in CLOCKS if name in ports["inputs"]]
    assert "clk" in clocks, "no clk port"
    for name in clocks:
        cocotb.start_soon(Clock(getattr(dut, name), 2500, unit="ps").start())
    for name in ports["inputs"]:
        if name not in clocks:
            handle = getattr(dut, name)
            handle.value = 0

    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    for name in RESETS:
        if name in ports["inputs"]:
            getattr(dut, name).value = 1

    seen = {}
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.clk)
        for name in ports["control"]:
            if unknown(getattr(dut, name)) and name not in seen:
                seen[name] = (cycle, str(getattr(dut, name).value))
    assert not seen, f"control outputs unknown after reset: {seen}"
    dut._log.info("%d control outputs known for %d cycles after reset", len(ports["control"]),
                  CHECK_CYCLES)
