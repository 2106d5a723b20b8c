"""Unit tests of zl2_agent at both ring widths and at the smallest and largest bank counts."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

import zl2_sim  # noqa: E402

# The four-bank agent at 512 bits is the one of every top-level entry
BUILDS = [
    (4, 256, 1),
    pytest.param(4, 512, 0, marks=zl2_sim.long_run),
    pytest.param(16, 256, 5, marks=zl2_sim.long_run),
    (16, 512, 2),
]


@pytest.mark.parametrize("num_banks,ring_data_w,cluster", BUILDS)
def test_zl2_agent(num_banks, ring_data_w, cluster):
    zl2_sim.run(
        name=f"agent_{num_banks}_{ring_data_w}",
        toplevel="zl2_agent",
        sources=zl2_sim.file_list("common.f") + zl2_sim.file_list("agent.f") + [
            zl2_sim.ROOT / "dv" / "sva" / "zl2_fifo_checker.sv",
            zl2_sim.ROOT / "dv" / "sva" / "zl2_rr_arb_checker.sv",
            zl2_sim.ROOT / "dv" / "sva" / "zl2_agent_checker.sv",
        ],
        test_module="zl2_agent_tb",
        test_dir=HERE,
        parameters={"NUM_BANKS": num_banks, "BANK_BYTES": 65536, "RING_DATA_W": ring_data_w,
                    "REMAP_ENTRIES": 128},
        extra_env={"AGENT_NUM_BANKS": str(num_banks), "AGENT_RING_DATA_W": str(ring_data_w),
                   "AGENT_CLUSTER": str(cluster), "AGENT_SEED": str(num_banks + ring_data_w)},
        seed=num_banks * 1000 + ring_data_w,
    )
