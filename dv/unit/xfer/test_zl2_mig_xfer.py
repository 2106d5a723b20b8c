"""Unit tests of the line mover, two movers linked by their migration lanes."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from zl2_sim import ROOT, file_list, run  # noqa: E402

BANK = ROOT / "rtl" / "bank"
SOURCES = file_list("common.f") + [
    BANK / "zl2_park.v",
    BANK / "zl2_mig_window.v",
    BANK / "zl2_mig_xfer_park.v",
    BANK / "zl2_mig_xfer_send.v",
    BANK / "zl2_mig_xfer_lines.v",
    BANK / "zl2_mig_xfer_eop.v",
    BANK / "zl2_mig_xfer.v",
    HERE / "zl2_mig_xfer_tb.v",
    ROOT / "dv" / "sva" / "zl2_fifo_checker.sv",
    ROOT / "dv" / "sva" / "zl2_park_checker.sv",
    ROOT / "dv" / "sva" / "zl2_mig_xfer_checker.sv",
    ROOT / "dv" / "sva" / "zl2_mig_xfer_swap_checker.sv",
]

BUILDS = {
    "4x64k_256": {"NUM_BANKS": 4, "BANK_BYTES": 65536, "RING_DATA_W": 256,
                  "BANK_A": 0, "BANK_B": 3},
    "16x128k_512": {"NUM_BANKS": 16, "BANK_BYTES": 131072, "RING_DATA_W": 512,
                    "BANK_A": 5, "BANK_B": 12},
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_zl2_mig_xfer(build):
    parameters = dict(BUILDS[build])
    parameters["REMAP_ENTRIES"] = min(1024, parameters["BANK_BYTES"] // 512)
    env = {f"ZL2_{name}": str(value) for name, value in parameters.items()}
    env["ZL2_SEED"] = "3"
    run(
        name=f"zl2_mig_xfer_{build}",
        toplevel="zl2_mig_xfer_tb",
        sources=SOURCES,
        test_module="zl2_mig_xfer_tb",
        test_dir=HERE,
        parameters=parameters,
        seed=3,
        extra_env=env,
    )
