"""Unit test of zl2_csr."""

import os
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

from zl2_sim import ROOT, build_root, file_list, run  # noqa: E402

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

# A presetn pulse in the window after a clk reset delays service past the window
LATE_SERVICE = {
    "b16_equal_clocks": "a read starting 22.5 cycles after rst_n rose got PSLVERR after a presetn pulse in the "
                        "window (known issues)",
    "b4_slow_pclk": "reads starting up to 16.9 pclk cycles after rst_n rose got PSLVERR after a presetn pulse in "
                    "the window (known issues)",
}


class LateService(AssertionError):
    """Every test of a build that failed, failed only on service after a clk reset's window."""


def late_service_only(results):
    types = [failure.get("type") for failure in ElementTree.parse(results).iter("failure")]
    return bool(types) and all(each == "LateService" for each in types)


@pytest.mark.parametrize("build", [
    pytest.param(build, marks=[pytest.mark.xfail(strict=True, raises=LateService, reason=LATE_SERVICE[build])]
                 if build in LATE_SERVICE else []) for build in BUILDS])
def test_zl2_csr(build):
    parameters, clk_ps, pclk_ps, model, testcase = BUILDS[build]
    name = f"zl2_csr_{build}"
    results = build_root() / f"zl2_csr_{model}" / f"{name}_{os.getpid()}_results.xml"
    results.unlink(missing_ok=True)
    try:
        run(
            name=name,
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
    except SystemExit:
        if results.exists() and late_service_only(results):
            raise LateService(f"{name}: accesses got PSLVERR after a clk reset's window with presetn pulsed in it, "
                              "and every other check passed") from None
        raise
