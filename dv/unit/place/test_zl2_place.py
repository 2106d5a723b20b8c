"""Unit test of zl2_place: the placement units of every bank sharing one zl2_prox."""

from pathlib import Path

import pytest

from zl2_sim import ROOT, long_run, run

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "common" / "zl2_rr_arb.v",
    ROOT / "rtl" / "heat" / "zl2_place.v",
    ROOT / "rtl" / "heat" / "zl2_prox.v",
    ROOT / "dv" / "sva" / "zl2_place_checker.sv",
    ROOT / "dv" / "sva" / "zl2_prox_checker.sv",
    HERE / "zl2_place_harness.v",
]

# NUM_BANKS, BANK_BYTES, eight banks in make test-long
BUILDS = [
    (16, 2097152),
    pytest.param(8, 262144, marks=long_run),
    (4, 65536),
]


@pytest.mark.parametrize("num_banks,bank_bytes", BUILDS)
def test_zl2_place(num_banks, bank_bytes):
    run(
        name=f"zl2_place_{num_banks}_{bank_bytes}",
        toplevel="zl2_place_harness",
        sources=SOURCES,
        test_module="zl2_place_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": num_banks, "BANK_BYTES": bank_bytes, "RING_DATA_W": 512},
        seed=4,
    )
