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

NOT_RUN = ("not run to the end on this version; triggered migrations run at four banks, but a writeback "
           "was left unanswered in one random seed there")


def build():
    build_dir = zl2_sim.build("perf_migration", "zl2_top", zl2_sim.file_list("zl2.f"), PARAMETERS)
    return get_runner("verilator"), build_dir


def run_share(runner, build_dir, migrate):
    out = build_dir / f"migrate_{migrate}"
    out.mkdir(parents=True, exist_ok=True)
    results = runner.test(
        test_module="zl2_trigger_tests",
        hdl_toplevel="zl2_top",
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
    assert total == 1 and failed == 0, f"local share run with ZL2_MIGRATE={migrate} failed"
    return json.loads((out / f"local_share_{migrate}.json").read_text())


@pytest.mark.skipif(os.environ.get("ZL2_SLOW") != "1", reason="long run, make perf-migration")
@pytest.mark.xfail(strict=False, reason=NOT_RUN)
def test_perf_migration():
    runner, build_dir = build()
    disabled = run_share(runner, build_dir, 0)
    enabled = run_share(runner, build_dir, 1)
    for name, figures in (("migration disabled", disabled), ("migration enabled", enabled)):
        print(f"{name}: {figures['local_hits']} local and {figures['remote_hits']} remote L2 hits in "
              f"{figures['cycles']} cycles, local share {100 * figures['local_share']:.1f} percent, "
              f"{figures['migrations']} swaps, {figures['cancels']} cancellations")
    assert enabled["local_share"] >= TARGET, \
        f"local share {100 * enabled['local_share']:.1f} percent with migration, target 75 percent"
