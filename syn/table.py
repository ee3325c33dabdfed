#!/usr/bin/env python3
"""Tabulate size and setup slack from the synthesis timing reports of make synth."""
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
ROW = re.compile(r"^\s+(Macro|Tie cell|Buffer|Inverter|Sequential cell|"
                 r"Multi-Input combinational cell|Total)\s+(\d+)\s+([\d.]+)$")
PATH = re.compile(r"^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?[\d.]+)$")


def parse(report):
    usage = {}
    slack = failing = None
    paths = []
    for line in report.read_text(errors="replace").splitlines():
        match = ROW.match(line)
        if match:
            usage[match.group(1)] = (int(match.group(2)), float(match.group(3)))
        elif line.startswith("worst slack max"):
            slack = float(line.split()[-1])
        elif line.startswith("failing endpoints"):
            failing = line.split()[2]
        else:
            match = PATH.match(line)
            if match:
                paths.append((match.group(1), match.group(2), float(match.group(3))))
    missing = [name for name, value in (("cell usage", usage.get("Total")),
                                        ("worst slack", slack), ("failing endpoints", failing),
                                        ("worst paths", paths or None)) if value is None]
    if missing:
        raise ValueError("%s: no %s" % (report, ", ".join(missing)))
    macros, macro_area = usage.get("Macro", (0, 0.0))
    cells, area = usage["Total"]
    return {"cells": cells - macros, "flops": usage.get("Sequential cell", (0, 0))[0],
            "area": area - macro_area, "macros": macros, "macro_area": macro_area,
            "slack": slack, "failing": failing, "paths": paths}


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--work", default="build/syn", help="folder holding one run per unit")
    ap.add_argument("--paths", type=int, default=3, help="worst paths listed per unit")
    opts = ap.parse_args()
    reports = sorted((ROOT / opts.work).glob("*/reports/asap7/*/base/synth_timing.rpt"))
    if not reports:
        print("no synthesis report under %s" % opts.work)
        return 1
    print("| Unit | Cells | Flops | Area (um2) | Macros | Macro area (um2) "
          "| Worst slack (ps) | Failing endpoints |")
    print("|---|---|---|---|---|---|---|---|")
    rows = []
    for report in reports:
        unit = report.parts[-3]
        try:
            row = parse(report)
        except ValueError as error:
            print(error)
            return 1
        rows.append((unit, row))
        print("| %s | %d | %d | %.0f | %d | %.0f | %.0f | %s |" % (
            unit, row["cells"], row["flops"], row["area"], row["macros"], row["macro_area"],
            row["slack"], row["failing"]))
    print()
    for unit, row in rows:
        for start, end, slack in row["paths"][:opts.paths]:
            print("%-10s %8.0f  %s -> %s" % (unit, slack, start, end))
    return 0


if __name__ == "__main__":
    sys.exit(main())
