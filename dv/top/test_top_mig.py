"""Pytest entries for the page migration tests at the top level."""

import json
import os
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

import zl2_sim  # noqa: E402
from test_top import BUILD_ARGS  # noqa: E402

MODULE = "zl2_mig_tests"

CONFIGS = {
    "b4_64k": (4, 65536, 512, None),
    "b8_256k": (8, 262144, 512, None),
    "b16_64k_w512": (16, 65536, 512, None),
    "full": (16, 2097152, 512, None),
}

slow = pytest.mark.skipif(os.environ.get("ZL2_SLOW") != "1", reason="long run, set ZL2_SLOW=1")

SLOW_SERVICE = ("in test_swap_latency requests to other pages of the two banks gain up to 37 cycles, "
                "above 8; requests to the page being swapped stay within 300 cycles (284)")
NOT_RUN = ("not run on this version; the 4-bank entry misses the 8-cycle bound for requests to other "
           "pages of the two banks")
SLOW_SERVICE_FULL = ("full build, banks 0 and 8: requests to the page being swapped answered up to 412 cycles "
                     "in test_swap_latency and 609 in test_r1_farthest_pair, above 300, and other pages gain "
                     "up to 81 cycles, above 8")
SLOW_SERVICE_MIGRATION = ("migration build, banks 0 and 4: other pages gain up to 83 cycles in "
                          "test_swap_latency, above 8; the page being swapped stays within 300 cycles (279)")


def model_name(config):
    """The four-bank model is the one test_top_small builds; the others have their own."""
    return "top_small" if config == "b4_64k" else f"mig_{config}"


def model_parameters(config):
    banks, bank_bytes, ring_width, remap = CONFIGS[config]
    parameters = {"NUM_BANKS": banks, "BANK_BYTES": bank_bytes, "RING_DATA_W": ring_width}
    if remap is not None:
        parameters["REMAP_ENTRIES"] = remap
    return parameters


def environment(config, seed, out):
    banks, bank_bytes, ring_width, remap = CONFIGS[config]
    values = {
        "ZL2_NUM_BANKS": str(banks),
        "ZL2_BANK_BYTES": str(bank_bytes),
        "ZL2_RING_DATA_W": str(ring_width),
        "ZL2_SEED": str(seed),
        "ZL2_OUT": str(out),
    }
    if remap is not None:
        values["ZL2_REMAP_ENTRIES"] = str(remap)
    return values


def run_cases(name, config, module, testcases, seed, extra_env=None):
    """Run testcases of module on the shared model of config; return the output folder."""
    out = zl2_sim.build_root() / f"mig_{config}" / name
    out.mkdir(parents=True, exist_ok=True)
    zl2_sim.run(name, "zl2_top", zl2_sim.file_list("zl2.f"), module, str(TOP),
                parameters=model_parameters(config), build_args=BUILD_ARGS, testcase=testcases, seed=seed,
                extra_env={**environment(config, seed, out), **(extra_env or {})},
                model=model_name(config))
    return out


def run_mig(name, config, testcases, seed=1, seeds=(), scale=None, migration_seeds=()):
    extra = {"ZL2_SEEDS": ",".join(str(s) for s in seeds) or str(seed)}
    if scale is not None:
        extra["ZL2_SCALE"] = str(scale)
    if migration_seeds:
        extra["ZL2_MIGRATION_SEEDS"] = ",".join(str(s) for s in migration_seeds)
    cases = list(testcases) + [f"test_random_pins/seed={s}" for s in seeds]
    cases += [f"test_random_migration/seed={s}" for s in migration_seeds]
    return run_cases(name, config, MODULE, cases, seed, extra)


def print_figures(out, names):
    for name in names:
        path = out / f"figures_{name}.json"
        if not path.exists():
            raise AssertionError(f"{path} was not written")
        figures = json.loads(path.read_text())
        print(f"{out.name} {name}: " + ", ".join(f"{key} {value}" for key, value in sorted(figures.items())))


def test_mig_in_place():
    run_mig("mig_in_place", "b4_64k", ["test_pin_in_place"], seed=20)


def test_mig_pins():
    run_mig("mig_pins", "b4_64k", ["test_pin_directed", "test_pin_same_bank_and_busy",
                                   "test_partial_frame"], seed=21)


def test_mig_corners():
    run_mig("mig_corners", "b4_64k", ["test_refill_after_move", "test_writeback_races_transfer"], seed=22)


def test_mig_same_destination():
    run_mig("mig_same_destination", "b4_64k", ["test_two_swaps_same_destination"], seed=121)


def test_mig_occupied_frame():
    run_mig("mig_occupied_frame", "b4_64k", ["test_swap_into_occupied_frame"], seed=28)


def test_mig_homing_hot_page():
    run_mig("mig_homing_hot_page", "b4_64k", ["test_homing_of_hot_page"], seed=28)


# Seed 1 runs pins alone and seed 3 pins beside triggered migrations. Seed 2,
# pins alone again, runs in make test-long.
def test_mig_random():
    run_mig("mig_random", "b4_64k", [], seed=23, seeds=(1, 3))


@slow
def test_mig_random_more_seeds():
    run_mig("mig_random_more_seeds", "b4_64k", [], seed=23, seeds=(2,))


def test_mig_random_triggers():
    run_mig("mig_random_triggers", "b4_64k", [], seed=29, migration_seeds=(4,))


@slow
def test_mig_random_triggers_more_seeds():
    run_mig("mig_random_triggers_more_seeds", "b4_64k", [], seed=29, migration_seeds=(5,))


def test_mig_pin_beside_trigger():
    run_mig("mig_pin_beside_trigger", "b4_64k", ["test_pin_beside_trigger", "test_pin_of_triggered_page"],
            seed=40)


def test_mig_resets():
    run_mig("mig_resets", "b4_64k", ["test_clk_reset_mid_swap", "test_pclk_reset_during_pin"], seed=24)


@pytest.mark.xfail(strict=True, reason=SLOW_SERVICE)
def test_mig_latency():
    out = run_mig("mig_latency", "b4_64k", ["test_swap_latency", "test_r1_farthest_pair",
                                            "test_r3_sixteen_parked"], seed=25)
    print_figures(out, ["swap_latency", "r1_farthest_pair", "r3_sixteen_parked"])


def test_mig_tables():
    run_mig("mig_tables", "b4_64k", ["test_r10_pinned_not_homed"], seed=26)


# More pins than one bank's inverse table holds, several minutes
@slow
def test_mig_tables_inverse_full():
    run_mig("mig_tables_inverse_full", "b4_64k", ["test_r12_inverse_set_full"], seed=26)


# The farthest pair at 16 banks is five hops apart, as in the design review
@slow
@pytest.mark.xfail(strict=False, reason=NOT_RUN)
def test_mig_latency_b16():
    out = run_mig("mig_latency_b16", "b16_64k_w512", ["test_swap_latency", "test_r1_farthest_pair",
                                                      "test_r3_sixteen_parked"], seed=27)
    print_figures(out, ["swap_latency", "r1_farthest_pair", "r3_sixteen_parked"])


# The latency targets at the full build (farthest pair, five hops) and at
# the migration performance build
@slow
@pytest.mark.parametrize("config", [
    pytest.param("full", marks=pytest.mark.xfail(strict=True, reason=SLOW_SERVICE_FULL)),
    pytest.param("b8_256k", marks=pytest.mark.xfail(strict=True, reason=SLOW_SERVICE_MIGRATION)),
])
def test_mig_latency_targets(config):
    out = run_mig(f"mig_latency_{config}", config, ["test_swap_latency", "test_r1_farthest_pair"], seed=30)
    print_figures(out, ["swap_latency", "r1_farthest_pair"])
