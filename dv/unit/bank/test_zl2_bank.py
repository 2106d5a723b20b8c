"""Bank-level tests of zl2_bank."""

import json
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from zl2_sim import ROOT, build_root, file_list, run  # noqa: E402

SOURCES = file_list("common.f") + file_list("bank.f") + [
    ROOT / "dv" / "sva" / "zl2_tagdir_checker.sv",
    ROOT / "dv" / "sva" / "zl2_mig_lock_checker.sv",
    ROOT / "dv" / "sva" / "zl2_tracker_checker.sv",
    ROOT / "dv" / "sva" / "zl2_park_checker.sv",
    ROOT / "dv" / "sva" / "zl2_mig_xfer_checker.sv",
    ROOT / "dv" / "sva" / "zl2_bank_checker.sv",
    ROOT / "dv" / "sva" / "zl2_maint_checker.sv",
    ROOT / "dv" / "sva" / "zl2_replay_checker.sv",
    ROOT / "dv" / "sva" / "zl2_bank_landing_checker.sv",
]

BUILDS = {
    "16x128k_512": {"NUM_BANKS": 16, "BANK_BYTES": 131072, "RING_DATA_W": 512, "BANK_ID": 5},
    "4x64k_256": {"NUM_BANKS": 4, "BANK_BYTES": 65536, "RING_DATA_W": 256, "BANK_ID": 2},
}


def run_bank(build, testcase=None, seed=1, module="zl2_bank_tb", extra_env=None):
    parameters = dict(BUILDS[build])
    parameters["REMAP_ENTRIES"] = min(1024, parameters["BANK_BYTES"] // 512)
    env = {f"ZL2_{name}": str(value) for name, value in parameters.items()}
    env.update(extra_env or {})
    del parameters["BANK_ID"]
    env["ZL2_SEED"] = str(seed)
    run(
        name=f"zl2_bank_{build}",
        toplevel="zl2_bank",
        sources=SOURCES,
        test_module=module,
        test_dir=HERE,
        parameters=parameters,
        testcase=testcase,
        seed=seed,
        extra_env=env,
    )


def test_zl2_bank_full_ring():
    run_bank("16x128k_512")


def test_zl2_bank_half_ring_small():
    run_bank("4x64k_256", testcase=["random_traffic", "upgrades_and_writebacks", "reset_mid_traffic",
                                    "fill_credit_deadlock", "ecc_errors", "ecc_error_with_dirty_owner",
                                    "tag_parity", "ecc_counted_once", "two_errors_one_cycle",
                                    "lost_victims_free_their_entries", "one_line_four_cores",
                                    "full_tracker_turns"])


def test_zl2_bank_maint():
    run_bank("16x128k_512", module="zl2_bank_maint_tb")


def test_zl2_bank_maint_small():
    run_bank("4x64k_256", module="zl2_bank_maint_tb")


class ThroughputMiss(AssertionError):
    """The throughput run whose only failed check is its figure."""


def test_zl2_bank_ring_throughput():
    figures_path = build_root() / "zl2_bank_ring_throughput.json"
    figures_path.unlink(missing_ok=True)
    try:
        run_bank("16x128k_512", module="zl2_bank_ring_tb", extra_env={"ZL2_FIGURES": str(figures_path)})
    except (AssertionError, SystemExit):
        figures = json.loads(figures_path.read_text()) if figures_path.exists() else {}
        if figures.get("per_cycle", 1.0) < 0.8:
            raise ThroughputMiss(f"{figures['hits']} hits in {figures['cycles']} cycles: {figures}") from None
        raise
