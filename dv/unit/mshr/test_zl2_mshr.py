"""Unit test of zl2_mshr."""

from pathlib import Path

import pytest

from zl2_sim import ROOT, run

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "common" / "zl2_fifo.v",
    ROOT / "rtl" / "common" / "zl2_rr_arb.v",
    ROOT / "rtl" / "common" / "zl2_ram_1r1w.v",
    ROOT / "rtl" / "bank" / "zl2_mshr.v",
    ROOT / "dv" / "sva" / "zl2_mshr_checker.sv",
]


@pytest.mark.parametrize("ring_data_w", [512, 256])
def test_zl2_mshr(ring_data_w):
    run(
        name=f"zl2_mshr_{ring_data_w}",
        toplevel="zl2_mshr",
        sources=SOURCES,
        test_module="zl2_mshr_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": 4, "BANK_BYTES": 65536, "RING_DATA_W": ring_data_w,
                    "REMAP_ENTRIES": 128},
        extra_env={"ZL2_BANK_ID": "2"},
        seed=7,
    )
