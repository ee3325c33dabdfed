#!/usr/bin/env python3
"""Draw one-line RTL mutants into the table once, and run the table's mutants against their tests.

draw: picks lines with shuf across the units (half control, half data) and the first
      operator from a fixed list that applies; only adds rows, never rewrites old ones.
run:  applies each row to a copy of the tree and runs its test there. A row that names an
      assertion in its last column is killed only when that assertion fails in the test.
      A run that prints neither a pass nor a failure fails the step with its reason.
"""
import argparse
import concurrent.futures as cf
import importlib.util
import os
import pathlib
import re
import shutil
import signal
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


def load_runner(tree):
    """The copy's own run_tests.py, so that its builds use the flags of `make test` and
    take their objects from the cache that the test run filled."""
    spec = importlib.util.spec_from_file_location("run_tests_" + tree.name,
                                                  tree / "scripts/run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def runs_of(runner, tree, test):
    """Build arguments and the runs of one test, in the order of its seeds."""
    build_dir = tree / "build/test"
    if test.startswith("unit_"):
        unit = test[len("unit_"):]
        target = (test, "tb_" + unit, ["dv/unit/%s/files.f" % unit], build_dir, 1, True,
                  runner.GROUPS_UNIT)
        return target, [(test, [], 600, None)]
    target = ("tb_top", "tb_top", ["rtl/vh_home.f", "rtl/vh_chk.f", "dv/tb/tb.f"], build_dir,
              1, True, runner.GROUPS_TOP)
    runs = [(ident, ["+test=" + name, "+seed=%d" % seed] + extra, 900, seed)
            for ident, name, seed, extra in runner.expand(tree / "dv/tests/list.txt", {test},
                                                          True)]
    return target, runs


def build_failure(log):
    text = log.read_text(errors="replace") if log.exists() else ""
    for pattern in (r"TIMEOUT after \d+ s", r"Killed signal terminated program \S+",
                    r"virtual memory exhausted.*", r"[Cc]annot allocate memory.*",
                    r"%Error.*", r".*\berror:.*"):
        found = re.search(pattern, text)
        if found:
            return found.group(0).strip()
    lines = [line for line in text.splitlines() if line.strip()]
    return "ended without a message" + (" after: " + lines[-1].strip() if lines else "")


def simulate(tree, binary, args, timeout, seed, log):
    """Run one test. The verdict comes from what the run printed: a pass needs TEST PASSED,
    a kill needs TEST FAILED or a Verilator error, and anything else is no verdict."""
    args = args + ["+verilator+rand+reset+2",
                   "+verilator+coverage+file+" + str(log.with_suffix(".dat"))]
    if seed is not None:
        args.append("+verilator+seed+%d" % seed)
    with open(log, "w") as out:
        try:
            rc = subprocess.run([str(binary)] + args, cwd=tree, stdout=out,
                                stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "timeout", "no verdict within %d s" % timeout
    text = log.read_text(errors="replace")
    if rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text:
        return "pass", ""
    if "TEST FAILED" in text or re.search(r"%(Error|Fatal)", text):
        return "fail", ""
    if rc < 0:
        reason = "ended by signal %d" % -rc
        if rc == -signal.SIGKILL:
            reason += " (killed from outside, out of memory?)"
    else:
        reason = "exit %d" % rc
    return "none", reason + " with no verdict in its log"


def assertion_failed(log, name):
    text = log.read_text(errors="replace") if log.exists() else ""
    return re.search(r"Assertion failed in \S*\." + re.escape(name) + r"\b", text) is not None


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / part, dest / part)


def one(row, build):
    ident = row[0]
    start = time.time()
    try:
        verdict = apply_and_run(row, build)
    except Exception as exc:
        verdict = "error in the script: %s" % exc
    # A copy with its build takes up to 500 MB, so only those left without a kill are kept
    if verdict == "killed":
        shutil.rmtree(build / ident, ignore_errors=True)
    seconds[ident] = time.time() - start
    return ident, verdict


def apply_and_run(row, build):
    ident, unit, path, number, kind, old, new, test = row[:8]
    fires = row[9].strip() if len(row) > 9 else ""
    tree = build / ident
    copy_tree(tree)
    target = tree / path
    lines = target.read_text().splitlines(keepends=True)
    # Edits elsewhere move lines, so the row is found by its text nearest the drawn number
    hits = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == old]
    if not hits:
        return "line gone"
    index = min(hits, key=lambda i: abs(i + 1 - int(number)))
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))

    runner = load_runner(tree)
    build_args, runs = runs_of(runner, tree, test)
    if not runs:
        return "no such test: " + test
    built = time.time()
    ok, binary, log = runner.build(*build_args)
    build_seconds[ident] = time.time() - built
    if not ok:
        return "does not build: %s (%s)" % (build_failure(log), log.relative_to(build))

    # Seeds run one at a time, and the first run that fails decides
    for name, args, timeout, seed in runs:
        log = build / ("%s_%s.log" % (ident, name.replace("@", "_")))
        verdict, reason = simulate(tree, binary, args, timeout, seed, log)
        if verdict == "pass":
            continue
        where = " (%s)" % log.relative_to(build)
        if verdict == "timeout":
            return "timeout, not a kill: " + reason + where
        if verdict == "none":
            return "no verdict: " + reason + where
        # A kill by some other check leaves the named assertion unshown, so it is no kill
        if fires and not assertion_failed(log, fires):
            return "killed, but not by " + fires + where
        return "killed"
    return "SURVIVED"


def run_seconds(test):
    log = ROOT / "build/test" / test / "run.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    match = re.search(r"cpu ([0-9.]+) s", text)
    return float(match.group(1)) if match else 0.0


seconds = {}
build_seconds = {}


def run(build, jobs, only, tables):
    rows = sum((read_table(table) for table in tables), [])
    repeated = sorted({r[0] for r in rows if [x[0] for x in rows].count(r[0]) > 1})
    if repeated:
        print("mutant listed twice: " + " ".join(repeated))
        return 1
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
    # A test of several seeds passes only when every seed does
    clean = {t: t in passed and not any(v.startswith(t + "@") and v not in passed
                                        for v in verdicts) for t in tests}
    active = [r for r in rows if clean[r[7]]]
    for r in rows:
        if not clean[r[7]]:
            print("%s  not run: %s does not pass on the unchanged design" % (r[0], r[7]))

    # Rows that edit the same line run one after the other in one worker. A new signal in a
    # header (a force, for example) changes the precompiled header, so the first of them
    # compiles every group again, and the next then takes nearly all of them from the cache.
    chains = {}
    for r in active:
        chains.setdefault((r[2], r[3]), []).append(r)
    # Top-level builds first, then the longest unit runs, so that short ones finish last
    order = sorted(chains.values(), key=lambda rows: (
        all(r[7].startswith("unit_") for r in rows), -sum(run_seconds(r[7]) for r in rows)))
    with cf.ThreadPoolExecutor(max_workers=jobs) as pool:
        finished = pool.map(lambda rows: [one(r, build) for r in rows], order)
        results = dict(sum(finished, []))
    survivors = 0
    undecided = 0
    for r in active:
        status = r[8] if len(r) > 8 else ""
        verdict = results[r[0]]
        # A waived row or one listed as a known survivor does not fail the run. Every
        # other verdict but a kill fails it, with the reason printed
        listed = status.startswith("waived") or status.startswith("known")
        if verdict == "SURVIVED" and not listed:
            survivors += 1
        elif verdict not in ("killed", "SURVIVED") and not listed:
            undecided += 1
        print("%s  %-8s %-28s %s%s, build %.0f s, %.0f s in all" % (
            r[0], r[1], r[7], verdict, ("  (" + status + ")") if status else "",
            build_seconds.get(r[0], 0.0), seconds.get(r[0], 0.0)))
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
    r.add_argument("--table", action="append", default=[],
                   help="table to run, once per table (default %s)" % TABLE.relative_to(ROOT))
    opts = ap.parse_args()
    if opts.cmd == "draw":
        draw(opts.count, opts.seed, dict(t.split("=", 1) for t in opts.test))
        return 0
    return run((ROOT / opts.build).resolve(), opts.jobs, set(filter(None, opts.only.split(","))),
               [ROOT / t for t in opts.table or [str(TABLE.relative_to(ROOT))]])


if __name__ == "__main__":
    sys.exit(main())
