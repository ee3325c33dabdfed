#!/usr/bin/env python3
"""Merge the coverage files of a test run and check RTL line, branch and cover point figures."""
import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0
EXCLUDE = ROOT / "dv/cov/exclude.tsv"
PLAN = ROOT / "doc/verification.rst"


class CoverageError(Exception):
    pass


def expected_files(cov_dir):
    names = []
    for line in (ROOT / "dv/tests/list.txt").read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            names.append(fields[0])
    names += ["unit_" + p.parent.name for p in sorted(ROOT.glob("dv/unit/*/files.f"))]
    return [cov_dir / (name + ".dat") for name in names]


def known_runs():
    path = ROOT / "dv/tests/known_issues.txt"
    return {line.split()[0] for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")}


def parse(path):
    """Yield one dict of keys per point, with its count under 'count'."""
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1:
                if line != "# SystemC::Coverage-3":
                    raise CoverageError("%s:1: unknown header %r" % (path, line))
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise CoverageError("%s:%d: cannot parse %r" % (path, number, line[:80]))
            keys = {}
            for field in match.group(1).split("\x01")[1:]:
                key, sep, value = field.partition("\x02")
                if not sep:
                    raise CoverageError("%s:%d: field without a value" % (path, number))
                keys[key] = value
            for key in ("f", "l", "t"):
                if key not in keys:
                    raise CoverageError("%s:%d: point without '%s'" % (path, number, key))
            keys["count"] = int(match.group(2))
            yield keys


def expand(lines):
    result = set()
    for part in filter(None, lines.split(",")):
        low, _, high = part.partition("-")
        result.update(range(int(low), int(high or low) + 1))
    return result


def rtl_file(path):
    """Path relative to the root for an RTL file outside the checkers, else None."""
    path = path.replace("\\", "/")
    index = path.rfind("rtl/")
    if index < 0 or (index > 0 and path[index - 1] != "/"):
        return None
    rel = path[index:]
    if rel.startswith("rtl/chk/") or not rel.endswith(".v"):
        return None
    return rel


def unit_of(rel):
    parts = rel.split("/")
    return parts[1] if len(parts) > 2 else "home"


def read_exclusions():
    """Rows of file, first line, last line, kind, text of the first line and reason."""
    rows = []
    if not EXCLUDE.exists():
        return rows
    for number, line in enumerate(EXCLUDE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 5 or not fields[4].strip():
            raise CoverageError("%s:%d: expected file, lines, kind, text and a reason" %
                                (EXCLUDE.relative_to(ROOT), number))
        path, span, kind, text, reason = fields
        if kind not in ("line", "branch", "all"):
            raise CoverageError("%s:%d: kind must be line, branch or all" %
                                (EXCLUDE.relative_to(ROOT), number))
        low, _, high = span.partition("-")
        rows.append([path, int(low), int(high or low), kind, text.strip(), reason, number])
    return rows


def place_exclusions(rows):
    """Find each row by its text nearest the given line, since other edits move lines."""
    placed = []
    for path, low, high, kind, text, _, number in rows:
        source = ROOT / path
        if not source.exists():
            raise CoverageError("exclusion row %d names a missing file %s" % (number, path))
        lines = source.read_text().splitlines()
        hits = [i + 1 for i, body in enumerate(lines) if body.strip() == text]
        if not hits:
            raise CoverageError("exclusion row %d: %s no longer holds %r" % (number, path, text))
        first = min(hits, key=lambda n: abs(n - low))
        placed.append((path, first, first + high - low, kind))
    return placed


def excluded(placed, path, line, kind):
    for ex_path, low, high, ex_kind in placed:
        if ex_path == path and low <= line <= high and ex_kind in (kind, "all"):
            return True
    return False


def plan_points():
    text = PLAN.read_text()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", text, re.M | re.S)
    if not match:
        raise CoverageError("doc/verification.rst has no Cover points section")
    return sorted(set(re.findall(r"``(cp_\w+)``", match.group(1))))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build")
    ap.add_argument("--annotate", action="store_true",
                    help="also write annotated sources to <build>/cov/annotated")
    opts = ap.parse_args()
    cov_dir = (ROOT / opts.build / "test/cov").resolve()
    out_dir = (ROOT / opts.build / "cov").resolve()
    out_dir.mkdir(parents=True, exist_ok=True)

    try:
        files = expected_files(cov_dir)
        # A known failing run that stops on an assertion writes no data; it is named here
        # and left out, and any other missing file fails the step
        known = known_runs()
        stopped = [f for f in files if not f.exists() and f.stem in known]
        if stopped:
            print("coverage: no data from known failing runs: " +
                  " ".join(f.stem for f in stopped))
        files = [f for f in files if f not in stopped]
        missing = [f.name for f in files if not f.exists()]
        if missing:
            raise CoverageError("missing coverage data (run make test first): " +
                                " ".join(missing))
        merged = out_dir / "merged.dat"
        proc = subprocess.run(["verilator_coverage", "--write", str(merged)] +
                              [str(f) for f in files], capture_output=True, text=True)
        if proc.returncode != 0 or not merged.exists():
            raise CoverageError("verilator_coverage --write failed: " + proc.stderr.strip())
        if opts.annotate:
            subprocess.run(["verilator_coverage", "--annotate", str(out_dir / "annotated"),
                            "--annotate-min", "1", str(merged)], check=True,
                           capture_output=True)

        placed = place_exclusions(read_exclusions())
        lines = {}
        branches = {}
        user = {}
        for point in parse(merged):
            kind = point["t"]
            if kind in ("user", "covergroup"):
                name = point.get("o") if kind == "user" else point.get("h")
                if name:
                    user[name] = user.get(name, 0) + point["count"]
                continue
            rel = rtl_file(point["f"])
            if rel is None or kind not in ("line", "branch"):
                continue
            hit = point["count"] > 0
            if kind == "branch":
                key = (rel, point["l"], point.get("n"), point.get("o"))
                if not excluded(placed, rel, int(point["l"]), "branch"):
                    branches[key] = branches.get(key, False) or hit
            for number in expand(point.get("S", "")):
                if not excluded(placed, rel, number, "line"):
                    lines[(rel, number)] = lines.get((rel, number), False) or hit
    except (CoverageError, OSError, UnicodeDecodeError, ValueError) as err:
        print("coverage: %s" % err)
        return 1

    units = sorted({unit_of(rel) for rel, _ in lines} | {unit_of(k[0]) for k in branches})
    rows = []
    for unit in units + ["total"]:
        chosen = [hit for (rel, _), hit in lines.items() if unit in ("total", unit_of(rel))]
        taken = [hit for k, hit in branches.items() if unit in ("total", unit_of(k[0]))]
        rows.append((unit, sum(chosen), len(chosen), sum(taken), len(taken)))

    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = ["%-8s %15s %8s %15s %8s" % ("unit", "lines", "%", "branches", "%")]
    for unit, lh, lt, bh, bt in rows:
        report.append("%-8s %15s %7.1f%% %15s %7.1f%%" %
                      (unit, "%d/%d" % (lh, lt), pct(lh, lt), "%d/%d" % (bh, bt), pct(bh, bt)))

    points = plan_points()
    unhit = [p for p in points if user.get(p, 0) == 0]
    report.append("cover points of the test plan: %d of %d hit" %
                  (len(points) - len(unhit), len(points)))
    for name in unhit:
        report.append("  not hit: %s%s" % (name, "" if name in user else " (not in the data)"))
    report.append("exclusions applied: %d" % len(placed))

    _, lh, lt, bh, bt = rows[-1]
    failed = []
    if pct(lh, lt) < TARGET:
        failed.append("line coverage %.1f%% under %.0f%%" % (pct(lh, lt), TARGET))
    if pct(bh, bt) < TARGET:
        failed.append("branch coverage %.1f%% under %.0f%%" % (pct(bh, bt), TARGET))
    if unhit:
        failed.append("%d cover points not hit" % len(unhit))
    report.append("coverage: " + ("; ".join(failed) if failed else "passed"))
    text = "\n".join(report)
    print(text)
    (out_dir / "report.txt").write_text(text + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
