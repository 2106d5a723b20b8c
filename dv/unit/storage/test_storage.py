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

# Corners of the parameter sweep
SWEEP = {
    "sweep_4x64k": (4, 65536),
    "sweep_4x256k": (4, 262144),
    "sweep_8x64k": (8, 65536),
    "sweep_16x64k": (16, 65536),
    "sweep_16x128k": (16, 131072),
    "sweep_16x256k": (16, 262144),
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
    assert figures["banks"] == banks and figures["bank_bytes"] == bank_bytes
    assert figures["per_bank"] == figures["forward"] + figures["inverse"] + figures["heat"]
    # The chip's one proximity table is shared out over the banks
    proximity = figures["proximity_chip"] / banks
    tables = figures["per_bank"] + proximity
    percent = 100.0 * tables / figures["sram"]
    print(f"{name}: forward {figures['forward']}, inverse {figures['inverse']}, "
          f"counters {figures['heat']}, proximity {proximity:g} of {figures['proximity_chip']} "
          f"bits per chip; tables {tables:g} of {figures['sram']} bank SRAM bits, "
          f"{percent:.3f} percent")
    assert percent <= LIMIT_PERCENT, f"{name}: {percent:.2f} percent"


@pytest.mark.parametrize("name", list(BUILDS))
def test_storage_within_limit(name):
    check(name, *BUILDS[name])


@pytest.mark.parametrize("name", list(SWEEP))
def test_storage_sweep(name):
    check(name, *SWEEP[name])
