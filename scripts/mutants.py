#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table once, and run the table's mutants against their tests.

draw: picks lines with shuf across the units (half control, half data) and the first
      operator from a fixed list that applies; only adds rows, never rewrites old ones.
run:  applies each row to a copy of the tree and runs its test there. A row that names an
      assertion in its last column is killed only when that assertion fails in the test.
"""
import argparse
import concurrent.futures as cf
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/table.tsv"
HEADER = ("# Deliberate test bugs: each row is one fault applied to a copy of the tree,\n"
          "# never to the product, to check that the named test catches it.\n"
          "id\tunit\tfile\tline\tkind\told\tnew\ttest\tstatus\tfires\n")

# Fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"), (r"(?<![<])<(?![<=])", "<="), (r"(?<![>-])>(?![>=])", ">="),
    (r"\+ *1'b1", "- 1'b1"), (r"- *1'b1", "+ 1'b1"), (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
    (r"!(?!=)", ""), (r"~", ""), (r"\|(?![|=])", "&"), (r"&(?![&=])", "|"),
]
CONTROL = re.compile(r"\b(if|case)\b|valid|ready|state|busy|full|gnt|req\b|_q\s*<=|cnt|count")
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|localparam|parameter|module|endmodule|"
                  r"end|begin|else\s*$|default|integer|genvar|function|endfunction|\)|\.)")


def rtl_units():
    return sorted(p.name for p in (ROOT / "rtl").iterdir()
                  if p.is_dir() and p.name not in ("include", "common", "chk"))


def mutate(text):
    for pattern, repl in OPERATORS:
        match = re.search(pattern, text)
        if match:
            new = text[:match.start()] + repl + text[match.end():]
            return new
    return None


def candidates():
    rows = []
    for unit in rtl_units():
        for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
            for number, line in enumerate(path.read_text().splitlines(), 1):
                body = line.split("//")[0].rstrip()
                if not body.strip() or SKIP.match(body):
                    continue
                if body.lstrip().startswith("assign") or "=" in body or "if" in body:
                    new = mutate(body)
                    if new and new != body:
                        kind = "control" if CONTROL.search(body) else "data"
                        rows.append((unit, str(path.relative_to(ROOT)), number, kind,
                                     body.strip(), new.strip()))
    return rows


def read_table(table=TABLE):
    rows = []
    if table.exists():
        for line in table.read_text().splitlines():
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append(line.split("\t"))
    return rows


def shuf(lines, seed):
    proc = subprocess.run(["shuf", "--random-source=/dev/zero"] if seed is None else
                          ["bash", "-c", "shuf --random-source=<(yes %s)" % seed],
                          input="\n".join(lines), capture_output=True, text=True, check=True)
    return proc.stdout.splitlines()


def draw(count, seed, test_for):
    existing = read_table()
    taken = {(r[2], r[3]) for r in existing}
    pool = [c for c in candidates() if (c[1], str(c[2])) not in taken]
    picked = []
    for kind in ("control", "data"):
        keyed = ["%s:%d" % (c[1], c[2]) for c in pool if c[3] == kind]
        order = shuf(keyed, seed)[:count // 2]
        picked += [c for key in order for c in pool if "%s:%d" % (c[1], c[2]) == key]
    next_id = 1 + max([int(r[0][1:]) for r in existing] or [0])
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "a" if existing else "w") as out:
        if not existing:
            out.write(HEADER)
        for unit, path, number, kind, old, new in picked:
            out.write("M%02d\t%s\t%s\t%d\t%s\t%s\t%s\t%s\t\n" %
                      (next_id, unit, path, number, kind, old, new, test_for.get(unit, "top")))
            next_id += 1
    print("added %d rows to %s" % (len(picked), TABLE.relative_to(ROOT)))


def run_log(tree, test):
    if test.startswith("unit_"):
        return tree / "build/test" / test / "run.log"
    return tree / "build/test" / ("run_" + test + ".log")


def assertion_failed(log, name):
    text = log.read_text(errors="replace") if log.exists() else ""
    return re.search(r"Assertion failed in \S*\." + re.escape(name) + r"\b", text) is not None


def run_test(tree, test, log):
    cmd = [sys.executable, "scripts/run_tests.py", "--build", "build", "--jobs", "1",
           "--only", test]
    with open(log, "w") as out:
        try:
            rc = subprocess.run(cmd, cwd=tree, stdout=out, stderr=subprocess.STDOUT,
                                timeout=1800).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    text = pathlib.Path(log).read_text(errors="replace")
    if "build failed" in text:
        return "build"
    if "timed out" in text:
        return "timeout"
    return "pass" if rc == 0 else "fail"


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / part, dest / part)


def one(row, build):
    ident, unit, path, number, kind, old, new, test = row[:8]
    fires = row[9].strip() if len(row) > 9 else ""
    start = time.time()
    tree = build / ident
    copy_tree(tree)
    target = tree / path
    lines = target.read_text().splitlines(keepends=True)
    # Edits elsewhere move lines, so the row is found by its text nearest the drawn number
    hits = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == old]
    if not hits:
        return ident, "line gone"
    index = min(hits, key=lambda i: abs(i + 1 - int(number)))
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    verdict = run_test(tree, test, build / (ident + ".log"))
    seconds[ident] = time.time() - start
    # A kill by some other check leaves the named assertion unshown, so it is no kill
    if verdict == "fail" and fires and not assertion_failed(run_log(tree, test), fires):
        return ident, "killed, but not by " + fires
    return ident, {"fail": "killed", "pass": "SURVIVED", "build": "does not build",
                   "timeout": "timeout (not a kill)"}[verdict]


def run_seconds(test):
    log = ROOT / "build/test" / test / "run.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    match = re.search(r"cpu ([0-9.]+) s", text)
    return float(match.group(1)) if match else 0.0


seconds = {}


def run(build, jobs, only, table):
    rows = read_table(table)
    if only:
        missing = only - {r[0] for r in rows}
        if missing:
            print("no such mutant: " + " ".join(sorted(missing)))
            return 1
        rows = [r for r in rows if r[0] in only]
    if not rows:
        print("mutant table is empty")
        return 1
    build.mkdir(parents=True, exist_ok=True)
    # Every mutant build shares the object cache of the test run, so only the files
    # that the mutated line reaches are compiled again
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))

    # A row joins only when its test passes on the unchanged design
    tests = sorted({r[7] for r in rows})
    # Reuse the verdicts of a test run in this tree, and run only the tests it lacks
    results = ROOT / "build/test/results.txt"
    passed = set()
    verdicts = set()
    if results.exists():
        for line in results.read_text().splitlines():
            fields = line.split()
            if len(fields) == 2 and fields[1] in ("pass", "fail"):
                verdicts.add(fields[0])
                if fields[1] == "pass":
                    passed.add(fields[0])
    unknown = [t for t in tests if t not in verdicts]
    if unknown:
        log = build / "clean.log"
        with open(log, "w") as out:
            subprocess.run([sys.executable, "scripts/run_tests.py", "--build", "build",
                            "--jobs", str(jobs), "--only", ",".join(unknown)], cwd=ROOT,
                           stdout=out, stderr=subprocess.STDOUT, timeout=3600)
        passed |= {line.split()[1] for line in log.read_text().splitlines()
                   if line.startswith("PASS ")}
    clean = {t: t in passed for t in tests}
    active = [r for r in rows if clean[r[7]]]
    for r in rows:
        if not clean[r[7]]:
            print("%s  not run: %s does not pass on the unchanged design" % (r[0], r[7]))
    # Longest clean runs first, so that the last mutants to finish are short ones
    order = sorted(active, key=lambda r: -run_seconds(r[7]))
    with cf.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = dict(pool.map(lambda r: one(r, build), order))
    survivors = 0
    undecided = 0
    for r in active:
        status = r[8] if len(r) > 8 else ""
        verdict = results[r[0]]
        # A waived row or one listed as a known survivor does not fail the run. A mutant
        # that does not build, times out or whose line is gone is no kill, so it fails it
        listed = status.startswith("waived") or status.startswith("known")
        if verdict == "SURVIVED" and not listed:
            survivors += 1
        elif verdict not in ("killed", "SURVIVED") and not listed:
            undecided += 1
        print("%s  %-8s %-28s %s%s, %.0f s" % (r[0], r[1], r[7], verdict,
                                              ("  (" + status + ")") if status else "",
                                              seconds.get(r[0], 0.0)))
    killed = sum(1 for v in results.values() if v == "killed")
    print("mutants: %d run, %d killed, %d unlisted survivors, %d undecided, %d not run" %
          (len(active), killed, survivors, undecided, len(rows) - len(active)))
    return 1 if survivors or undecided or len(active) < len(rows) else 0


def main():
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="cmd", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="vergennes")
    d.add_argument("--test", action="append", default=[], help="unit=test")
    r = sub.add_parser("run")
    r.add_argument("--build", default="build/mutants")
    r.add_argument("--jobs", type=int, default=2)
    r.add_argument("--only", default="", help="comma-separated mutant ids, e.g. M01,M02")
    r.add_argument("--table", default=str(TABLE.relative_to(ROOT)),
                   help="dv/mutants/checkers.tsv for the faults aimed at named assertions")
    opts = ap.parse_args()
    if opts.cmd == "draw":
        draw(opts.count, opts.seed, dict(t.split("=", 1) for t in opts.test))
        return 0
    return run((ROOT / opts.build).resolve(), opts.jobs, set(filter(None, opts.only.split(","))),
               ROOT / opts.table)


if __name__ == "__main__":
    sys.exit(main())
