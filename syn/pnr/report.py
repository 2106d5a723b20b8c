#!/usr/bin/env python3
"""Table of the make pnr figures of one or more units (build/pnr/<unit>)."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
METRICS = {
    "cells": ("6_report.json", "finish__design__instance__count__stdcell"),
    "macros": ("6_report.json", "finish__design__instance__count__macros"),
    "area": ("6_report.json", "finish__design__instance__area"),
    "drc": ("5_2_route.json", "detailedroute__route__drc_errors"),
}


class ReportError(Exception):
    pass


def flow_dir(unit_dir, kind):
    return unit_dir / kind / "asap7" / unit_dir.name / "base"


def read_metric(unit_dir, name):
    file_name, key = METRICS[name]
    path = flow_dir(unit_dir, "logs") / file_name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    metrics = json.loads(path.read_text())
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def read_corners(unit_dir):
    """Slack per check and corner, the worst over clock groups, and the nets."""
    path = flow_dir(unit_dir, "reports") / "zl2_corners.rpt"
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slack = {}
    nets = None
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        heading = re.fullmatch(r"== (setup|hold) (\w+)", text)
        if heading:
            section = (heading.group(1), heading.group(2))
            slack[section] = []
            continue
        if text == "== nets":
            section = "nets"
            continue
        if not text or re.fullmatch(r"Group +Slack|-+", text):
            continue
        # Group names can hold spaces (path delay, for set_max_delay)
        group = re.fullmatch(r"(\S+(?: \S+)*) +(-?[0-9.]+)", text)
        if isinstance(section, tuple) and group:
            slack[section].append(float(group.group(2)))
            continue
        count = re.fullmatch(r"signal nets (\d+) routed (\d+)", text)
        if section == "nets" and count:
            nets = (int(count.group(1)), int(count.group(2)))
            continue
        raise ReportError(f"{path}:{number}: unparsed line: {text}")
    for check in CHECKS:
        for corner in CORNERS:
            if not slack.get((check, corner)):
                raise ReportError(f"{path}: no {check} slack at {corner}")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    worst = {key: min(values) for key, values in slack.items()}
    return worst, nets


def unit_row(unit_dir):
    worst, (nets, routed) = read_corners(unit_dir)
    row = {
        "unit": unit_dir.name,
        "cells": int(read_metric(unit_dir, "cells")),
        "macros": int(read_metric(unit_dir, "macros")),
        "area": float(read_metric(unit_dir, "area")),
        "nets": nets,
        "routed": routed,
        "drc": int(read_metric(unit_dir, "drc")),
    }
    for check in CHECKS:
        for corner in CORNERS:
            row[f"{check} {corner}"] = worst[(check, corner)]
    row["pass"] = (routed == nets and row["drc"] == 0 and
                   all(worst[key] >= 0 for key in worst))
    return row


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: report.py build/pnr/<unit> ...")
    columns = ["unit", "cells", "macros", "area", "nets", "routed", "drc",
               "setup WC", "hold WC", "setup BC", "hold BC", "pass"]
    print("  ".join(f"{name:>10}" for name in columns))
    failed = False
    for argument in sys.argv[1:]:
        unit_dir = Path(argument).resolve()
        try:
            row = unit_row(unit_dir)
        except (ReportError, ValueError) as error:
            print(f"{unit_dir.name:>10}  error: {error}")
            failed = True
            continue
        cells = []
        for name in columns:
            value = row[name]
            if isinstance(value, float):
                value = f"{value:.1f}"
            elif isinstance(value, bool):
                value = "yes" if value else "no"
            cells.append(f"{value:>10}")
        print("  ".join(cells))
        failed |= not row["pass"]
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
