#!/usr/bin/env python3
"""Run the random system tests of both builds many times, each with a new seed."""
import argparse
import concurrent.futures as cf
import itertools
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

import run_tests

ROOT = run_tests.ROOT
MIN_CYCLES = 50000
CYCLES = re.compile(r"^\+cycles=(\d+)$")


def read_soak_list(path):
    if not path.is_file():
        raise SystemExit(f"soak: {path} not found")
    tests = []
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        name, *args = line.split()
        cycles = [int(m.group(1)) for m in map(CYCLES.match, args) if m]
        if any(arg.startswith("+seed=") for arg in args):
            raise SystemExit(f"soak: {path}: the seed is given by the soak run: {raw}")
        if len(cycles) != 1 or cycles[0] < MIN_CYCLES:
            raise SystemExit(f"soak: {path}: needs one +cycles= of at least {MIN_CYCLES}: {raw}")
        tests.append((name, args))
    if not tests:
        raise SystemExit(f"soak: {path} lists no test")
    return tests


class Stopped(Exception):
    pass


def stop(signum, frame):
    raise Stopped()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--duo-runs", type=int, default=200)
    parser.add_argument("--quad-runs", type=int, default=100)
    parser.add_argument("--duo-list", type=pathlib.Path, default=ROOT / "dv/sys/soak.txt")
    parser.add_argument("--quad-list", type=pathlib.Path, default=ROOT / "dv/quad/soak.txt")
    parser.add_argument("--seed-base", type=int, help="first seed, taken from the time if not given")
    parser.add_argument("-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one run in seconds")
    opts = parser.parse_args()

    # BENCHES AND RUNS
    plan = [(bench, count, path)
            for bench, count, path in (("sys", opts.duo_runs, opts.duo_list),
                                       ("quad", opts.quad_runs, opts.quad_list))
            if count > 0]
    if not plan:
        print("soak: no run requested")
        print("0 passed, 1 failed")
        return 1

    # Seed 0 would let Verilator pick its own seed, and the run could not be repeated.
    seed_base = opts.seed_base if opts.seed_base is not None else int(time.time()) % 1000000000 or 1
    if seed_base < 1:
        raise SystemExit("soak: --seed-base must be at least 1")
    print(f"soak: seed base {seed_base}", flush=True)

    runs = []
    seeds = itertools.count(seed_base)
    for bench, count, path in plan:
        tests = itertools.cycle(read_soak_list(path))
        for k in range(count):
            name, args = next(tests)
            seed = next(seeds)
            runs.append(((k + 0.5) / count, bench, name, args + [f"+seed={seed}", f"+verilator+seed+{seed}"], seed))

    # The benches take turns, so a soak stopped early has runs of both.
    runs = [run[1:] for run in sorted(runs, key=lambda run: run[0])]

    # BUILD
    failed_builds = set()
    with cf.ThreadPoolExecutor(max_workers=max(1, min(len(plan), opts.j // 2))) as pool:
        for name, rc, log in pool.map(run_tests.build, [ROOT / "dv" / bench for bench, _, _ in plan]):
            if rc != 0:
                failed_builds.add(name)
                print(f"BUILD FAILED {name}: see {log.relative_to(ROOT)}")

    # RUN
    for bench, _, _ in plan:
        (run_tests.BUILD / bench / "soak").mkdir(parents=True, exist_ok=True)

    stopping = threading.Event()
    running = set()
    lock = threading.Lock()

    # Same verdict as run_tests.run, with the process kept so that a stop can end it.
    def soak_run(bench, name, args, seed):
        if stopping.is_set():
            return None, "not started", 0.0
        if bench in failed_builds:
            return False, "testbench did not build", 0.0
        log = run_tests.BUILD / bench / "soak" / f"{name}_{seed}.log"
        cmd = [str(run_tests.BUILD / bench / f"Vtb_{bench}"), f"+test={name}", "+verilator+rand+reset+2"] + args
        start = time.time()
        with open(log, "w") as handle:
            proc = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
            with lock:
                running.add(proc)
            try:
                rc = proc.wait(timeout=opts.timeout)
            except subprocess.TimeoutExpired:
                proc.kill()
                proc.wait()
                rc = None
            with lock:
                running.discard(proc)
        took = time.time() - start
        if stopping.is_set():
            log.unlink()
            return None, "stopped", took
        if rc is None:
            return False, f"wall-clock time-out after {opts.timeout} s, see {log.relative_to(ROOT)}", took
        text = log.read_text(errors="replace")
        ok = rc == 0 and run_tests.PASS_MARK in text and "%Error" not in text and "Assertion failed" not in text
        if ok:
            log.unlink()
            return True, "", took
        return False, f"exit {rc}, see {log.relative_to(ROOT)}", took

    passed = failed = 0
    seconds = {bench: [] for bench, _, _ in plan}
    started = time.time()
    pool = cf.ThreadPoolExecutor(max_workers=max(1, opts.j))
    futures = {pool.submit(soak_run, *run): run for run in runs}
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    try:
        for future in cf.as_completed(futures):
            bench, name, args, seed = futures[future]
            ok, why, took = future.result()
            if ok:
                passed += 1
                seconds[bench].append(took)
                print(f"PASS  {bench}/{name} seed {seed}  {took:.0f} s", flush=True)
                continue
            failed += 1
            binary = (run_tests.BUILD / bench / f"Vtb_{bench}").relative_to(ROOT)
            command = shlex.join([str(binary), f"+test={name}", "+verilator+rand+reset+2"] + args)
            print(f"FAIL  {bench}/{name} seed {seed}  {why}")
            print(f"      {command}", flush=True)
        complete = True
    except Stopped:
        complete = False
        stopping.set()
        with lock:
            for proc in running:
                proc.kill()
    pool.shutdown(wait=True, cancel_futures=True)

    for bench, took in seconds.items():
        if took:
            print(f"soak: {bench} {sum(took) / len(took):.1f} s per passing run")
    if complete:
        print(f"soak: {len(runs)} runs in {time.time() - started:.0f} s on {opts.j} jobs")
    else:
        print(f"soak: stopped after {time.time() - started:.0f} s on {opts.j} jobs, partial: "
              f"{passed + failed} of {len(runs)} runs finished, the rest not counted")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed or not complete else 0


if __name__ == "__main__":
    sys.exit(main())
