"""Unit test of zl2_place."""

from pathlib import Path

import pytest

from zl2_sim import ROOT, run

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "heat" / "zl2_place.v",
    ROOT / "dv" / "sva" / "zl2_place_checker.sv",
]

# NUM_BANKS, BANK_BYTES, BANK_ID
BUILDS = [
    (16, 2097152, 5),
    (16, 65536, 14),
    (8, 262144, 2),
    (4, 65536, 1),
]


@pytest.mark.parametrize("num_banks,bank_bytes,bank_id", BUILDS)
def test_zl2_place(num_banks, bank_bytes, bank_id):
    run(
        name=f"zl2_place_{num_banks}_{bank_bytes}_{bank_id}",
        toplevel="zl2_place",
        sources=SOURCES,
        test_module="zl2_place_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": num_banks, "BANK_BYTES": bank_bytes, "RING_DATA_W": 512,
                    "BANK_ID": bank_id},
        seed=4,
    )
