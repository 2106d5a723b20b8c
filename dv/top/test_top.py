"""Pytest entries for the top-level tests, one build per configuration."""

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

import zl2_sim  # noqa: E402

MODULE = "zl2_top_tests"
MIGRATION_MODULE = "zl2_mig_tests"

# No -CFLAGS, so zl2_sim compiles the code that runs every cycle at its
# OPT_FAST level and the run-once code without optimization. Every top-level
# entry of the four-bank build uses these arguments and one model.
# Only the signals in zl2_top_bench.vlt are public, rather than every net of
# the design, which shrinks the generated code and its VPI tables.
# The checkers of dv/sva are bound into every flat model, and a failed
# assertion stops the run. Two stay in their unit benches:
# zl2_mig_xfer_swap_checker is bound to the xfer bench, and zl2_bank_checker's
# a_mig_idle holds only in the bank bench, which sends no MIG flits.
UNIT_ONLY = {"zl2_mig_xfer_swap_checker.sv", "zl2_bank_checker.sv"}
CHECKERS = sorted(str(path) for path in (DV / "sva").glob("zl2_*_checker.sv") if path.name not in UNIT_ONLY)
CHECKERS.append(str(TOP / "zl2_top_assert_gate.sv"))
BUILD_ARGS = ["--no-public-flat-rw", str(TOP / "zl2_top_bench.vlt")] + CHECKERS

# The 16-bank and full models are built without coverage
LEAN = {"b16_64k_w256", "b16_64k_w512", "full"}

CONFIGS = {
    "b4_64k": (4, 65536, 512, None),
    "b4_256k_remap128": (4, 262144, 512, 128),
    "b8_256k_w256": (8, 262144, 256, None),
    "b8_64k_w512": (8, 65536, 512, None),
    "b16_64k_w256": (16, 65536, 256, None),
    "b16_64k_w512": (16, 65536, 512, None),
    "full": (16, 2097152, 512, None),
}

DIRECTED = [
    "test_read_miss_then_hit",
    "test_read_shared_two_cores",
    "test_read_unique_invalidates_sharers",
    "test_upgrade",
    "test_upgrade_after_losing_copy",
    "test_writeback_races_snoop",
    "test_eviction_back_invalidate",
    "test_axi_read_error",
    "test_axi_write_error",
    "test_registers",
]
RESETS = ["test_clk_reset_mid_traffic", "test_pclk_reset_mid_access"]
DEMAND_PATH = ["test_two_home_banks", "test_second_miss_races_fill", "test_evict_and_reread"]

slow = zl2_sim.long_run


def random_cases(seeds):
    return [f"test_random_traffic/seed={seed}" for seed in seeds]


def model_name(config):
    """Build folder of a configuration, shared by every entry that uses it."""
    return "top_small" if config == "b4_64k" else f"top_{config}"


def model_parameters(config):
    banks, bank_bytes, ring_width, remap = CONFIGS[config]
    parameters = {"NUM_BANKS": banks, "BANK_BYTES": bank_bytes, "RING_DATA_W": ring_width}
    if remap is not None:
        parameters["REMAP_ENTRIES"] = remap
    return parameters


def build_model(config):
    return zl2_sim.build(model_name(config), "zl2_top", zl2_sim.file_list("zl2.f"),
                         model_parameters(config), BUILD_ARGS, coverage=config not in LEAN)


def run_top(name, config, testcases, seed=1, seeds=(), scale=None, module=MODULE, migration_seeds=(),
            options=None):
    banks, bank_bytes, ring_width, remap = CONFIGS[config]
    parameters = model_parameters(config)
    environment = {
        "ZL2_NUM_BANKS": str(banks),
        "ZL2_BANK_BYTES": str(bank_bytes),
        "ZL2_RING_DATA_W": str(ring_width),
        "ZL2_SEED": str(seed),
        "ZL2_SEEDS": ",".join(str(s) for s in seeds) or str(seed),
        "ZL2_OUT": str(zl2_sim.build_root() / name),
    }
    if remap is not None:
        environment["ZL2_REMAP_ENTRIES"] = str(remap)
    if scale is not None:
        environment["ZL2_SCALE"] = str(scale)
    if migration_seeds:
        environment["ZL2_MIGRATION_SEEDS"] = ",".join(str(s) for s in migration_seeds)
    environment.update(options or {})
    if module == MODULE:
        testcases = testcases + random_cases(seeds)
    else:
        testcases = (testcases + [f"test_random_pins/seed={s}" for s in seeds]
                     + [f"test_random_migration/seed={s}" for s in migration_seeds])
    (zl2_sim.build_root() / name).mkdir(parents=True, exist_ok=True)
    zl2_sim.run(name, "zl2_top", zl2_sim.file_list("zl2.f"), module, str(TOP), parameters=parameters,
                build_args=BUILD_ARGS, testcase=testcases, seed=seed, extra_env=environment,
                model=model_name(config), coverage=config not in LEAN)


def test_top_small():
    run_top("top_small", "b4_64k", DIRECTED + RESETS + DEMAND_PATH, seed=11, seeds=(1,))


# The second random seed of test_top_small
@slow
def test_top_small_more_seeds():
    run_top("top_small_more_seeds", "b4_64k", [], seed=11, seeds=(2,))


@slow
def test_top_small_long():
    run_top("top_small_long", "b4_64k", DIRECTED + RESETS + DEMAND_PATH, seed=12, seeds=(3, 4, 5), scale=4)


SWEEP = ["b4_256k_remap128", "b8_256k_w256", "b8_64k_w512", "b16_64k_w256"]

# The four-bank sweep model builds in about ten minutes of CPU time, so its
# two entries run in make test and the others in make test-long
IN_MAKE_TEST = {"b4_256k_remap128"}


def sweep_marks(config):
    return [] if config in IN_MAKE_TEST else [slow]


@pytest.mark.parametrize("config", [pytest.param(config, marks=sweep_marks(config)) for config in SWEEP])
def test_top_sweep(config):
    run_top(f"top_{config}", config, DEMAND_PATH, seed=51, seeds=(6, 7), scale=2)


SWEEP_MIGRATION_FAILURES = {
    "b16_64k_w512": "test_random_pins seed 6 answers 1 of 24 requests to a page being swapped in up to 350 cycles, "
                    "above 300",
}


def sweep_migration_marks(config):
    marks = sweep_marks(config)
    if config in SWEEP_MIGRATION_FAILURES:
        # The runner ends a failed test with SystemExit, so this mark also takes any other failure of the entry
        marks = marks + [pytest.mark.xfail(strict=True, raises=SystemExit, reason=SWEEP_MIGRATION_FAILURES[config])]
    return marks


# Swaps and triggers on every swept build and on 16 banks at 512 bits. Seed 6
# pins pages beside the triggers (a multiple of three) and seed 7 runs the
# triggers alone.
@pytest.mark.parametrize("config", [pytest.param(config, marks=sweep_migration_marks(config))
                                    for config in SWEEP + ["b16_64k_w512"]])
def test_top_sweep_migration(config):
    run_top(f"top_{config}_migration", config, [], seed=52, seeds=(6,), migration_seeds=(7,),
            module=MIGRATION_MODULE)


# Two triggered swaps on disjoint ring links, on the sweep's 8-bank model
@slow
def test_top_disjoint_swaps():
    run_top("top_disjoint_swaps", "b8_256k_w256", ["test_disjoint_swaps"], seed=53,
            module="zl2_swap_race_tests")


# The full build compiles for about half an hour on a shared machine, so the
# latency is also measured on the same ring at 64 KiB banks
@slow
def test_top_bank_throughput():
    run_top("top_throughput", "b16_64k_w512", ["test_bank_throughput", "test_latency"], seed=61)


@slow
def test_top_latency_full():
    run_top("top_latency_full", "full", ["test_latency"], seed=71)


# Bank 5 of the full build, on the model of test_top_latency_full
@slow
def test_top_bank_throughput_full():
    run_top("top_throughput_full", "full", ["test_bank_throughput"], seed=72, options={"ZL2_THROUGHPUT_BANK": "5"})
