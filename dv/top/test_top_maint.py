"""Pytest entries for the maintenance and counter tests, on the model that test_top_small builds."""

import sys
from pathlib import Path


DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

import zl2_sim  # noqa: E402
from test_top import BUILD_ARGS, CONFIGS  # noqa: E402

# The same name, parameters and arguments as test_top_small, so that one model serves both
BUILD = "top_small"
CONFIG = "b4_64k"


def run_group(module, entry, testcases, seed):
    banks, bank_bytes, ring_width, _ = CONFIGS[CONFIG]
    parameters = {"NUM_BANKS": banks, "BANK_BYTES": bank_bytes, "RING_DATA_W": ring_width}
    out = zl2_sim.build_root() / entry
    out.mkdir(parents=True, exist_ok=True)
    environment = {
        "ZL2_NUM_BANKS": str(banks),
        "ZL2_BANK_BYTES": str(bank_bytes),
        "ZL2_RING_DATA_W": str(ring_width),
        "ZL2_SEED": str(seed),
        "ZL2_OUT": str(out),
    }
    zl2_sim.run(BUILD, "zl2_top", zl2_sim.file_list("zl2.f"), module, str(TOP), parameters=parameters,
                build_args=BUILD_ARGS, testcase=testcases, seed=seed, extra_env=environment)


MODULE = "zl2_maint_tests"


def test_maint_commands():
    run_group(MODULE, "maint_commands", ["test_clean", "test_invalidate", "test_flush"], seed=81)


def test_maint_errors():
    run_group(MODULE, "maint_errors", ["test_poisoned", "test_errors", "test_error_answer_directory"], seed=82)


def test_maint_remap_parity():
    run_group(MODULE, "maint_remap_parity", ["test_remap_parity"], seed=82)


def test_maint_control():
    run_group(MODULE, "maint_control", ["test_registers_and_busy", "test_pclk_reset", "test_clk_reset"], seed=83)


def test_maint_traffic():
    run_group(MODULE, "maint_traffic", ["test_traffic"], seed=84)


def test_maint_invalidate_traffic():
    run_group(MODULE, "maint_invalidate_traffic", ["test_invalidate_traffic"], seed=84)


def test_maint_moved_page():
    run_group(MODULE, "maint_moved_page", ["test_moved_page", "test_during_swap", "test_setway_across_swap"], seed=85)


def test_maint_setway_during_lock():
    run_group(MODULE, "maint_setway_lock", ["test_setway_during_lock"], seed=86)


def test_maint_setway_ops_during_lock():
    run_group(MODULE, "maint_setway_ops_lock", ["test_setway_ops_during_lock"], seed=86)
