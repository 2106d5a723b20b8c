"""Pytest entries for the top-level tests of interface promises where requests meet."""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

from test_top_mig import run_cases  # noqa: E402

MODULE = "zl2_promise_tests"

CASES = {
    "read_error_merged": ("test_read_error_reaches_merged_requests", (201, 202)),
    "error_count": ("test_error_count_under_bursts", (203, 204)),
    "maint_open_miss": ("test_maint_waits_for_open_miss", (205, 206)),
    "pins_forced": ("test_pins_ignore_enable_and_rate_cap", (207, 208)),
    "read_only_writes": ("test_read_only_writes", (209, 210)),
    "partial_strobes": ("test_partial_strobes_write_whole", (211, 212)),
    "map_query_pclk_reset": ("test_map_query_across_pclk_reset", (213, 214)),
    "init_sweep_reads": ("test_apb_during_init_sweep", (215, 216)),
    "downgraded_writeback": ("test_downgraded_writeback_keeps_sharer", (217, 218)),
    "read_write_error": ("test_read_and_write_error_same_cycle", (219, 220)),
    "lost_victim": ("test_lost_victim_writeback_dropped", (221, 222)),
    "hints": ("test_hints_change_nothing", (223, 224)),
    "maint_writeback": ("test_maint_meets_writeback", (225, 226)),
    "snoop_after_grant": ("test_snoop_waits_for_taken_grant", (227, 228)),
    "merged_not_counted": ("test_merged_requests_not_counted", (229, 230)),
    "reread_held_write": ("test_reread_waits_for_write_response", (231, 232)),
    "maint_failed_miss": ("test_maint_waits_for_failed_miss", (233, 234)),
    "snoop_pending": ("test_snoop_meets_pending_request", (235, 236)),
    "bridge_errors": ("test_bridge_errors_same_cycle", (237, 238)),
    "clk_reset_back_to_back": ("test_back_to_back_meets_clk_reset", (239, 240)),
}

# Failing cases, each with its row in the known issues
FAILING = {}


def entry(name, seed):
    marks = [pytest.mark.xfail(strict=True, reason=FAILING[name])] if name in FAILING else []
    return pytest.param(name, seed, id=f"{name}-{seed}", marks=marks)


ENTRIES = [entry(name, seed) for name, (_, seeds) in CASES.items() for seed in seeds]


@pytest.mark.parametrize("name, seed", ENTRIES)
def test_promise(name, seed):
    run_cases(f"promise_{name}_{seed}", "b4_64k", MODULE, [CASES[name][0]], seed=seed)
