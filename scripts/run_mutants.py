#!/usr/bin/env python3
"""Apply each fault row of dv/mutants.tsv to its own copy of the repository and run its test."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
FIELDS = ["id", "unit", "file", "line", "old", "new", "test"]

# A compile error names file:line:column. Assertion failures and $stop carry no column.
BUILD_ERROR = re.compile(r"^%Error(-[A-Z0-9_]+)?: \S+:\d+:\d+: |^\S+\.(cpp|h):\d+:\d+: error:", re.M)

# A kill needs a failed test case, a failed assertion or the cycle watchdog
KILL = re.compile(r"\*\* \S+ +FAIL |Assertion failed|cycle watchdog expired|\d+ of \d+ tests failed")


def read_rows(table):
    rows = []
    for line in table.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        values = line.split("\t")
        if values[0] == "id":
            continue
        rows.append(dict(zip(FIELDS, values)))
    return rows


def enabled_units(path):
    units = set()
    for line in path.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            units.add(line)
    return units


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, symlinks=True,
                    ignore=shutil.ignore_patterns(".git", "build", "__pycache__", "sim_build"))


def apply_fault(copy, row):
    path = copy / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"].strip():
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] if row["new"] else ""
    path.write_text("\n".join(lines))
    return True


def run_row(row, timeout):
    copy = ROOT / "build" / "mutants" / row["id"]
    copy_tree(copy)
    if not apply_fault(copy, row):
        return "line-gone", 0.0
    env = dict(os.environ, ZL2_BUILD=str(copy / "build" / "sim"))
    start = time.monotonic()
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]],
            cwd=copy, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
            text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", time.monotonic() - start
    elapsed = time.monotonic() - start
    (copy / "mutant.log").write_text(result.stdout)
    if result.returncode == 0:
        return "survived", elapsed
    if BUILD_ERROR.search(result.stdout):
        return "build-error", elapsed
    if KILL.search(result.stdout):
        return "killed", elapsed
    return "error", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run (default: every row of an enabled unit)")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants.tsv")
    parser.add_argument("--enabled", type=Path, default=ROOT / "dv" / "mutants_enabled.txt")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=1200.0, help="wall-clock seconds per row")
    args = parser.parse_args()

    rows = read_rows(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    else:
        units = enabled_units(args.enabled)
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print("no mutant rows selected")
        return 1

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, args.timeout), rows))

    report = ROOT / "build" / "mutants" / "results.tsv"
    report.parent.mkdir(parents=True, exist_ok=True)
    with report.open("w") as out:
        out.write("id\tunit\tresult\tseconds\ttest\n")
        for row, (result, seconds) in zip(rows, outcomes):
            out.write(f"{row['id']}\t{row['unit']}\t{result}\t{seconds:.0f}\t{row['test']}\n")
            print(f"{row['id']}  {row['unit']:8}  {result:11}  {seconds:6.0f} s  {row['file']}:{row['line']}")
    killed = sum(1 for result, _ in outcomes if result == "killed")
    print(f"{killed} killed, {len(rows) - killed} not killed, of {len(rows)}")
    return 0 if killed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
