"""Pytest entries for the migration trigger tests at the top level."""

import sys
from pathlib import Path

from cocotb_tools.runner import get_results

TOP = Path(__file__).resolve().parent
sys.path[:0] = [str(TOP.parent), str(TOP)]

# The four-bank build of the migration tests, built once for both files
from test_top_mig import CONFIGS, build  # noqa: E402

MODULE = "zl2_trigger_tests"
CONFIG = "b4_64k"

def run_trigger(name, testcases, seed):
    banks, bank_bytes, ring_width, _ = CONFIGS[CONFIG]
    runner, build_dir, _ = build(CONFIG)
    out = build_dir / name
    out.mkdir(parents=True, exist_ok=True)
    results = runner.test(
        test_module=MODULE,
        hdl_toplevel="zl2_top",
        build_dir=build_dir,
        test_dir=str(TOP),
        testcase=testcases,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={
            "ZL2_NUM_BANKS": str(banks),
            "ZL2_BANK_BYTES": str(bank_bytes),
            "ZL2_RING_DATA_W": str(ring_width),
            "ZL2_SEED": str(seed),
            "ZL2_OUT": str(out),
        },
        results_xml=str(out / f"{name}_results.xml"),
    )
    total, failed = get_results(results)
    assert total == len(testcases), f"{name}: {total} of {len(testcases)} tests ran"
    assert failed == 0, f"{name}: {failed} of {total} tests failed"


def test_trigger_path():
    run_trigger("trigger_path", ["test_disabled_no_move", "test_solo_trigger_asks_permit"], seed=31)


def test_trigger_thresholds():
    run_trigger("trigger_thresholds", ["test_thresholds_mid_traffic", "test_sharer_threshold"], seed=31)


def test_trigger_solo_threshold():
    run_trigger("trigger_solo_threshold", ["test_solo_threshold"], seed=31)


def test_trigger_move():
    run_trigger("trigger_move", ["test_solo_trigger_moves_page", "test_least_loaded_choice"], seed=32)


def test_trigger_pinned():
    run_trigger("trigger_pinned", ["test_pinned_pages_stay"], seed=33)
