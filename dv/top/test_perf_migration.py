"""Migration pays off: local share of L2 hits in the migration build, with and without migration."""

import json
import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

TOP = Path(__file__).resolve().parent
sys.path[:0] = [str(TOP.parent), str(TOP)]

import zl2_sim  # noqa: E402

TARGET = 0.75
PARAMETERS = {"NUM_BANKS": 8, "BANK_BYTES": 262144, "RING_DATA_W": 512}
SEED = 41


# The bench reads only the top's ports and the permit answers, so only zl2_top is
# made public. With every signal public (the runner's --public-flat-rw) the eight
# banks generate 173 MB of C++ instead of 132 MB. Functions are cut at 1,000
# statements, because gcc spends longest on the 20,000-line ones of the default.
SOURCES = zl2_sim.file_list("zl2.f") + [TOP / "zl2_top_public.vlt"]
BUILD_ARGS = ["--output-split-cfuncs", "1000"]


def build():
    build_dir = zl2_sim.build("perf_migration", "zl2_top", SOURCES, PARAMETERS, BUILD_ARGS,
                              public_flat_rw=False)
    return get_runner("verilator"), build_dir


def run_share(runner, build_dir, migrate):
    out = build_dir / f"migrate_{migrate}"
    out.mkdir(parents=True, exist_ok=True)
    results = runner.test(
        test_module="zl2_trigger_tests",
        hdl_toplevel="zl2_top",
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=str(TOP),
        testcase=["test_local_share"],
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        extra_env={
            "ZL2_NUM_BANKS": str(PARAMETERS["NUM_BANKS"]),
            "ZL2_BANK_BYTES": str(PARAMETERS["BANK_BYTES"]),
            "ZL2_RING_DATA_W": str(PARAMETERS["RING_DATA_W"]),
            "ZL2_SEED": str(SEED),
            "ZL2_MIGRATE": str(migrate),
            "ZL2_OUT": str(out),
        },
        results_xml=str(out / "results.xml"),
    )
    total, failed = get_results(results)
    figures = out / f"local_share_{migrate}.json"
    assert figures.exists(), f"local share run with ZL2_MIGRATE={migrate} ended without figures"
    figures = json.loads(figures.read_text())
    report(migrate, figures)
    assert total == 1 and failed == 0, f"local share run with ZL2_MIGRATE={migrate} failed"
    return figures


def report(migrate, figures):
    name = "migration enabled" if migrate else "migration disabled"
    print(f"{name}: {figures['local_hits']} local and {figures['remote_hits']} remote L2 hits in "
          f"{figures['cycles']} cycles, local share {100 * figures['local_share']:.1f} percent "
          f"({100 * figures['second_half_share']:.1f} in the second half), {figures['migrations']} swaps, "
          f"{figures['cancels']} cancellations, {figures['refusals']} refused permits, "
          f"{figures['cycles_per_second']:.0f} cycles per second")


@pytest.mark.skipif(os.environ.get("ZL2_SLOW") != "1", reason="long run, make perf-migration")
def test_perf_migration():
    runner, build_dir = build()
    disabled = run_share(runner, build_dir, 0)
    enabled = run_share(runner, build_dir, 1)
    print(f"local share without migration {100 * disabled['local_share']:.1f} percent")
    assert enabled["local_share"] >= TARGET, \
        f"local share {100 * enabled['local_share']:.1f} percent with migration, target 75 percent"
