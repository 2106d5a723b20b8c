"""Pytest entries for the counter and interrupt tests, on the model that test_top_small builds."""

import sys
from pathlib import Path

TOP = Path(__file__).resolve().parent
sys.path[:0] = [str(TOP.parent), str(TOP)]

from test_top_maint import run_group  # noqa: E402

MODULE = "zl2_counter_tests"


def test_counters():
    run_group(MODULE, "counters", ["test_hit_miss_counts", "test_ecc_corrected", "test_ecc_dirty_line",
                                   "test_irq_causes", "test_cancel_counts"], seed=91)


def test_counter_ecc():
    run_group(MODULE, "counter_ecc", ["test_ecc_clean_line"], seed=91)


def test_counter_migrations():
    run_group(MODULE, "counter_migrations", ["test_migration_counts"], seed=92)
