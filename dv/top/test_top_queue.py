"""Pytest entry for the stress of a bank whose tracker stays full."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
TOP = Path(__file__).resolve().parent

# The simulator's Python path is taken from ours
sys.path[:0] = [str(DV), str(TOP)]

import zl2_sim  # noqa: E402
from test_top import BUILD_ARGS, model_name, model_parameters  # noqa: E402

QUEUE_SEEDS = (1, 2, 3)


def test_top_tracker_queue():
    name = "top_tracker_queue"
    parameters = model_parameters("b4_64k")
    out = zl2_sim.build_root() / name
    out.mkdir(parents=True, exist_ok=True)
    environment = {
        "ZL2_NUM_BANKS": str(parameters["NUM_BANKS"]),
        "ZL2_BANK_BYTES": str(parameters["BANK_BYTES"]),
        "ZL2_RING_DATA_W": str(parameters["RING_DATA_W"]),
        "ZL2_SEED": "94",
        "ZL2_SEEDS": ",".join(str(seed) for seed in QUEUE_SEEDS),
        "ZL2_OUT": str(out),
    }
    testcases = [f"test_tracker_queue_stress/seed={seed}" for seed in QUEUE_SEEDS]
    zl2_sim.run(name, "zl2_top", zl2_sim.file_list("zl2.f"), "zl2_queue_tests", str(TOP), parameters=parameters,
                build_args=BUILD_ARGS, testcase=testcases, seed=94, extra_env=environment,
                model=model_name("b4_64k"))
