#!/usr/bin/env python3
"""Run the random system tests of both builds many times, each with a new seed."""
import argparse
import concurrent.futures as cf
import itertools
import os
import pathlib
import re
import shlex
import sys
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
    print(f"soak: seed base {seed_base}")

    runs = []
    seeds = itertools.count(seed_base)
    for bench, count, path in plan:
        tests = itertools.cycle(read_soak_list(path))
        for _ in range(count):
            name, args = next(tests)
            seed = next(seeds)
            runs.append((bench, name, args + [f"+seed={seed}", f"+verilator+seed+{seed}"], seed))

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

    def soak_run(bench, name, args, seed):
        if bench in failed_builds:
            return False, "testbench did not build", 0.0
        log = run_tests.BUILD / bench / "soak" / f"{name}_{seed}.log"
        start = time.time()
        ok, why, log = run_tests.run(bench, name, args, opts.timeout, log=log)
        if ok:
            log.unlink()
        return ok, why, time.time() - start

    passed = failed = 0
    seconds = {bench: [] for bench, _, _ in plan}
    started = time.time()
    with cf.ThreadPoolExecutor(max_workers=max(1, opts.j)) as pool:
        futures = [(run, pool.submit(soak_run, *run)) for run in runs]
        for (bench, name, args, seed), future in futures:
            ok, why, took = future.result()
            if ok:
                passed += 1
                seconds[bench].append(took)
                continue
            failed += 1
            binary = (run_tests.BUILD / bench / f"Vtb_{bench}").relative_to(ROOT)
            command = shlex.join([str(binary), f"+test={name}", "+verilator+rand+reset+2"] + args)
            print(f"FAIL  {bench}/{name} seed {seed}  {why}")
            print(f"      {command}")

    for bench, took in seconds.items():
        if took:
            print(f"soak: {bench} {sum(took) / len(took):.1f} s per passing run")
    print(f"soak: {len(runs)} runs in {time.time() - started:.0f} s on {opts.j} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
