"""Checks of the make pnr netlists in Icarus, run by make netlist outside CI.

Each entry takes a unit's synthesized netlist from its make pnr run
(build/pnr/<unit>), with the ASAP7 cell models and our macro models.
"""

import json
import os
import re
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE.parent))

import zl2_sim  # noqa: E402


def pnr_units():
    """Units of make pnr and their modules, from its flow config."""
    config = (ROOT / "syn" / "pnr" / "config.mk").read_text()
    units = dict(re.findall(r"^(\w+)_MODULE = (zl2_\w+)$", config, re.M))
    assert units, "no units in syn/pnr/config.mk"
    return units


UNITS = pnr_units()

CONTROL = re.compile(r"(valid|ready|pslverr|irq)(\[\d+\])?$")


def netlist_path(unit):
    return ROOT / "build" / "pnr" / unit / "results" / "asap7" / unit / "base" / "1_2_yosys.v"


def cell_models():
    folder = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [str(path) for path in models if not path.is_file()]
    assert len(models) > 1 and not missing, f"ASAP7 cell models not found under {folder}"
    return models


def top_ports(netlist, module):
    """Input and output port names of module, read from its netlist."""
    text = netlist.read_text()
    body = re.search(rf"^module {re.escape(module)}\b.*?^endmodule", text, re.S | re.M)
    assert body, f"{netlist}: no module {module}"
    ports = {"input": [], "output": []}
    for direction, name in re.findall(r"^\s*(input|output)\s+(?:\[[^\]]+\]\s+)?\\?(\S+?)\s*;",
                                      body.group(0), re.M):
        ports[direction].append(name)
    assert ports["input"] and ports["output"], f"{netlist}: no ports found for {module}"
    return ports


@pytest.mark.parametrize("unit", sorted(UNITS))
def test_reset_from_x(unit):
    module = UNITS[unit]
    netlist = netlist_path(unit)
    assert netlist.is_file(), f"{netlist} missing: run make pnr UNIT={unit} first"
    ports = top_ports(netlist, module)
    control = [name for name in ports["output"] if CONTROL.search(name)]
    assert control, f"{module}: no control outputs"

    build_dir = zl2_sim.build_root() / f"netlist_{unit}"
    runner = get_runner("icarus")
    runner.build(
        sources=[str(path) for path in cell_models()] + [str(HERE / "zl2_macro_models.v"), str(netlist)],
        hdl_toplevel=module,
        build_args=["-gno-specify"],
        build_dir=build_dir,
        always=True,
    )
    results = runner.test(
        test_module="netlist_reset_tb",
        hdl_toplevel=module,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=str(HERE),
        extra_env={"NETLIST_PORTS": json.dumps({"inputs": ports["input"], "control": control})},
        results_xml=str(build_dir / "results.xml"),
    )
    total, failed = get_results(results)
    assert total > 0, f"{unit}: no test ran"
    assert failed == 0, f"{unit}: {failed} of {total} tests failed"
