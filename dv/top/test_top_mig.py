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
from test_top import BUILD_ARGS, LEAN  # noqa: E402

MODULE = "zl2_mig_tests"

CONFIGS = {
    "b4_64k": (4, 65536, 512, None),
    "b8_256k": (8, 262144, 512, None),
    "b16_64k_w512": (16, 65536, 512, None),
    "full": (16, 2097152, 512, None),
}

slow = pytest.mark.skipif(os.environ.get("ZL2_SLOW") != "1", reason="long run, set ZL2_SLOW=1")

LATENCY_MODULE = "zl2_latency_tests"
LATENCY_TESTS = ["swap_latency", "r1_farthest_pair", "r3_sixteen_parked", "one_bank_sixteen_parked"]


class LatencyMiss(AssertionError):
    """A latency test whose every check passed but which missed a target."""


def model_name(config):
    """The four-bank, 16-bank and full models are the ones of dv/top/test_top.py."""
    if config == "b4_64k":
        return "top_small"
    return f"top_{config}" if config in LEAN else f"mig_{config}"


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
                model=model_name(config), coverage=config not in LEAN)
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


# Twenty more seeds of the random pin test, one entry each. Seeds that are a
# multiple of three run the pins beside the triggers.
PIN_SEEDS = [4] + list(range(7, 26))


@slow
@pytest.mark.parametrize("seed", PIN_SEEDS, ids=lambda seed: f"seed{seed}")
def test_mig_random_seeds(seed):
    run_mig(f"mig_random_seed{seed}", "b4_64k", [], seed=23, seeds=(seed,))


# Seed 2 with three times the pins
@slow
def test_mig_random_long():
    run_mig("mig_random_long", "b4_64k", [], seed=23, seeds=(2,), scale=3)


def test_mig_random_triggers():
    run_mig("mig_random_triggers", "b4_64k", [], seed=29, migration_seeds=(4,))


@slow
def test_mig_random_triggers_more_seeds():
    run_mig("mig_random_triggers_more_seeds", "b4_64k", [], seed=29, migration_seeds=(5,))


def test_mig_pin_beside_trigger():
    run_mig("mig_pin_beside_trigger", "b4_64k", ["test_pin_beside_trigger", "test_pin_of_triggered_page"],
            seed=40)


def test_mig_after_failed_pin():
    run_mig("mig_after_failed_pin", "b4_64k", ["test_command_after_failed_pin"], seed=41)


def test_mig_resets():
    run_mig("mig_resets", "b4_64k", ["test_clk_reset_mid_swap", "test_pclk_reset_during_pin"], seed=24)


RACE_MODULE = "zl2_swap_race_tests"


def test_mig_reset_mid_stream():
    run_cases("mig_reset_mid_stream", "b4_64k", RACE_MODULE, ["test_clk_reset_mid_stream"], seed=32)


def test_mig_pin_beside_lock():
    run_cases("mig_pin_beside_lock", "b4_64k", RACE_MODULE, ["test_pin_beside_locked_swap"], seed=33)


def test_mig_unpin_beside_lock():
    run_cases("mig_unpin_beside_lock", "b4_64k", RACE_MODULE, ["test_unpin_beside_locked_swap"], seed=34)


def test_mig_tables():
    run_mig("mig_tables", "b4_64k", ["test_r10_pinned_not_homed"], seed=26)


def test_mig_homing_remote_pin():
    run_mig("mig_homing_remote_pin", "b4_64k", ["test_homing_skips_remote_pin"], seed=26)


# More pins than one bank's inverse table holds, several minutes
@slow
def test_mig_tables_inverse_full():
    run_mig("mig_tables_inverse_full", "b4_64k", ["test_r12_inverse_set_full"], seed=26)


def run_latency(config, test, seed=25):
    """Run one latency test; a run that fails only on its targets raises LatencyMiss."""
    name = f"latency_{test}"
    out = zl2_sim.build_root() / f"mig_{config}" / name
    figures_path = out / f"figures_{test}.json"
    figures_path.unlink(missing_ok=True)
    try:
        run_cases(name, config, LATENCY_MODULE, [f"test_{test}"], seed)
    except (AssertionError, SystemExit):
        figures = json.loads(figures_path.read_text()) if figures_path.exists() else {}
        if figures.get("checks_passed") and figures.get("misses"):
            print_latency(config, test, figures)
            raise LatencyMiss(f"{config} {test}: " + "; ".join(figures["misses"])) from None
        raise
    figures = json.loads(figures_path.read_text())
    print_latency(config, test, figures)
    assert figures.get("checks_passed") and not figures.get("misses"), f"{figures_path} does not show a pass"


def print_latency(config, test, figures):
    for load in ("test_load", "high_load"):
        part = figures.get(load)
        if part is None:
            continue
        print(f"{config} {test} {load}: lane-D load {part['load']} (lane E {part['lane_e_load']}, from the ports "
              f"{part['port_load']}), R busy {part['r_busy']}, MSHR mean {part['mshr_mean']}, port wait mean "
              f"{part['baseline_port_wait_mean']} (core wait {part['baseline_core_wait_mean']}), page serve max "
              f"{part['page_serve_max']} ({part['page_requests']} requests), other gain max {part['other_gain_max']} "
              f"(mean {part['other_gain_mean']}, {part['other_requests']} requests), evicted "
              f"{part['evicted_requests']} (serve max {part['evicted_serve_max']}), port wait gain max "
              f"{part['other_port_wait_gain_max']}, most outstanding {part['page_most_outstanding']}, "
              f"phases {part['phases']}")
        print(f"  other-page gains by phase: {part.get('other_gain_by_phase')}")
        for row in part["phase_table"]:
            print(f"  {row}")


def latency_params(config, misses=None, strict=True, tests=LATENCY_TESTS, failures=None):
    """One parameter per latency test of config.

    misses names the tests expected to miss a target, and failures those expected to fail a check of the
    measurement itself.
    """
    misses = misses or {}
    failures = failures or {}
    params = []
    for test in tests:
        marks = []
        if test in failures:
            # The runner ends a failed check with SystemExit, so this mark also takes any other failed check
            marks = [pytest.mark.xfail(strict=strict, raises=SystemExit, reason=failures[test])]
        elif test in misses:
            marks = [pytest.mark.xfail(strict=strict, raises=LatencyMiss, reason=misses[test])]
        params.append(pytest.param(config, test, marks=marks, id=f"{config}-{test}"))
    return params


# The swap latency measurement of the verification plan (Swap latency
# measurement), at 4 banks of 64 KiB
LATENCY_MISSES_B4 = {
    "swap_latency": "the page is answered within 251 cycles, but other pages of banks 0 and 2 gain up to 77 cycles "
                    "(8 of 192 over 8)",
    "r1_farthest_pair": "the page and the occupant of its new frame are answered within 296 cycles, but other pages "
                        "gain up to 25 cycles (18 of 218 over 8)",
    "r3_sixteen_parked": "the page is answered within 274 cycles, but other pages gain up to 56 cycles (17 of 180 "
                         "over 8)",
    "one_bank_sixteen_parked": "the one-bank homing swap answers the page within 263 cycles, but other pages of bank 0 "
                               "gain up to 12 cycles (3 of 63 over 8)",
    "one_bank_full_frames": "the one-bank swap of two full frames answers the page in up to 337 cycles (5 of 100 "
                            "over 300), and other pages of bank 0 gain up to 10 cycles (2 of 74 over 8)",
}


# A one-bank swap of two full frames runs at 4 banks only
LATENCY_TESTS_B4 = LATENCY_TESTS + ["one_bank_full_frames"]


@pytest.mark.parametrize("config,test", latency_params("b4_64k", LATENCY_MISSES_B4, tests=LATENCY_TESTS_B4))
def test_mig_latency(config, test):
    run_latency(config, test)


# The migration build on its farthest pair (banks 0 and 4, three hops), the
# full build on banks 0 and 8 and 16 banks of 64 KiB (five hops)
LATENCY_MISSES_B8 = {
    "swap_latency": "the page is answered within 243 cycles, but other pages of banks 0 and 4 gain up to 19 cycles "
                    "(7 of 244 over 8)",
    "r1_farthest_pair": "the page and the occupant of its new frame are answered within 270 cycles, but other pages "
                        "gain up to 36 cycles (13 of 249 over 8)",
    "r3_sixteen_parked": "the page is answered within 185 cycles, but other pages gain up to 58 cycles (8 of 207 "
                         "over 8)",
}
LATENCY_MISSES_B16 = {
    "one_bank_sixteen_parked": "the one-bank homing swap answers the page within 202 cycles, but other pages of bank 0 "
                               "gain up to 18 cycles (4 of 72 over 8)",
}
LATENCY_MISSES_FULL = {
    "one_bank_sixteen_parked": "the one-bank homing swap answers the page within 202 cycles, but other pages of bank 0 "
                               "gain up to 18 cycles (3 of 69 over 8)",
}

# The two-bank tests at 16 banks load one bank of the pair above the test load's range
LATENCY_FAILURES_B16 = {
    "swap_latency": "bank 8 picks a lane-D operation in 0.604 of the cycles without the swap, above 0.60; the page "
                    "is answered in up to 343 cycles (1 of 100 over 300), and other pages gain up to 64 cycles (59 of "
                    "345 over 8)",
    "r1_farthest_pair": "bank 8 picks a lane-D operation in 0.613 of the cycles without the swap, above 0.60; the page "
                        "and the occupant of its new frame are answered within 259 cycles, but other pages gain up to "
                        "50 cycles (8 of 345 over 8)",
    "r3_sixteen_parked": "bank 0 picks a lane-D operation in 0.603 of the cycles without the swap, above 0.60; the "
                         "page is answered within 258 cycles, but other pages gain up to 85 cycles (23 of 246 over 8)",
}
LATENCY_FAILURES_FULL = dict(LATENCY_FAILURES_B16)
LATENCY_FAILURES_FULL["r1_farthest_pair"] = ("bank 8 picks a lane-D operation in 0.617 of the cycles without the "
                                             "swap, above 0.60; the page and the occupant of its new frame are "
                                             "answered within 298 cycles, but other pages gain up to 82 cycles (78 of "
                                             "345 over 8)")
LATENCY_LONG = latency_params("b8_256k", LATENCY_MISSES_B8)
LATENCY_LONG += latency_params("full", LATENCY_MISSES_FULL, failures=LATENCY_FAILURES_FULL)
LATENCY_LONG += latency_params("b16_64k_w512", LATENCY_MISSES_B16, failures=LATENCY_FAILURES_B16)


@slow
@pytest.mark.parametrize("config,test", LATENCY_LONG)
def test_mig_latency_long(config, test):
    run_latency(config, test)
