"""Unit test of zl2_remap."""

from pathlib import Path

import pytest

from zl2_sim import ROOT, long_run, run

HERE = Path(__file__).resolve().parent

SOURCES = [
    ROOT / "rtl" / "common" / "zl2_ram_1r1w.v",
    ROOT / "rtl" / "bank" / "zl2_remap_pins.v",
    ROOT / "rtl" / "bank" / "zl2_remap.v",
    ROOT / "dv" / "sva" / "zl2_remap_checker.sv",
]

# Each remap size and each bank count appears at least once in make test,
# and the other two pairings in make test-long. Two banks is the size the
# proofs run at.
BUILDS = [
    (2, 128, 1),
    pytest.param(2, 1024, 0, marks=long_run),
    (4, 512, 3),
    pytest.param(16, 128, 5, marks=long_run),
    (16, 1024, 14),
]


@pytest.mark.parametrize("num_banks,entries,bank_id", BUILDS)
def test_zl2_remap(num_banks, entries, bank_id):
    run(
        name=f"zl2_remap_{num_banks}_{entries}",
        toplevel="zl2_remap",
        sources=SOURCES,
        test_module="zl2_remap_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": num_banks, "BANK_BYTES": 65536, "RING_DATA_W": 512,
                    "REMAP_ENTRIES": entries},
        extra_env={"ZL2_BANK_ID": str(bank_id)},
        seed=5,
    )
