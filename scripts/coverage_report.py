#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the top-level cover points, from the last make test."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s+(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)")


class ReportError(Exception):
    pass


def read_points(path):
    """Points of one .dat file as {fields: count}; anything unparsed is an error."""
    try:
        text = path.read_text(errors="strict")
    except (OSError, UnicodeDecodeError) as error:
        raise ReportError(f"{path}: cannot be read ({error})")
    lines = text.splitlines()
    if not lines or lines[0] != HEADER:
        raise ReportError(f"{path}: not a Verilator coverage file")
    points = {}
    for number, line in enumerate(lines[1:], start=2):
        if not line:
            continue
        match = POINT.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        if not {"f", "l", "t", "page", "o"} <= fields.keys():
            raise ReportError(f"{path}:{number}: point without file, line, type or page")
        key = tuple(sorted(fields.items()))
        points[key] = points.get(key, 0) + int(match.group(2))
    if not points:
        raise ReportError(f"{path}: holds no coverage point")
    return points


def normalize(fields):
    """One key per source point, named after the rtl/ folder of its file. The instance path and
    the module go, so a point counts once over every instance, parameter set and includer."""
    fields = dict(fields)
    kind = fields["page"].partition("/")[0]
    unit = Path(fields["f"]).parent.name
    fields["page"] = f"{kind}/{unit}"
    fields["h"] = unit
    return fields


def module_of(fields):
    return fields["page"].partition("/")[2].split("__")[0]


def read_exclusions(path):
    lines, bins = [], []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        where = f"{path.name}:{number}"
        if parts[0] == "line" and len(parts) == 5 and all(parts[1:]):
            lines.append({"where": where, "file": parts[1], "text": parts[2],
                          "points": set(parts[3].split(",")), "reason": parts[4], "used": 0})
        elif parts[0] == "function" and len(parts) == 4 and all(parts[1:]):
            lines.append({"where": where, "file": parts[1], "function": parts[2],
                          "points": {"*"}, "reason": parts[3], "used": 0})
        elif parts[0] == "bin" and len(parts) == 4 and all(parts[1:]):
            bins.append({"where": where, "item": parts[1], "bin": parts[2], "reason": parts[3], "used": 0})
        else:
            raise ReportError(f"{where}: expected 'line | file | text | points | reason', "
                              f"'function | file | name | reason' or 'bin | cover point | bin | reason'")
    return lines, bins


def locate(exclusion):
    """Line numbers of the exclusion: the one line holding its text, which must occur exactly
    once in the file, or every line of the named function."""
    path = ROOT / exclusion["file"]
    if not path.is_file():
        raise ReportError(f"{exclusion['where']}: {exclusion['file']} does not exist")
    text = path.read_text().splitlines()
    if "function" in exclusion:
        pattern = re.compile(rf"\bfunction\b.*\b{re.escape(exclusion['function'])}\s*[;(]")
        found = [number for number, line in enumerate(text, start=1) if pattern.search(line)]
    else:
        found = [number for number, line in enumerate(text, start=1) if exclusion["text"] in line]
    if len(found) != 1:
        raise ReportError(f"{exclusion['where']}: found {len(found)} times in {exclusion['file']}")
    first = last = found[0]
    if "function" in exclusion:
        while last <= len(text) and "endfunction" not in text[last - 1]:
            last += 1
    return [(str(path), str(number)) for number in range(first, last + 1)]


def verilator_report(path):
    """Line and branch counts from verilator_coverage, in total and per design unit."""
    result = subprocess.run(["verilator_coverage", "--report", "summary,hier", str(path)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage --report failed: {result.stderr.strip()}")
    total, units, section, unit = {}, {}, None, None
    for line in result.stdout.splitlines():
        if not line.startswith(" "):
            section = line.rstrip(":")
            continue
        match = SUMMARY.match(line)
        if match:
            kind, hit, size = match.group(1), int(match.group(2)), int(match.group(3))
            if section == "Coverage Summary":
                total[kind] = (hit, size)
            elif section == "Design Unit Coverage Summary":
                units.setdefault(unit, {})[kind] = (hit, size)
        elif section == "Design Unit Coverage Summary":
            unit = line.strip()
    if set(total) != {"line", "branch"} or not units:
        raise ReportError("verilator_coverage --report gave no line and branch summary")
    return total, units


def percent(hit, size):
    return 100.0 * hit / size if size else 100.0


def rtl_coverage(args, exclusions, report):
    manifest = args.runs / "manifest.txt"
    if not manifest.is_file():
        raise ReportError(f"{manifest} is missing: run make test first")
    names = [line.strip() for line in manifest.read_text().splitlines() if line.strip()]
    if not names:
        raise ReportError(f"{manifest} names no run")
    missing = [name for name in names if not (args.runs / name).is_file()]
    if missing:
        raise ReportError(f"{len(missing)} of {len(names)} runs wrote no coverage file: " + ", ".join(missing))

    # Merge every run, keeping the points of rtl/ once per source point. The
    # functions of rtl/include count only where an RTL module calls them,
    # never in a checker.
    rtl = str(ROOT / "rtl") + "/"
    modules = {path.stem for path in (ROOT / "rtl").glob("*/*.v")}
    merged = {}
    for name in names:
        for fields, count in read_points(args.runs / name).items():
            fields = dict(fields)
            if not fields["f"].startswith(rtl) or module_of(fields) not in modules:
                continue
            fields = normalize(fields)
            key = tuple(sorted(fields.items()))
            merged[key] = merged.get(key, 0) + count
    if not merged:
        raise ReportError("no coverage point lies under rtl/")

    # Exclusions
    places = {}
    for exclusion in exclusions:
        for place in locate(exclusion):
            places.setdefault(place, []).append(exclusion)
    kept, excluded = {}, []
    for key, count in merged.items():
        fields = dict(key)
        matches = [exclusion for exclusion in places.get((fields["f"], fields["l"]), [])
                   if "*" in exclusion["points"] or fields["o"] in exclusion["points"]]
        if not matches:
            kept[key] = count
            continue
        for exclusion in matches:
            exclusion["used"] += 1
            if count:
                raise ReportError(f"{exclusion['where']}: excluded point {fields['o']} at "
                                  f"{exclusion['file']}:{fields['l']} was hit {count} times")
        excluded.append(fields)
    unused = [exclusion["where"] for exclusion in exclusions if not exclusion["used"]]
    if unused:
        raise ReportError("exclusions that match no coverage point: " + ", ".join(unused))

    args.out.mkdir(parents=True, exist_ok=True)
    kept_path = args.out / "rtl.dat"
    with open(kept_path, "w") as out:
        out.write(HEADER + "\n")
        for key, count in sorted(kept.items()):
            text = "".join(f"\x01{name}\x02{value}" for name, value in key)
            out.write(f"C '{text}' {count}\n")

    # Figures from verilator_coverage, in total and per rtl/ folder
    total, units = verilator_report(kept_path)

    # A cross-check of the tool's totals against the points we wrote
    for kind in ("line", "branch"):
        points = [count for key, count in kept.items() if dict(key)["t"] == kind]
        if total[kind] != (sum(1 for count in points if count), len(points)):
            raise ReportError(f"verilator_coverage counts {total[kind]} {kind} points, the merged file "
                              f"holds {sum(1 for count in points if count)} of {len(points)}")

    rows = [(unit, figures.get("line", (0, 0)), figures.get("branch", (0, 0)))
            for unit, figures in sorted(units.items())]
    rows.append(("total", list(total["line"]), list(total["branch"])))
    report.append(f"RTL coverage of {len(names)} runs, {len(excluded)} points excluded")
    report.append(f"{'unit':10} {'line':>22} {'branch':>22}")
    for unit, line, branch in rows:
        report.append(f"{unit:10} {line[0]:7}/{line[1]:6} {percent(*line):6.1f}%"
                      f" {branch[0]:7}/{branch[1]:6} {percent(*branch):6.1f}%")

    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotate"), str(kept_path)],
                   check=True, capture_output=True)
    failures = [f"total {kind} coverage {percent(*total[kind]):.1f} percent, below {args.target:g}"
                for kind in ("line", "branch") if percent(*total[kind]) < args.target]
    return failures


def cover_points(args, exclusions, report):
    """Every bin of every top-level cover point hit, or excluded with a reason."""
    from cocotb_coverage.coverage import merge_coverage

    files = sorted(args.runs.glob("*.yml"))
    if not files:
        raise ReportError(f"no cover point file in {args.runs}: the top-level tests wrote none")
    merged_path = args.out / "cover_points.yml"
    merge_coverage(lambda *_: None, str(merged_path), *[str(path) for path in files])

    import yaml

    items = yaml.safe_load(merged_path.read_text())
    known = {(exclusion["item"], exclusion["bin"]): exclusion for exclusion in exclusions}
    failures, hit, size = [], 0, 0
    for item, attributes in sorted(items.items()):
        bins = attributes.get("bins:_hits")
        if bins is None:
            continue
        for name, count in bins.items():
            size += 1
            exclusion = known.get((item, str(name)))
            if exclusion:
                exclusion["used"] += 1
                if count:
                    failures.append(f"{exclusion['where']}: excluded bin {item} {name} was hit {count} times")
            elif count:
                hit += 1
            else:
                failures.append(f"cover point {item} bin {name} never hit")
    unused = [exclusion["where"] for exclusion in exclusions if not exclusion["used"]]
    if unused:
        failures.append("cover point exclusions that match no bin: " + ", ".join(unused))
    report.append(f"cover points of {len(files)} runs: {hit} of {size} bins hit, "
                  f"{sum(e['used'] for e in exclusions)} excluded")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", type=Path, default=ROOT / "build" / "sim" / "coverage",
                        help="coverage files and manifest written by make test")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage_exclusions.txt")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    args = parser.parse_args()

    report = []
    try:
        lines, bins = read_exclusions(args.exclusions)
        failures = rtl_coverage(args, lines, report)
        failures += cover_points(args, bins, report)
    except ReportError as error:
        print("\n".join(report))
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    text = "\n".join(report + failures) + "\n"
    (args.out / "summary.txt").write_text(text)
    print(text, end="")
    if failures:
        print(f"coverage: {len(failures)} failures", file=sys.stderr)
        return 1
    print("coverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
