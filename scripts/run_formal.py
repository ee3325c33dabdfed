#!/usr/bin/env python3
"""Run every SymbiYosys proof in dv/formal and print one row per property and task."""
import argparse
import concurrent.futures as cf
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
FORMAL = ROOT / "dv" / "formal"
# sby stops its own engines at the timeout option of each file; this is the last resort
LIMIT_S = 900


def sections(text):
    """Split an .sby file into its sections, each a list of lines."""
    out, name = {}, None
    for line in text.splitlines():
        head = re.match(r"^\[(\w+)\]", line.strip())
        if head:
            name = head.group(1)
            out[name] = []
        elif name and line.strip() and not line.strip().startswith("#"):
            out[name].append(line.strip())
    return out


def option(lines, key, task):
    """Value of an option, taking a task-prefixed line over a plain one."""
    value = None
    for line in lines:
        words = line.split()
        if words[0] == task + ":" and len(words) >= 3 and words[1] == key:
            return words[2]
        if words[0] == key and len(words) >= 2 and value is None:
            value = words[1]
    return value


def properties(sby, parts):
    """Assertion labels of the formal wrappers named in the files section."""
    names = []
    for line in parts.get("files", []):
        src = (sby.parent / line.split()[-1]).resolve()
        if src.name.endswith("_formal.sv"):
            names += re.findall(r"^\s*(a_\w+)\s*:", src.read_text(), re.M)
    return names


def jobs_of(sby):
    parts = sections(sby.read_text())
    tasks = parts.get("tasks", []) or [""]
    engine = " ".join(parts.get("engines", ["?"])[0].split()[:2])
    props = properties(sby, parts)
    out = []
    for task in tasks:
        lines = parts.get("options", [])
        mode = option(lines, "mode", task) or "?"
        depth = option(lines, "depth", task)
        if engine == "abc pdr":
            depth = "unbounded"
        elif depth is None:
            depth = "20"
        out.append({"sby": sby, "unit": sby.stem, "task": task, "mode": mode, "depth": depth,
                    "engine": engine, "props": props})
    return out


def run(job, build):
    name = job["unit"] + ("_" + job["task"] if job["task"] else "")
    workdir = build / name
    cmd = ["sby", "-f", "-d", str(workdir), job["sby"].name] + ([job["task"]] if job["task"] else [])
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=FORMAL, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=LIMIT_S)
        text = proc.stdout
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) \
            else (exc.stdout or "")
        text += "\nDONE (TIMEOUT)\n"
    done = re.findall(r"DONE \((\w+)", text)
    status = done[-1] if done else "ERROR"
    failed = set(re.findall(r"failed assertion \S+?\.(a_\w+)", text))
    failed |= set(re.findall(r"Assert failed in \S+: (a_\w+)", text))
    (build / (name + ".log")).write_text(text)
    return job, name, status, failed, time.time() - start


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build/formal")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--only", default="", help="comma-separated units (file stems)")
    opts = ap.parse_args()
    if not shutil.which("sby"):
        print("missing tool: sby")
        print("0 passed, 1 failed")
        return 1
    build = (ROOT / opts.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    only = set(filter(None, opts.only.split(",")))
    files = [f for f in sorted(FORMAL.glob("*.sby")) if not only or f.stem in only]
    jobs = sum((jobs_of(f) for f in files), [])
    if not jobs:
        print("no proof found")
        print("0 passed, 1 failed")
        return 1

    start = time.time()
    results = []
    with cf.ThreadPoolExecutor(max_workers=max(1, opts.jobs)) as pool:
        for result in pool.map(lambda j: run(j, build), jobs):
            results.append(result)

    rows = []
    for job, name, status, failed, seconds in results:
        for prop in job["props"] or ["(none)"]:
            if status == "PASS" and prop != "(none)":
                verdict = "pass"
            elif prop in failed:
                verdict = "FAIL"
            else:
                verdict = status.lower() if status != "PASS" else "FAIL"
                verdict = "undecided" if verdict in ("unknown", "fail") else verdict
            rows.append((prop, name, job["mode"], job["depth"], verdict, seconds))

    head = ("Property", "Unit and task", "Mode", "Depth", "Result")
    widths = [max(len(str(r[i])) for r in rows + [head]) for i in range(5)]
    fmt = "  ".join("%%-%ds" % w for w in widths)
    print(fmt % head)
    for row in rows:
        print(fmt % row[:5])
    print()
    for job, name, status, failed, seconds in results:
        print("%-32s %-8s %5.0f s  %s" % (name, status, seconds, job["engine"]))
    passed = sum(1 for r in rows if r[4] == "pass")
    print("formal wall time %.0f s" % (time.time() - start))
    print("%d passed, %d failed" % (passed, len(rows) - passed))
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
