#!/usr/bin/env python3
"""Lines of logic of each RTL module, largest first, against the house limit of about 600."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
PORT_DECLARATION = re.compile(r"(input|output|inout)\b")
CONNECTION = re.compile(r"\.\w+\s*\(")
DECLARATION = re.compile(r"(reg|wire|integer|genvar)\b")


def count(path):
    """Logic lines and those of them that are bare reg or wire declarations.

    Blank and comment lines, the module's port list, its port declarations and
    the by-name connections of its instances are left out.
    """
    logic = declarations = 0
    in_header = False
    in_body = False
    for line in path.read_text().splitlines():
        text = line.strip()
        if not in_body:
            if text.startswith("module"):
                in_header = True
            if in_header and text == ");":
                in_body = True
            continue
        if not text or text.startswith(("//", "/*", "endmodule")):
            continue
        if PORT_DECLARATION.match(text) or CONNECTION.match(text):
            continue
        logic += 1
        if DECLARATION.match(text) and "=" not in text:
            declarations += 1
    return logic, declarations


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="*", type=Path,
                        help="Verilog files (default: every rtl/*/*.v)")
    parser.add_argument("--limit", type=int, default=600)
    args = parser.parse_args()
    files = args.files or sorted(ROOT.glob("rtl/*/*.v"))
    rows = sorted(((*count(path), path) for path in files), key=lambda row: -row[0])
    print(f"{'lines':>6} {'no decl':>8}  module")
    for logic, declarations, path in rows:
        mark = "  over" if logic > args.limit else ""
        print(f"{logic:6d} {logic - declarations:8d}  {path.stem}{mark}")
    return 1 if any(row[0] > args.limit for row in rows) else 0


if __name__ == "__main__":
    sys.exit(main())
