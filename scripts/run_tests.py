#!/usr/bin/env python3
"""Build and run every unit test and every top-level test, then print one summary line."""
import argparse
import concurrent.futures as cf
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
# The model is verilated here and compiled by our own make call below
VFLAGS = ["--main", "--exe", "--timing", "--assert", "-O2", "-Wno-fatal", "-Wno-lint",
          "-Wno-style", "-Irtl/include", "-Idv/tb", "--x-assign", "unique", "--x-initial",
          "unique", "--output-split", "5000"]
# Every C++ file loads the precompiled header (about 100 MB) and costs over a second
# before any code of its own, and the top-level build writes about 400 files (90 MB).
# The files are therefore concatenated into groups of about 3 MB (one file of 4 MB took
# 40 s and 0.6 GB at -O1). A unit testbench gets ten groups, so that a mutant build
# compiles one group again and takes the others from the cache.
GROUPS_TOP = 30
GROUPS_UNIT = 10
# Line, branch and user coverage of the RTL in every build, written per test into
# <build>/test/cov for `make coverage`; the control file leaves the testbenches out
COVFLAGS = ["--coverage-line", "--coverage-user", "dv/cov/cov.vlt"]

# C++ at -O1 compiles a quarter faster than the default -Os and runs as fast. We keep
# it for the unit testbenches too, because at -O0 a hanging mutant took ten times longer
# to reach the testbench watchdog. Set-up code runs once and gets -O0. The runtime
# library uses one level everywhere, so it is compiled once and then taken from the cache.
# A testbench whose initial block inlines all of its tasks into one coroutine gives a
# file of over 8 MB, which gcc had not compiled after nine minutes at -O1 (nor at -Og
# after ten) and compiles in 40 s at -O0. Verilator keeps such a file out of the groups,
# so we compile it alone at -O0, with the plain header because the precompiled one is
# built at -O1. Only a large file with a coroutine is treated so. The clocked block of
# the reference model in tb_top also fills one file of 11 MB, but it runs every cycle,
# and at -O0 it took half to two thirds of a top-level run. It compiles in about 90 s
# at -O1.
LARGE = ("VH_LARGE=$(shell test $$(stat -c %s $< 2>/dev/null || echo 0) -gt 6000000 && "
         "grep -q VlCoroutine $< && echo 1)")
OPT = [LARGE, "OPT_FAST=$(if $(VH_LARGE),-O0,-O1)", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1",
       "VK_PCH_I_FAST=-include $(VM_PREFIX)__pch.h$(if $(VH_LARGE),,.fast)"]


def sh(cmd, log, timeout, mode="w"):
    with open(log, mode) as out:
        try:
            proc = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout)
            return proc.returncode
        except subprocess.TimeoutExpired:
            out.write("\nTIMEOUT after %d s\n" % timeout)
            return 124


def build(name, top, flists, build_dir, jobs, coverage, groups):
    obj = build_dir / name
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "build.log"
    cmd = ["verilator"] + VFLAGS + (COVFLAGS if coverage else [])
    cmd += sum((["-f", f] for f in flists), [])
    cmd += ["--top-module", top, "-Mdir", str(obj), "-j", str(jobs)]
    cmd += ["--output-groups", str(groups)]
    make = ["make", "-C", str(obj), "-f", "V%s.mk" % top, "-j", str(jobs)] + OPT
    make += ["OBJCACHE=ccache"] if shutil.which("ccache") else []
    start = time.time()
    rc = sh(cmd, log, 2400)
    if rc == 0:
        rc = sh(make, log, max(1, 2400 - int(time.time() - start)), "a")
    return rc == 0, obj / ("V" + top), log


def timed(times, name, func, *args):
    start = time.time()
    result = func(*args)
    times[name] = time.time() - start
    return result


def run(binary, args, log, timeout, coverage, seed=None):
    coverage.unlink(missing_ok=True)
    args = args + ["+verilator+rand+reset+2", "+verilator+coverage+file+" + str(coverage)]
    # Every flop and RAM word starts from values drawn with the test's seed
    if seed is not None:
        args.append("+verilator+seed+%d" % seed)
    rc = sh([str(binary)] + args, log, timeout)
    if rc == 124:
        return "timed out"
    text = pathlib.Path(log).read_text(errors="replace")
    passed = rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    return None if passed else "failed"


def known_issues():
    path = ROOT / "dv/tests/known_issues.txt"
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def longest_first(names):
    """Names ordered by the seconds of an earlier run, longest first. A name missing from
    dv/tests/run_seconds.txt counts as long, so that a new test does not end the pool."""
    seconds = {}
    path = ROOT / "dv/tests/run_seconds.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.rsplit(None, 1)
            if len(fields) == 2 and not line.startswith("#"):
                seconds[fields[0]] = float(fields[1])
    return sorted(names, key=lambda name: -seconds.get(name, float("inf")))


def seeds_of(field):
    """Seeds as written in a list: 3, 1,5,9 or 1-50."""
    seeds = []
    for part in field.split(","):
        low, _, high = part.partition("-")
        seeds += list(range(int(low), int(high or low) + 1))
    return seeds


def expand(list_path, only, bare_first):
    """One run per seed, named test@seed. With bare_first the first seed of a line keeps
    the plain test name, as the coverage and mutant scripts expect. Runs are interleaved
    by seed, so a sweep cut short has run about as many seeds of every test."""
    lines = []
    for line in list_path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        name, seeds, extra = fields[0], seeds_of(fields[1]), fields[2:]
        runs = [(name if bare_first and i == 0 else "%s@%d" % (name, seed), name, seed, extra)
                for i, seed in enumerate(seeds)]
        lines.append([r for r in runs if not only or r[0] in only or r[1] in only])
    out = []
    for depth in range(max((len(r) for r in lines), default=0)):
        out += [runs[depth] for runs in lines if depth < len(runs)]
    return out


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--only", default="", help="comma-separated test names, or test@seed")
    ap.add_argument("--list", default="dv/tests/list.txt", help="test list to run")
    ap.add_argument("--timeout", type=int, default=900, help="limit per top-level run, in s")
    ap.add_argument("--no-units", action="store_true", help="run the top-level list only")
    ap.add_argument("--no-coverage", action="store_true",
                    help="build without coverage; tests then write no coverage files")
    opts = ap.parse_args()
    build_dir = (ROOT / opts.build / "test").resolve()
    only = set(filter(None, opts.only.split(",")))
    cov_dir = build_dir / "cov"
    cov_dir.mkdir(parents=True, exist_ok=True)
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))

    regression = opts.list == "dv/tests/list.txt"
    top_tests = expand(ROOT / opts.list, only, regression)
    units = [p.parent.name for p in sorted(ROOT.glob("dv/unit/*/files.f"))
             if not opts.no_units and (not only or "unit_" + p.parent.name in only)]
    # The regression starts its longest runs first, so that the pool does not end on one
    # long run. A sweep keeps its order by seed.
    if regression:
        rank = {name: i for i, name in enumerate(longest_first([r[0] for r in top_tests]))}
        top_tests.sort(key=lambda r: rank[r[0]])
        units = [u[len("build unit_"):] for u in
                 longest_first(["build unit_" + u for u in units])]

    # The top-level build is the longest, so it starts first and compiles with as many
    # jobs as there are workers, while the unit builds take one worker each
    jobs = {}
    results = {}
    times = {}
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        top = None
        if top_tests:
            top = pool.submit(timed, times, "build tb_top", build, "tb_top", "tb_top",
                              ["rtl/vh_home.f", "rtl/vh_chk.f", "dv/tb/tb.f"], build_dir,
                              opts.jobs, not opts.no_coverage, GROUPS_TOP)
        for unit in units:
            jobs["unit_" + unit] = pool.submit(timed, times, "build unit_" + unit, build,
                                               "unit_" + unit, "tb_" + unit,
                                               ["dv/unit/%s/files.f" % unit], build_dir, 1,
                                               not opts.no_coverage, GROUPS_UNIT)

        runs = {}
        for name, fut in jobs.items():
            ok, binary, log = fut.result()
            if not ok:
                results[name] = "build failed (%s)" % log.relative_to(ROOT)
                continue
            runs[name] = pool.submit(timed, times, name, run, binary, [],
                                     build_dir / name / "run.log", 600,
                                     cov_dir / (name + ".dat"))

        if top is not None:
            ok, binary, log = top.result()
            for ident, name, seed, extra in top_tests:
                if not ok:
                    results[ident] = "build failed (%s)" % log.relative_to(ROOT)
                    continue
                runs[ident] = pool.submit(timed, times, ident, run, binary,
                                          ["+test=" + name, "+seed=%d" % seed] + extra,
                                          build_dir / ("run_" + ident + ".log"), opts.timeout,
                                          cov_dir / (ident + ".dat"), seed)
        for name, fut in runs.items():
            results[name] = fut.result()

    known = known_issues()
    passed = failed = 0
    known_failed = []
    for name in sorted(results):
        verdict = results[name]
        if verdict is None:
            passed += 1
            print("PASS  " + name, flush=True)
        elif name in known:
            known_failed.append(name)
            print("KNOWN %s: %s (%s)" % (name, verdict, known[name]))
        else:
            failed += 1
            print("FAIL  %s: %s" % (name, verdict))
    for name in known:
        if name in results and results[name] is None:
            print("NOTE  %s is listed as a known issue but passed" % name)
    if known_failed:
        print("%d known failures, listed in README: %s" % (len(known_failed), " ".join(known_failed)))
    if not results:
        print("no test was found")
        failed += 1
    summary = "%d passed, %d failed" % (passed, failed)
    with open(build_dir / "results.txt", "w") as out:
        for name in sorted(results):
            out.write("%s %s\n" % (name, "pass" if results[name] is None else "fail"))
        out.write(summary + "\n")
    with open(build_dir / "times.txt", "w") as out:
        for name, seconds in sorted(times.items(), key=lambda item: -item[1]):
            out.write("%s %.1f\n" % (name, seconds))
    print(summary)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
