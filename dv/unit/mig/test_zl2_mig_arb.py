"""Unit test of zl2_mig_arb."""

from pathlib import Path

import pytest

from zl2_sim import ROOT, long_run, run

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "common" / "zl2_rr_arb.v",
    ROOT / "rtl" / "mig" / "zl2_mig_arb.v",
    ROOT / "dv" / "sva" / "zl2_mig_arb_checker.sv",
]


# Eight banks in make test-long
@pytest.mark.parametrize("num_banks", [4, pytest.param(8, marks=long_run), 16])
def test_zl2_mig_arb(num_banks):
    run(
        name=f"zl2_mig_arb_{num_banks}",
        toplevel="zl2_mig_arb",
        sources=SOURCES,
        test_module="zl2_mig_arb_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": num_banks, "BANK_BYTES": 65536, "RING_DATA_W": 512,
                    "REMAP_ENTRIES": 128},
        seed=3,
    )
