"""Pytest entries for the top-level tests of cases that the other tests leave unreached."""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

from test_top_mig import run_cases  # noqa: E402

MODULE = "zl2_weak_tests"


def test_weak_ecc_lanes():
    run_cases("weak_ecc_lanes", "b4_64k", MODULE, ["test_ecc_lanes_same_cycles"], seed=161)


def test_weak_ecc_lanes_dense():
    run_cases("weak_ecc_lanes_dense", "b4_64k", MODULE, ["test_ecc_lanes_dense"], seed=161)


def test_weak_resets_mid_swap():
    run_cases("weak_resets_mid_swap", "b4_64k", MODULE, ["test_resets_mid_swap"], seed=162)


def test_weak_maint_refused():
    run_cases("weak_maint_refused", "b4_64k", MODULE, ["test_maint_refused_under_fills"], seed=163)


def test_weak_poisoned_without_way():
    run_cases("weak_poisoned_without_way", "b4_64k", MODULE,
              ["test_poisoned_line_without_way/found=moving", "test_poisoned_line_without_way/found=before"],
              seed=164)


def test_weak_setway_reserved():
    run_cases("weak_setway_reserved", "b4_64k", MODULE, ["test_setway_on_reserved_way"], seed=165)
