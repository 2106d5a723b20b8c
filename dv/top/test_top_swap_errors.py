"""Pytest entries for errors met by a swap at the top level, on the shared four-bank model."""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

from test_top_mig import run_cases  # noqa: E402

MODULE = "zl2_swap_error_tests"

NO_ECC_CAUSE = ("an uncorrectable data error found by a swap's extraction counts in BANK_ECC_UNCORRECTABLE "
                "but sets neither IRQ_STATUS bit 0 nor ERR_INFO, in the source and in the partner bank")


def test_swap_ecc_corrected():
    run_cases("swap_errors_corrected", "b4_64k", MODULE, ["test_corrected_both_banks"], seed=81)


@pytest.mark.xfail(strict=True, reason=NO_ECC_CAUSE)
def test_swap_ecc_uncorrectable():
    run_cases("swap_errors_uncorrectable", "b4_64k", MODULE,
              ["test_uncorrectable_source", "test_uncorrectable_partner"], seed=81)


def test_swap_parity():
    run_cases("swap_errors_parity", "b4_64k", MODULE,
              ["test_tag_parity_source", "test_directory_parity_partner", "test_remap_parity_before_lock",
               "test_remap_parity_after_lock"], seed=82)
