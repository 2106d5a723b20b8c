"""Unit test of zl2_mem."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from zl2_sim import ROOT, file_list, long_run, run  # noqa: E402

# The common-block checkers are left out: they evaluate at time zero on
# random state, before the testbench can drive rst_n low.
SOURCES = file_list("common.f") + file_list("mem.f") + [
    ROOT / "dv" / "sva" / "zl2_mem_checker.sv",
]

BUILDS = {
    "b16_w512": {"NUM_BANKS": 16, "BANK_BYTES": 65536, "RING_DATA_W": 512,
                 "REMAP_ENTRIES": 128, "BRIDGE_ID": 0},
    "b4_w256": {"NUM_BANKS": 4, "BANK_BYTES": 65536, "RING_DATA_W": 256,
                "REMAP_ENTRIES": 128, "BRIDGE_ID": 1},
    "b8_w512": {"NUM_BANKS": 8, "BANK_BYTES": 262144, "RING_DATA_W": 512,
                "REMAP_ENTRIES": 512, "BRIDGE_ID": 1},
}


# Eight banks lie between the other two and run in make test-long
@pytest.mark.parametrize("build", [
    "b16_w512",
    "b4_w256",
    pytest.param("b8_w512", marks=long_run),
])
def test_zl2_mem(build):
    run(
        name=f"zl2_mem_{build}",
        toplevel="zl2_mem",
        sources=SOURCES,
        test_module="zl2_mem_tb",
        test_dir=HERE,
        parameters=BUILDS[build],
        seed=11,
    )
