"""Pytest entries for the migration trigger tests at the top level."""

import sys
from pathlib import Path

TOP = Path(__file__).resolve().parent
sys.path[:0] = [str(TOP.parent), str(TOP)]

# The four-bank build of the migration tests, built once for both files
from test_top_mig import run_cases  # noqa: E402

MODULE = "zl2_trigger_tests"
CONFIG = "b4_64k"

def run_trigger(name, testcases, seed):
    run_cases(name, CONFIG, MODULE, testcases, seed)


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


def test_trigger_pin_bound():
    run_trigger("trigger_pin_bound", ["test_pin_bound_under_triggers"], seed=34)
