"""Unit test of zl2_data."""

from pathlib import Path

import pytest

from zl2_sim import ROOT, run

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "common" / "zl2_ram_sp.v",
    ROOT / "rtl" / "common" / "zl2_secded_enc.v",
    ROOT / "rtl" / "common" / "zl2_secded_dec.v",
    ROOT / "rtl" / "bank" / "zl2_data.v",
    ROOT / "dv" / "sva" / "zl2_data_checker.sv",
]


@pytest.mark.parametrize("bank_bytes", [65536, 262144])
def test_zl2_data(bank_bytes):
    run(
        name=f"zl2_data_{bank_bytes}",
        toplevel="zl2_data",
        sources=SOURCES,
        test_module="zl2_data_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": 4, "BANK_BYTES": bank_bytes, "RING_DATA_W": 512,
                    "REMAP_ENTRIES": 128},
        seed=3,
    )


def test_zl2_data_counts():
    run(
        name="zl2_data_counts",
        toplevel="zl2_data_counts_harness",
        sources=SOURCES + [ROOT / "rtl" / "bank" / "zl2_bank_csr.v", HERE / "zl2_data_counts_harness.v"],
        test_module="zl2_data_counts_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": 4, "BANK_BYTES": 65536, "RING_DATA_W": 512,
                    "REMAP_ENTRIES": 128},
        seed=3,
    )
