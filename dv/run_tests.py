#!/usr/bin/env python3
"""Build every testbench under dv/ with Verilator and run its test list."""
import argparse
import concurrent.futures as cf
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / os.environ.get("SFX_BUILD", "build/sim")
PASS_MARK = "TEST PASSED"


def shown(path):
    """Path relative to the repository where it lies inside it."""
    try:
        return path.relative_to(ROOT)
    except ValueError:
        return path


def read_list(path):
    tests = []
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if fields[1] not in ("gate", "known"):
            raise SystemExit(f"{path}: status must be gate or known: {raw}")
        tests.append((fields[0], fields[1], fields[2:]))
    return tests


def build(tb, extra=()):
    out = BUILD / tb.name
    out.mkdir(parents=True, exist_ok=True)
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
        "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
        "-O2", "--output-split", "20000", "-j", "2",
        "-CFLAGS", "-O1", "-Mdir", str(out), "--top-module", f"tb_{tb.name}",
        "-f", str(tb / "tb.f"), *extra,
    ]
    log = out / "build.log"
    with open(log, "w") as handle:
        rc = subprocess.call(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return tb.name, rc, log


def run(tb, name, args, timeout, log=None):
    out = BUILD / tb
    log = log or out / f"{name}.log"
    cmd = [str(out / f"Vtb_{tb}"), f"+test={name}", "+verilator+rand+reset+2"] + args
    start = time.time()
    try:
        with open(log, "w") as handle:
            rc = subprocess.call(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                 timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"wall-clock time-out after {timeout} s", log
    text = log.read_text(errors="replace")
    ok = rc == 0 and PASS_MARK in text and "%Error" not in text and "Assertion failed" not in text
    why = "" if ok else f"exit {rc}, see {shown(log)}"
    return ok, why or f"{time.time() - start:.1f} s", log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tb", action="append", help="testbench folder under dv/")
    parser.add_argument("--test", action="append", help="run only these tests")
    parser.add_argument("-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    opts = parser.parse_args()

    # the system benches take longest to build, so they start first
    slow = ("quad", "sys", "quad_idle", "inbound", "out_tracker")
    benches = sorted((p.parent for p in (ROOT / "dv").glob("*/tests.txt")),
                     key=lambda b: (slow.index(b.name) if b.name in slow else len(slow), b.name))
    if opts.tb:
        benches = [b for b in benches if b.name in opts.tb]
    if not benches:
        print("no testbench found")
        print("0 passed, 1 failed")
        return 1

    failed_builds = set()
    with cf.ThreadPoolExecutor(max_workers=max(1, opts.j // 2)) as pool:
        for name, rc, log in pool.map(build, benches):
            if rc != 0:
                failed_builds.add(name)
                print(f"BUILD FAILED {name}: see {shown(log)}")

    jobs = []
    for tb in benches:
        for name, status, args in read_list(tb / "tests.txt"):
            if opts.test and name not in opts.test:
                continue
            jobs.append((tb.name, name, status, args))

    passed = failed = known = 0
    with cf.ThreadPoolExecutor(max_workers=opts.j) as pool:
        futures = {}
        for tb, name, status, args in jobs:
            if tb in failed_builds:
                futures[(tb, name, status)] = None
            else:
                futures[(tb, name, status)] = pool.submit(run, tb, name, args, opts.timeout)
        for (tb, name, status), fut in futures.items():
            ok, why, _ = fut.result() if fut else (False, "testbench did not build", None)
            label = f"{tb}/{name}"
            if ok:
                passed += 1
                print(f"PASS  {label}  {why}")
            elif status == "known":
                known += 1
                print(f"KNOWN {label}  {why}  (listed known issue)")
            else:
                failed += 1
                print(f"FAIL  {label}  {why}")
    if known:
        print(f"{known} listed known-issue tests failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
