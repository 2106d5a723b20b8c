"""Ring stop unit tests at every bank count and data ring width."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

import zl2_sim  # noqa: E402


# The 256-bit ring is shipped at four banks only (the narrow build), so at
# 8 and 16 banks it runs in the long run
@pytest.mark.parametrize("num_banks,ring_data_w", [
    (4, 256),
    (4, 512),
    pytest.param(8, 256, marks=zl2_sim.long_run),
    (8, 512),
    pytest.param(16, 256, marks=zl2_sim.long_run),
    (16, 512),
])
def test_ring(num_banks, ring_data_w):
    zl2_sim.run(
        name=f"ring_{num_banks}_{ring_data_w}",
        toplevel="zl2_ring_tb",
        sources=zl2_sim.file_list("common.f") + zl2_sim.file_list("ring.f") + [
            zl2_sim.ROOT / "dv" / "sva" / "zl2_fifo_checker.sv",
            zl2_sim.ROOT / "dv" / "sva" / "zl2_ring_checker.sv",
            HERE / "zl2_ring_tb.v",
        ],
        test_module="ring_tests",
        test_dir=HERE,
        parameters={"NUM_BANKS": num_banks, "RING_DATA_W": ring_data_w},
        # The ten-stop model is tens of megabytes of C++. Small functions keep
        # each compile short, and zl2_sim compiles the per-cycle code at -O1.
        build_args=["--output-split-cfuncs", "1000"],
        seed=num_banks * 1000 + ring_data_w,
    )
