#!/usr/bin/env python3
"""Model-check every Murphi model in model/ with rumur; each must finish clean in five minutes."""
import argparse
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
LIMIT_S = 300


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build/model")
    ap.add_argument("--threads", type=int, default=0, help="checker threads, 0 for every core")
    opts = ap.parse_args()
    out = (ROOT / opts.build).resolve()
    out.mkdir(parents=True, exist_ok=True)
    models = sorted((ROOT / "model").glob("*.m"))
    if not models:
        print("no model found")
        return 1
    failed = 0
    for model in models:
        name = model.stem
        c_file, binary, log = out / (name + ".c"), out / name, out / (name + ".log")
        threads = ["--threads", str(opts.threads)] if opts.threads > 0 else []
        steps = [["rumur"] + threads + ["--output", str(c_file), str(model)],
                 ["cc", "-O2", "-mcx16", "-o", str(binary), str(c_file), "-lpthread"]]
        ok = all(subprocess.run(s, cwd=ROOT).returncode == 0 for s in steps)
        start = time.time()
        if ok:
            try:
                with open(log, "w") as fh:
                    rc = subprocess.run([str(binary)], stdout=fh, stderr=subprocess.STDOUT,
                                        timeout=LIMIT_S).returncode
            except subprocess.TimeoutExpired:
                rc = 124
            text = log.read_text(errors="replace")
            ok = rc == 0 and "No error found" in text
            states = [l for l in text.splitlines() if "states" in l][-1:] or ["?"]
            print("%-10s %s  %.0f s  %s" % (name, "PASS" if ok else "FAIL", time.time() - start,
                                            states[0].strip()))
        else:
            print("%-10s FAIL  does not build" % name)
        failed += 0 if ok else 1
    print("%d passed, %d failed" % (len(models) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
