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


@pytest.mark.parametrize("name", list(BUILDS))
def test_storage_within_limit(name):
    figures = storage(name, *BUILDS[name])
    percent = 100.0 * figures["tables"] / figures["sram"]
    print(f"{name}: tables {figures['tables']} bits, bank SRAM {figures['sram']} bits, "
          f"{percent:.2f} percent")
    assert figures["tables"] == (figures["forward"] + figures["inverse"] + figures["heat"]
                                 + figures["proximity"])
    assert percent <= LIMIT_PERCENT
