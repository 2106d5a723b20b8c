#!/usr/bin/env python3
"""Apply each fault row of dv/mutants.tsv to its own copy of the repository and run its test."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
FIELDS = ["id", "unit", "file", "line", "old", "new", "test"]

# How far from its recorded line a row's old text is looked for
SEARCH_LINES = 60

# A compile error names file:line:column. Assertion failures and $stop carry no column.
BUILD_ERROR = re.compile(r"^%Error(-[A-Z0-9_]+)?: \S+:\d+:\d+: |^\S+\.(cpp|h):\d+:\d+: error:", re.M)

# A kill needs a failed test case, a failed assertion or the cycle watchdog
KILL = re.compile(r"\*\* \S+ +FAIL |Assertion failed|cycle watchdog expired|\d+ of \d+ tests failed")

# A row whose test is "eqy TOP [FILE.v ...] [!SIGNAL ...] [NAME=VALUE ...]" is
# cleared by an equivalence proof (run with --eqy) of TOP built from the
# row's file and the files named, flattened, with every other module of the
# unit as a black box, at those parameters. Signals marked ! are left
# unmatched, so only their consumers are compared. A row whose test begins
# with "waived" has its reason in doc/verification.rst.
EQY_TEST = re.compile(r"^eqy (\w+)((?: \S+)*)$")


class TextGone(Exception):
    pass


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


def locate(lines, row):
    """Index of the row's old text, the occurrence nearest its recorded line within SEARCH_LINES."""
    want = row["old"].strip()
    recorded = int(row["line"]) - 1
    hits = [index for index, text in enumerate(lines)
            if text.strip() == want and abs(index - recorded) <= SEARCH_LINES]
    if not hits:
        raise TextGone(f"{row['id']}: '{want}' is not within {SEARCH_LINES} lines of "
                       f"{row['file']}:{row['line']}")
    hits.sort(key=lambda index: abs(index - recorded))
    if len(hits) > 1 and abs(hits[0] - recorded) == abs(hits[1] - recorded):
        raise TextGone(f"{row['id']}: '{want}' occurs at equal distance on both sides of "
                       f"{row['file']}:{row['line']}")
    return hits[0]


def apply_fault(copy, row):
    """Rewrite the row's line in the copy; return the line number used."""
    path = copy / row["file"]
    if not path.exists():
        raise TextGone(f"{row['id']}: {row['file']} does not exist")
    lines = path.read_text().split("\n")
    index = locate(lines, row)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] if row["new"] else ""
    path.write_text("\n".join(lines))
    return index + 1


def source_files(unit):
    files = []
    for name in ("common.f", f"{unit}.f"):
        for line in (ROOT / "rtl" / name).read_text().splitlines():
            line = line.split("//")[0].strip()
            if line and not line.startswith(("+", "-")):
                files.append(line)
    return files


def write_eqy(copy, row, top, words):
    """Equivalence check of the unmutated tree (gold) against the copy (gate)."""
    files = [row["file"]] + [w for w in words if w.endswith(".v")]
    unmatched = [w[1:] for w in words if w.startswith("!")]
    parameters = [w.split("=") for w in words if "=" in w]
    others = [f for f in source_files(row["unit"]) if f not in files]
    chparam = " ".join(f"-set {name} {value}" for name, value in parameters)

    def design(tree):
        lines = [f"read_verilog -sv -lib -I {tree / 'rtl' / 'include'} " + " ".join(str(tree / f) for f in others)]
        lines += [f"read_verilog -sv -I {tree / 'rtl' / 'include'} {tree / f}" for f in files]
        if chparam:
            lines.append(f"chparam {chparam} {top}")
        lines += [f"prep -top {top}", "flatten", "memory_map", "opt_clean"]
        return "\n".join(lines)

    match = "".join(f"gold-nomatch *{name}\ngate-nomatch *{name}\n" for name in unmatched)
    config = copy / f"{row['id']}.eqy"
    config.write_text(f"""[gold]
{design(ROOT)}

[gate]
{design(copy)}

[match *]
{match}
# Data buses share one partition, rather than one per bit
[collect *]
group *data*
join *

# Induction up to four steps, so a field carried two stages past its
# qualifier is still seen together with it. A partition that minisat does
# not settle in two minutes (wide address comparators) goes to bitwuzla.
[strategy sat]
use sat
depth 4
timeout 120

[strategy bitwuzla]
use sby
engine smtbmc bitwuzla
depth 4
""")
    return config


def source_key(row, config):
    """The RTL tree, row and configuration a proof was set up from, or None if the RTL has uncommitted changes."""
    def git(*words):
        return subprocess.run(["git", *words], cwd=ROOT, capture_output=True, text=True).stdout.strip()
    tree = git("rev-parse", "HEAD:rtl")
    if not tree or git("status", "--porcelain", "--", "rtl"):
        return None
    return "\n".join([tree, "\t".join(row[field] for field in FIELDS), config.read_text()])


def run_eqy(copy, row, match, timeout, jobs, resume=False):
    config = write_eqy(copy, row, match.group(1), match.group(2).split())
    key = source_key(row, config)
    saved = copy / "source.key"
    if resume:
        if key is None or not saved.exists() or saved.read_text() != key or not (copy / "eqy").is_dir():
            return None
        print(f"{row['id']}: resuming the proof in {copy / 'eqy'}")
    elif key is not None:
        saved.write_text(key)
    else:
        saved.unlink(missing_ok=True)
    start = time.monotonic()

    # eqy runs its partitions under make, so a time-out stops the whole group
    process = subprocess.Popen(["eqy", "-c" if resume else "-f", "-j", str(jobs), "-d", str(copy / "eqy"),
                                str(config)], cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        process.communicate()
        return "timeout", time.monotonic() - start
    (copy / "mutant.log").write_text(output)
    if process.returncode == 0 and "Successfully proved designs equivalent" in output:
        return "equivalent", time.monotonic() - start
    return "not-proved", time.monotonic() - start


def run_row(row, timeout, eqy_only=False, eqy_jobs=1, resume=False):
    match = EQY_TEST.match(row["test"])
    if row["test"].startswith("waived"):
        return "waived", 0.0

    # Equivalence proofs take minutes to an hour each, so they run only with --eqy
    if match and not eqy_only:
        return "eqy-row", 0.0

    copy = ROOT / "build" / "mutants" / row["id"]

    # A proof that was stopped goes on from the partitions it settled, if the
    # RTL and the row are those it was set up from
    if match and resume and (copy / "eqy").is_dir():
        outcome = run_eqy(copy, row, match, timeout, eqy_jobs, resume=True)
        if outcome:
            return outcome
        print(f"{row['id']}: the RTL, the row or its configuration changed, so the proof starts again")

    copy_tree(copy)
    try:
        line = apply_fault(copy, row)
    except TextGone as gone:
        print(gone, file=sys.stderr)
        return "text-gone", 0.0
    if line != int(row["line"]):
        print(f"{row['id']}: old text found at {row['file']}:{line}, recorded {row['line']}")

    if match:
        return run_eqy(copy, row, match, timeout, eqy_jobs)

    # The mutant's model is compiled over a copy of the unmutated one, so only
    # the generated files that change are compiled again. The bench stops at
    # its first failed test case.
    env = dict(os.environ, ZL2_BUILD=str(copy / "build" / "sim"),
               ZL2_PREBUILT=str(ROOT / "build" / "sim"), COCOTB_MAX_FAILURES="1")
    if shutil.which("ccache"):
        env.setdefault("OBJCACHE", "ccache")
        env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
        env.setdefault("CCACHE_NOHASHDIR", "1")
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
    parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2),
                        help="rows run side by side, each compiling with two jobs")
    parser.add_argument("--timeout", type=float, default=1200.0, help="wall-clock seconds per row")
    parser.add_argument("--eqy", action="store_true",
                        help="run only the rows cleared by an equivalence proof (eqy configs in build/mutants/<id>/)")
    parser.add_argument("--eqy-jobs", type=int, default=1,
                        help="partitions each eqy proof runs side by side")
    parser.add_argument("--resume", action="store_true",
                        help="go on with a stopped eqy proof if the RTL (committed) and the row are unchanged")
    args = parser.parse_args()

    rows = read_rows(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    else:
        units = enabled_units(args.enabled)
        rows = [row for row in rows if row["unit"] in units]
    if args.eqy:
        rows = [row for row in rows if EQY_TEST.match(row["test"])]
    if not rows:
        print("no mutant rows selected")
        return 1

    # Slow rows first, so the pool ends together
    rows.sort(key=lambda row: ("bank" not in row["test"] and "top" not in row["test"], row["id"]))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_row(row, args.timeout, args.eqy, args.eqy_jobs, args.resume), rows))
    order = sorted(range(len(rows)), key=lambda i: rows[i]["id"])

    report = ROOT / "build" / "mutants" / "results.tsv"
    report.parent.mkdir(parents=True, exist_ok=True)
    with report.open("w") as out:
        out.write("id\tunit\tresult\tseconds\ttest\n")
        for i in order:
            row, (result, seconds) = rows[i], outcomes[i]
            out.write(f"{row['id']}\t{row['unit']}\t{result}\t{seconds:.0f}\t{row['test']}\n")
            print(f"{row['id']}  {row['unit']:8}  {result:11}  {seconds:6.0f} s  {row['file']}:{row['line']}")
    cleared = sum(1 for result, _ in outcomes if result in ("killed", "equivalent", "eqy-row", "waived"))
    print(f"{cleared} killed, proved equivalent by eqy or waived, {len(rows) - cleared} not, of {len(rows)}")
    return 0 if cleared == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
