"""Migration-table storage per named build, against the limit of 3 percent of bank SRAM."""

import re
import subprocess

import pytest

from zl2_sim import INCLUDE, ROOT, build_root

LIMIT_PERCENT = 3.0

BUILDS = {
    "full": (16, 2097152),
    "migration": (8, 262144),
    "pnr": (4, 65536),
}

# Corners of the parameter sweep; the 16-bank points at small banks carry a
# 4,096-bit proximity table per bank and are over the limit (a known issue)
SWEEP = {
    "sweep_4x64k": (4, 65536, False),
    "sweep_4x256k": (4, 262144, False),
    "sweep_8x64k": (8, 65536, False),
    "sweep_16x64k": (16, 65536, True),
    "sweep_16x128k": (16, 131072, True),
    "sweep_16x256k": (16, 262144, True),
}


def storage(name, banks, bank_bytes):
    out_dir = build_root() / "storage"
    out_dir.mkdir(parents=True, exist_ok=True)
    image = out_dir / f"{name}.vvp"
    source = ROOT / "dv" / "unit" / "storage" / "zl2_storage.v"
    subprocess.run(
        ["iverilog", "-g2005", "-I", str(INCLUDE), "-s", "zl2_storage",
         f"-Pzl2_storage.NUM_BANKS={banks}", f"-Pzl2_storage.BANK_BYTES={bank_bytes}",
         "-o", str(image), str(source)],
        check=True,
    )
    text = subprocess.run(["vvp", "-n", str(image)], check=True, capture_output=True,
                          text=True).stdout
    line = next(l for l in text.splitlines() if l.startswith("STORAGE "))
    return {k: int(v) for k, v in re.findall(r"(\w+)=(\d+)", line)}


def check(name, banks, bank_bytes):
    figures = storage(name, banks, bank_bytes)
    percent = 100.0 * figures["tables"] / figures["sram"]
    print(f"{name}: tables {figures['tables']} bits, bank SRAM {figures['sram']} bits, "
          f"{percent:.2f} percent")
    assert figures["tables"] == (figures["forward"] + figures["inverse"] + figures["heat"]
                                 + figures["proximity"])
    assert percent <= LIMIT_PERCENT


@pytest.mark.parametrize("name", list(BUILDS))
def test_storage_within_limit(name):
    check(name, *BUILDS[name])


@pytest.mark.parametrize("name", list(SWEEP))
def test_storage_sweep(name, request):
    banks, bank_bytes, over = SWEEP[name]
    if over:
        request.applymarker(pytest.mark.xfail(strict=True, reason="proximity table per bank"))
    check(name, banks, bank_bytes)
