#!/usr/bin/env python3
"""Tabulate the synthesis reports of make synth and the signoff logs of make pnr."""
import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
ROW = re.compile(r"^\s+(Macro|Tie cell|Buffer|Inverter|Sequential cell|"
                 r"Multi-Input combinational cell|Total)\s+(\d+)\s+([\d.]+)$")
PATH = re.compile(r"^(\S+) \([^)]*\)\s+(\S+) \([^)]*\)\s+(-?[\d.]+)$")
SECTION = re.compile(r"^=== (.+) ===$")
CELL = re.compile(r"^\s+(\d+)\s+([\d.E+]+)\s+(\S+_ASAP7_\S+|fake\S+)$")
FLOP = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF)")
CORNER = re.compile(r"^worst (setup|hold) slack at (WC|BC): (-?[\d.]+) ps$")
SIZE = re.compile(r"^cells (\d+) macros (\d+) core area ([\d.]+) um2$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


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


def units(stat):
    """Sum the cells of a hierarchical run by the instance under the top that holds them."""
    totals = {}
    unit = None
    for line in stat.read_text(errors="replace").splitlines():
        match = SECTION.match(line)
        if match:
            name = match.group(1)
            path = name.split("$", 1)[1].split(".") if "$" in name else [name]
            unit = path[1] if len(path) > 1 else path[0]
            if " " in name:
                unit = None
            continue
        match = CELL.match(line)
        if unit is None or not match:
            continue
        count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
        row = totals.setdefault(unit, {"cells": 0, "flops": 0, "area": 0.0, "macros": 0,
                                       "macro_area": 0.0})
        if cell.startswith("fake"):
            row["macros"] += count
            row["macro_area"] += area
        else:
            row["cells"] += count
            row["area"] += area
            if FLOP.match(cell):
                row["flops"] += count
    return totals


def layout(log):
    """Figures of one make pnr run from its signoff log and the elapsed times of its steps."""
    row = {"slack": {}}
    for line in log.read_text(errors="replace").splitlines():
        match = CORNER.match(line)
        if match:
            row["slack"][match.group(2) + " " + match.group(1)] = float(match.group(3))
        match = SIZE.match(line)
        if match:
            row["cells"], row["macros"] = int(match.group(1)), int(match.group(2))
            row["core"] = float(match.group(3))
        if line.startswith("router DRC violations:"):
            row["drc"] = int(line.split()[-1])
        if line.startswith("PNR PASSED") or line.startswith("PNR FAILED"):
            row["result"] = line.strip()
    if len(row["slack"]) != 4 or "cells" not in row or "drc" not in row or "result" not in row:
        raise ValueError("%s: incomplete signoff log" % log)
    seconds = 0.0
    memory = 0
    for step in log.parent.glob("[1-6]_*.log"):
        for line in step.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours = int(match.group(1) or 0)
                seconds += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
                memory = max(memory, int(match.group(4)))
    row["minutes"] = seconds / 60
    row["memory"] = memory / 1048576
    return row


def layouts(work):
    logs = sorted(work.glob("*/logs/asap7/*/base/6_signoff.log"))
    if not logs:
        print("no signoff log under %s" % work)
        return 1
    print("| Unit | Cells | Macros | Core area (um2) | WC setup | WC hold | BC setup | BC hold "
          "| Router DRC | Steps (min) | Peak memory (GB) | Result |")
    print("|---|---|---|---|---|---|---|---|---|---|---|---|")
    for log in logs:
        try:
            row = layout(log)
        except ValueError as error:
            print(error)
            return 1
        slack = row["slack"]
        print("| %s | %d | %d | %.0f | %+.0f | %+.1f | %+.0f | %+.1f | %d | %.0f | %.1f | %s |" % (
            log.parts[-3], row["cells"], row["macros"], row["core"], slack["WC setup"],
            slack["WC hold"], slack["BC setup"], slack["BC hold"], row["drc"], row["minutes"],
            row["memory"], row["result"]))
    return 0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--work", default="build/syn", help="folder holding one run per unit")
    ap.add_argument("--paths", type=int, default=3, help="worst paths listed per unit")
    ap.add_argument("--units", action="store_true",
                    help="also split each run by the instances under its top (synth_stat.txt)")
    ap.add_argument("--layout", action="store_true",
                    help="tabulate the signoff logs of make pnr instead")
    opts = ap.parse_args()
    if opts.layout:
        return layouts(ROOT / opts.work)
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
    if opts.units:
        for report in reports:
            stat = report.with_name("synth_stat.txt")
            if not stat.exists():
                print("\nno %s" % stat)
                return 1
            print("\n%s by instance\n" % report.parts[-3])
            print("| Instance | Cells | Flops | Area (um2) | Macros | Macro area (um2) |")
            print("|---|---|---|---|---|---|")
            for unit, row in sorted(units(stat).items(), key=lambda item: -item[1]["cells"]):
                print("| %s | %d | %d | %.0f | %d | %.0f |" % (
                    unit, row["cells"], row["flops"], row["area"], row["macros"],
                    row["macro_area"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
