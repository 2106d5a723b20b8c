"""Pytest entries for the counter and interrupt tests, on the model that test_top_small builds."""

import sys
from pathlib import Path

import pytest

TOP = Path(__file__).resolve().parent
sys.path[:0] = [str(TOP.parent), str(TOP)]

from test_top_maint import SWAP_FAULT, run_group  # noqa: E402

MODULE = "zl2_counter_tests"

ECC_TWICE = "one double-bit error on a clean line counts twice in BANK_ECC_UNCORRECTABLE"


def test_counters():
    run_group(MODULE, "counters", ["test_hit_miss_counts", "test_ecc_corrected", "test_ecc_dirty_line",
                                   "test_irq_causes", "test_cancel_counts"], seed=91)


@pytest.mark.xfail(strict=True, reason=ECC_TWICE)
def test_counter_ecc():
    run_group(MODULE, "counter_ecc", ["test_ecc_clean_line"], seed=91)


@pytest.mark.xfail(strict=True, reason=SWAP_FAULT)
def test_counter_migrations():
    run_group(MODULE, "counter_migrations", ["test_migration_counts"], seed=92)
