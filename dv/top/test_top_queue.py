"""Pytest entries for the stress of a bank whose tracker stays full."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

import zl2_sim  # noqa: E402
from test_top import BUILD_ARGS, LEAN, model_name, model_parameters, slow  # noqa: E402


def run_queue(name, config, seeds, seed=94):
    parameters = model_parameters(config)
    out = zl2_sim.build_root() / name
    out.mkdir(parents=True, exist_ok=True)
    environment = {
        "ZL2_NUM_BANKS": str(parameters["NUM_BANKS"]),
        "ZL2_BANK_BYTES": str(parameters["BANK_BYTES"]),
        "ZL2_RING_DATA_W": str(parameters["RING_DATA_W"]),
        "ZL2_SEED": str(seed),
        "ZL2_SEEDS": ",".join(str(s) for s in seeds),
        "ZL2_OUT": str(out),
    }
    testcases = [f"test_tracker_queue_stress/seed={s}" for s in seeds]
    zl2_sim.run(name, "zl2_top", zl2_sim.file_list("zl2.f"), "zl2_queue_tests", str(TOP), parameters=parameters,
                build_args=BUILD_ARGS, testcase=testcases, seed=seed, extra_env=environment,
                model=model_name(config), coverage=config not in LEAN)


def test_top_tracker_queue():
    run_queue("top_tracker_queue", "b4_64k", (1, 2, 3))


# Sixteen cores on the model of test_top_latency_full, at banks 1 and 5
@slow
def test_top_tracker_queue_full():
    run_queue("top_tracker_queue_full", "full", (1, 5))
