"""Pytest entries for misses caught by swaps and for a line that every core fights over."""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

import zl2_sim  # noqa: E402
from test_top import BUILD_ARGS, LEAN, slow  # noqa: E402

MODULE = "zl2_hazard_tests"

# The four-bank build at 256 bits is the narrow build of make lint
CONFIGS = {
    "b4_64k": (4, 65536, 512),
    "b4_64k_w256": (4, 65536, 256),
    "b16_64k_w512": (16, 65536, 512),
}


def model_name(config):
    """The four-bank and 16-bank models are the ones of dv/top/test_top.py."""
    return "top_small" if config == "b4_64k" else f"top_{config}"


def run_hazard(name, config, testcases, seed, seeds=()):
    banks, bank_bytes, ring_width = CONFIGS[config]
    out = zl2_sim.build_root() / "hazards" / name
    out.mkdir(parents=True, exist_ok=True)
    environment = {
        "ZL2_NUM_BANKS": str(banks),
        "ZL2_BANK_BYTES": str(bank_bytes),
        "ZL2_RING_DATA_W": str(ring_width),
        "ZL2_SEED": str(seed),
        "ZL2_SEEDS": ",".join(str(s) for s in seeds) or str(seed),
        "ZL2_OUT": str(out),
    }
    parameters = {"NUM_BANKS": banks, "BANK_BYTES": bank_bytes, "RING_DATA_W": ring_width}
    zl2_sim.run(name, "zl2_top", zl2_sim.file_list("zl2.f"), MODULE, str(TOP), parameters=parameters,
                build_args=BUILD_ARGS, testcase=testcases, seed=seed, extra_env=environment,
                model=model_name(config), coverage=config not in LEAN)


# Each seed runs in a simulation of its own, because the timing of a test
# depends on the tests that ran before it in the same simulation (the phase of
# pclk to clk, for one), and these failures depend on a few cycles. Odd seeds miss on line 0x35 and even seeds on
# line 0x36, so both halves of the split stream carry the exchanged index.
# Memory answers after the pin in seeds 1, 4, 5 and 8 and during the swap in
# the others.
EXCHANGE_SEEDS = (1, 2, 3, 4, 5, 6, 7, 8)


@pytest.mark.parametrize("seed", EXCHANGE_SEEDS, ids=lambda seed: f"seed{seed}")
def test_hazard_exchange_open_misses(seed):
    run_hazard(f"hazard_exchange_open_misses_seed{seed}", "b4_64k_w256", [f"test_exchange_open_misses/seed={seed}"],
               seed=150, seeds=(seed,))


FULL_TRACKER_SEEDS = (1, 2, 3, 4, 10, 13)


@pytest.mark.parametrize("seed", FULL_TRACKER_SEEDS, ids=lambda seed: f"seed{seed}")
def test_hazard_full_tracker(seed):
    run_hazard(f"hazard_full_tracker_seed{seed}", "b4_64k", [f"test_swap_records_meet_full_tracker/seed={seed}"],
               seed=150, seeds=(seed,))


def test_hazard_starvation():
    run_hazard("hazard_starvation", "b4_64k", ["test_busy_line_starvation"], seed=152)


@slow
def test_hazard_starvation_sixteen_cores():
    run_hazard("hazard_starvation_sixteen_cores", "b16_64k_w512", ["test_busy_line_starvation"], seed=153)
