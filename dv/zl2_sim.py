"""Build and run a cocotb bench on Verilator."""

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[1]
INCLUDE = ROOT / "rtl" / "include"

SIM_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]


def file_list(name):
    """Source paths of rtl/<name>, one per line, relative to the repository root."""
    paths = []
    for line in (ROOT / "rtl" / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            paths.append(ROOT / line)
    return paths


def build_root():
    return Path(os.environ.get("ZL2_BUILD", ROOT / "build" / "sim"))


def run(name, toplevel, sources, test_module, test_dir, parameters=None,
        build_args=(), testcase=None, seed=1, extra_env=None):
    """Build toplevel from sources and run test_module; fail unless every test passed."""
    runner = get_runner("verilator")
    build_dir = build_root() / name
    runner.build(
        sources=[str(s) for s in sources],
        includes=[str(INCLUDE)],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        build_args=SIM_ARGS + list(build_args),
        build_dir=build_dir,
        always=True,
    )
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        build_dir=build_dir,
        test_dir=test_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=extra_env or {},
        results_xml=str(build_dir / f"{name}_results.xml"),
    )
    total, failed = get_results(results)
    assert total > 0, f"{name}: no test ran"
    assert failed == 0, f"{name}: {failed} of {total} tests failed"
