"""Unit test of zl2_heat."""

from pathlib import Path

import pytest

from zl2_sim import ROOT, long_run, run

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "common" / "zl2_fifo.v",
    ROOT / "rtl" / "common" / "zl2_ram_1r1w.v",
    ROOT / "rtl" / "common" / "zl2_plru16.v",
    ROOT / "rtl" / "heat" / "zl2_heat_array.v",
    ROOT / "rtl" / "heat" / "zl2_heat_update.v",
    ROOT / "rtl" / "heat" / "zl2_heat.v",
    ROOT / "dv" / "sva" / "zl2_heat_checker.sv",
]

# NUM_BANKS, BANK_BYTES, bank number: 32, 4 and 1 page sets, the middle one in
# make test-long
BUILDS = [
    (16, 2097152, 5),
    pytest.param(8, 262144, 6, marks=long_run),
    (4, 65536, 1),
]


@pytest.mark.parametrize("num_banks,bank_bytes,bank_id", BUILDS)
def test_zl2_heat(num_banks, bank_bytes, bank_id):
    run(
        name=f"zl2_heat_{num_banks}_{bank_bytes}",
        toplevel="zl2_heat",
        sources=SOURCES,
        test_module="zl2_heat_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": num_banks, "BANK_BYTES": bank_bytes, "RING_DATA_W": 512},
        extra_env={"ZL2_BANK_ID": str(bank_id)},
        seed=3,
    )
