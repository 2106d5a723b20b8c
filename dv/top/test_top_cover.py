"""Pytest entries for the cover point tests, on the model that test_top_small builds."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

from test_top_maint import run_group  # noqa: E402

MODULE = "zl2_cover_tests"


def test_cover_upgrades():
    run_group(MODULE, "cover_upgrades", ["test_upgrade_miss", "test_upgrade_error", "test_owner_reads_again"],
              seed=91)
