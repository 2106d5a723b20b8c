"""Unit test of zl2_csr."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from zl2_sim import ROOT, file_list, run  # noqa: E402

SOURCES = [
    ROOT / "rtl" / "common" / "zl2_sync.v",
] + file_list("csr.f") + [
    ROOT / "dv" / "sva" / "zl2_csr_checker.sv",
]

# (parameters, clk period ps, pclk period ps)
BUILDS = {
    "b16_fast_clk": ({"NUM_BANKS": 16, "BANK_BYTES": 2097152, "RING_DATA_W": 512,
                      "REMAP_ENTRIES": 1024}, 2500, 7300),
    "b4_fast_pclk": ({"NUM_BANKS": 4, "BANK_BYTES": 65536, "RING_DATA_W": 256,
                      "REMAP_ENTRIES": 128}, 11700, 3100),
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_zl2_csr(build):
    parameters, clk_ps, pclk_ps = BUILDS[build]
    run(
        name=f"zl2_csr_{build}",
        toplevel="zl2_csr",
        sources=SOURCES,
        test_module="zl2_csr_tb",
        test_dir=HERE,
        parameters=parameters,
        seed=7,
        extra_env={"ZL2_CLK_PS": str(clk_ps), "ZL2_PCLK_PS": str(pclk_ps)},
    )
