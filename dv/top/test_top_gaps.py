"""Pytest entries for inverse-table parity, cancel counts and single-domain resets at the top level."""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

from test_top_mig import run_cases, slow  # noqa: E402

MODULE = "zl2_gap_tests"


def test_gap_inverse_parity():
    run_cases("gap_inverse_parity", "b4_64k", MODULE, ["test_setway_inverse_parity", "test_inverse_parity_in_swap",
                                                       "test_inverse_parity_after_lock",
                                                       "test_remap_parity_at_pin_start"], seed=140)


def test_gap_cancels():
    run_cases("gap_cancels", "b4_64k", MODULE, ["test_cancel_refused_permit", "test_cancel_failed_pin"],
              seed=141)


def test_gap_resets():
    run_cases("gap_resets", "b4_64k", MODULE, ["test_clk_reset_alone", "test_pclk_reset_alone"], seed=142)


@slow
def test_gap_resets_migration_build():
    run_cases("gap_resets", "b8_256k", MODULE, ["test_clk_reset_alone", "test_pclk_reset_alone"], seed=142)


def test_gap_swap_read_error():
    run_cases("gap_swap_read_error", "b4_64k", MODULE, ["test_demand_read_uncorrectable_in_swap"], seed=143)


def test_gap_reset_power_on():
    run_cases("gap_reset_power_on", "b4_64k", MODULE, ["test_reset_repeats_power_on"], seed=144)


def test_gap_homing_errors():
    run_cases("gap_homing_errors", "b4_64k", MODULE, ["test_homing_swap_ecc", "test_homing_swap_tag_parity"],
              seed=145)


# Backpressure, hints, triggered swaps and a pin before the reset, and the same quiet traffic of every
# core after power-on and after the reset
def test_gap_reset_power_on_busy():
    run_cases("gap_reset_power_on_busy", "b4_64k", MODULE, ["test_reset_repeats_power_on"], seed=144,
              extra_env={"ZL2_PROBE_TRAFFIC": "script", "ZL2_PROBE_WARM": "busy"})
