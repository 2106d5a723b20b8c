"""Unit tests of zl2_tagdir."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from zl2_sim import ROOT, file_list, run  # noqa: E402

BANK = ROOT / "rtl" / "bank"
SOURCES = file_list("common.f") + [
    BANK / "zl2_bank_arb.v",
    BANK / "zl2_bank_landing.v",
    BANK / "zl2_tagdir_array.v",
    BANK / "zl2_tagdir_sched.v",
    BANK / "zl2_tagdir_victim.v",
    BANK / "zl2_tagdir_maint_decide.v",
    BANK / "zl2_tagdir_decide.v",
    BANK / "zl2_tagdir_engine_decide.v",
    BANK / "zl2_tagdir_lane.v",
    BANK / "zl2_tagdir_engine_answer.v",
    BANK / "zl2_tagdir_install.v",
    BANK / "zl2_tagdir_engine.v",
    BANK / "zl2_tagdir_readout.v",
    BANK / "zl2_tagdir_pipe.v",
    BANK / "zl2_tracker.v",
    BANK / "zl2_evict.v",
    BANK / "zl2_fill_buffer.v",
    BANK / "zl2_tagdir_egress.v",
    BANK / "zl2_tagdir.v",
    ROOT / "dv" / "sva" / "zl2_tagdir_checker.sv",
    ROOT / "dv" / "sva" / "zl2_mig_lock_checker.sv",
    ROOT / "dv" / "sva" / "zl2_tracker_checker.sv",
    ROOT / "dv" / "sva" / "zl2_replay_checker.sv",
    ROOT / "dv" / "sva" / "zl2_bank_landing_checker.sv",
]

BUILDS = {
    "8x128k_512": {"NUM_BANKS": 8, "BANK_BYTES": 131072, "RING_DATA_W": 512, "BANK_ID": 3},
    "16x64k_256": {"NUM_BANKS": 16, "BANK_BYTES": 65536, "RING_DATA_W": 256, "BANK_ID": 12},
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_zl2_tagdir(build):
    parameters = dict(BUILDS[build])
    parameters["REMAP_ENTRIES"] = min(1024, parameters["BANK_BYTES"] // 512)
    slots = parameters["NUM_BANKS"] // 2 * 2 + parameters["NUM_BANKS"]
    parameters["SLOT_W"] = (slots - 1).bit_length()
    env = {f"ZL2_{name}": str(value) for name, value in parameters.items()}
    del parameters["BANK_ID"]
    run(
        name=f"zl2_tagdir_{build}",
        toplevel="zl2_tagdir",
        sources=SOURCES,
        test_module="zl2_tagdir_tb",
        test_dir=HERE,
        parameters=parameters,
        seed=2,
        extra_env=env,
    )
