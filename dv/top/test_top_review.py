"""Pytest entries for the top-level tests of design review cases."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

from test_top_mig import run_cases  # noqa: E402

MODULE = "zl2_review_tests"


def test_review_r11_phantom_reused():
    run_cases("review_r11", "b4_64k", MODULE, ["test_r11_phantom_frame_reused"], seed=171)


def test_review_r2_warm_lock():
    run_cases("review_r2", "b4_64k", MODULE, ["test_r2_warm_phantom_lock"], seed=172)


def test_review_f1_refused_head():
    run_cases("review_f1", "b4_64k", MODULE, ["test_f1_refused_head_of_tracker_queue"], seed=173)
