"""Pytest entries for errors met by a swap at the top level, on the shared four-bank model."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

from test_top_mig import run_cases  # noqa: E402

MODULE = "zl2_swap_error_tests"


def test_swap_ecc_corrected():
    run_cases("swap_errors_corrected", "b4_64k", MODULE, ["test_corrected_both_banks"], seed=81)


def test_swap_ecc_uncorrectable():
    run_cases("swap_errors_uncorrectable", "b4_64k", MODULE,
              ["test_uncorrectable_source", "test_uncorrectable_partner"], seed=81)


def test_swap_parity():
    run_cases("swap_errors_parity", "b4_64k", MODULE,
              ["test_tag_parity_source", "test_directory_parity_partner", "test_remap_parity_before_lock",
               "test_remap_parity_after_lock"], seed=82)
