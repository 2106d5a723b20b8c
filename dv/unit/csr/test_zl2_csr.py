"""Unit test of zl2_csr."""

import re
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

B16 = {"NUM_BANKS": 16, "BANK_BYTES": 2097152, "RING_DATA_W": 512, "REMAP_ENTRIES": 1024}
B4 = {"NUM_BANKS": 4, "BANK_BYTES": 65536, "RING_DATA_W": 256, "REMAP_ENTRIES": 128}

TESTS = re.findall(r"^@cocotb\.test\(\)\nasync def (\w+)", (HERE / "zl2_csr_tb.py").read_text(), re.M)
RESET_TESTS = ["test_clk_reset_after_answer", "test_second_clk_reset_after_short_one",
               "test_one_cycle_clk_reset_in_wait", "test_presetn_pulse_in_clk_reset_window",
               "test_clk_reset_random_traffic"]
# With pclk much faster than clk the APB side fails an access while a short clk reset still lasts, so
# no access can meet a second one
OUTLIVES = [name for name in TESTS if name != "test_second_clk_reset_after_short_one"]

# (parameters, clk period ps, pclk period ps, model built by the first build, test cases)
BUILDS = {
    "b16_fast_clk": (B16, 2500, 7300, "b16_fast_clk", TESTS),
    "b4_fast_pclk": (B4, 11700, 3100, "b4_fast_pclk", OUTLIVES),
    "b16_equal_clocks": (B16, 2500, 2500, "b16_fast_clk", RESET_TESTS),
    "b4_slow_pclk": (B4, 1000, 37000, "b4_fast_pclk", RESET_TESTS),
    "b16_slow_clk": (B16, 37000, 1000, "b16_fast_clk",
                     [name for name in RESET_TESTS if name in OUTLIVES]),
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_zl2_csr(build):
    parameters, clk_ps, pclk_ps, model, testcase = BUILDS[build]
    run(
        name=f"zl2_csr_{build}",
        toplevel="zl2_csr",
        sources=SOURCES,
        test_module="zl2_csr_tb",
        test_dir=HERE,
        parameters=parameters,
        testcase=testcase,
        seed=7,
        extra_env={"ZL2_CLK_PS": str(clk_ps), "ZL2_PCLK_PS": str(pclk_ps)},
        model=f"zl2_csr_{model}",
    )
