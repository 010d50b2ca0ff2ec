#!/usr/bin/env python3
"""Line and branch coverage of the RTL over the test lists of every testbench."""
import argparse
import collections
import concurrent.futures as cf
import os
import pathlib
import re
import subprocess
import sys
import time

import run_tests

ROOT = run_tests.ROOT
BUILD = ROOT / os.environ.get("SFX_COVERAGE_BUILD", "build/coverage")
EXCLUSIONS = ROOT / "dv/coverage_exclusions.txt"
LIMIT = 90.0

# UNITS
# First match wins, so the link switch comes before the link.
UNITS = [
    ("fabric port", r"sfx_fabric_"),
    ("outbound tracker", r"sfx_out_"),
    ("inbound tracker", r"sfx_in_"),
    ("export snoop", r"sfx_export_"),
    ("filter", r"sfx_sharer_filter|sfx_filter_"),
    ("link switch", r"sfx_link_switch"),
    ("link", r"sfx_link|sfx_phy_beat"),
    ("power manager", r"sfx_power_mgr"),
    ("configuration", r"sfx_cfg"),
    ("wrappers", r"sfx_ram_|sfx_clock_gate"),
    ("top and address decode", r"sfx_bridge|sfx_duo|sfx_quad|sfx_addr_decode"),
]

# Verilator puts if, else and case arms of a block under line coverage, and an
# if without else and the ?: operator under branch coverage.
BRANCH_ARMS = ("if", "elsif", "else", "case")

# Only the checkers, macro models and testbenches are left uninstrumented, so
# that the simulation keeps its speed.
VLT = """`verilator_config
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/macros/*"
coverage_off -file "*dv/*"
"""


def unit_of(path):
    for unit, pattern in UNITS:
        if re.match(pattern, path.name):
            return unit
    return None


def counted(path):
    parts = pathlib.PurePosixPath(path).parts
    return len(parts) == 2 and parts[0] == "rtl" and path.endswith(".sv")


def checker(path):
    parts = pathlib.PurePosixPath(path).parts
    return len(parts) == 3 and parts[:2] == ("rtl", "chk") and path.endswith(".sv")


def read_exclusions(path):
    if not path.is_file():
        raise SystemExit(f"coverage: {path} not found")
    found = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        match = re.match(r"^(rtl/\S+\.sv):(\d+)\s+(\S.*)$", line)
        if not match:
            raise SystemExit(f"coverage: {path}:{number}: expected <file>:<line> <reason>: {raw}")
        found[(match.group(1), int(match.group(2)))] = match.group(3)
    return found


def lines_of(span, line):
    if not span:
        return [line]
    result = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        result.extend(range(int(low), int(high or low) + 1))
    return result


def read_points(path):
    """Line and branch points of counted RTL files and the checkers' cover
    points, each merged over instances."""
    points = collections.Counter()
    covers = collections.Counter()
    for raw in path.read_text().splitlines():
        if not raw.startswith("C '"):
            continue
        keys_text, _, count = raw[3:].rpartition("' ")
        keys = dict(field.split("\x02", 1) for field in keys_text.split("\x01") if field)
        kind = keys["t"]
        if kind == "user":
            if checker(keys["f"]):
                covers[f"{pathlib.PurePosixPath(keys['f']).stem}.{keys['o']}"] += int(count)
            continue
        if not counted(keys["f"]):
            continue
        if kind not in ("line", "branch"):
            raise SystemExit(f"coverage: unexpected point type {kind} in {path}")
        key = (keys["f"], int(keys["l"]), keys["n"], kind, keys["o"], keys.get("S", ""))
        points[key] += int(count)
    return points, covers


def tally(points, exclusions):
    """Per file: hit and total lines, hit and total branch arms."""
    lines = collections.defaultdict(dict)
    arms = collections.defaultdict(dict)
    used = set()
    for (name, line, column, kind, comment, span), count in points.items():
        if (name, line) in exclusions:
            used.add((name, line))
            continue
        if kind == "line":
            for number in lines_of(span, line):
                if (name, number) in exclusions:
                    used.add((name, number))
                else:
                    lines[name][number] = lines[name].get(number, False) or count > 0
        if kind == "branch" or comment in BRANCH_ARMS:
            arm = (line, column, kind, comment)
            arms[name][arm] = arms[name].get(arm, False) or count > 0
    result = {}
    for name in sorted(set(lines) | set(arms)):
        line_hits = lines.get(name, {}).values()
        arm_hits = arms.get(name, {}).values()
        result[name] = (sum(line_hits), len(line_hits), sum(arm_hits), len(arm_hits))
    return result, set(exclusions) - used


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, limit):
    by_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    block = [0, 0, 0, 0]
    stray = []
    for name, counts in files.items():
        unit = unit_of(pathlib.Path(name))
        if unit is None:
            stray.append(name)
            continue
        for index, value in enumerate(counts):
            by_unit[unit][index] += value
            block[index] += value
    if stray:
        raise SystemExit(f"coverage: files of no unit: {' '.join(stray)}")

    low = []
    print(f"{'unit':24s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    rows = [(unit, by_unit[unit]) for unit, _ in UNITS if unit in by_unit] + [("block", block)]
    for unit, (line_hit, line_total, arm_hit, arm_total) in rows:
        line_pct = percent(line_hit, line_total)
        arm_pct = percent(arm_hit, arm_total)
        print(f"{unit:24s} {line_hit:7d}/{line_total:<7d} {line_pct:6.1f} "
              f"{arm_hit:7d}/{arm_total:<7d} {arm_pct:6.1f}")
        if line_pct < limit or arm_pct < limit:
            low.append(unit)
    missing = [unit for unit, _ in UNITS if unit not in by_unit]
    return low, missing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tb", action="append", help="testbench folder under dv/")
    parser.add_argument("-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--merge-only", action="store_true",
                        help="merge and report the data that earlier runs left in the build folder")
    opts = parser.parse_args()

    exclusions = read_exclusions(EXCLUSIONS)
    merged = BUILD / "merged.dat"
    run_tests.BUILD = BUILD
    started = time.time()
    failed = 0

    if opts.merge_only:
        data_files = sorted(BUILD.glob("*/cov/*.dat"))
    else:
        slow = ("quad", "sys", "quad_idle", "inbound", "out_tracker")
        benches = sorted((p.parent for p in (ROOT / "dv").glob("*/tests.txt")),
                         key=lambda b: (slow.index(b.name) if b.name in slow else len(slow), b.name))
        if opts.tb:
            benches = [b for b in benches if b.name in opts.tb]
        if not benches:
            raise SystemExit("coverage: no testbench found")
        BUILD.mkdir(parents=True, exist_ok=True)
        vlt = BUILD / "coverage.vlt"
        vlt.write_text(VLT)

        # BUILD
        extra = ("--coverage-line", "--coverage-user", str(vlt))
        failed_builds = set()
        with cf.ThreadPoolExecutor(max_workers=max(1, opts.j // 2)) as pool:
            for name, rc, log in pool.map(lambda tb: run_tests.build(tb, extra), benches):
                if rc != 0:
                    failed_builds.add(name)
                    print(f"BUILD FAILED {name}: see {log.relative_to(ROOT)}")
        failed += len(failed_builds)

        # RUN
        jobs = []
        for tb in benches:
            if tb.name in failed_builds:
                continue
            (BUILD / tb.name / "cov").mkdir(exist_ok=True)
            for name, status, args in run_tests.read_list(tb / "tests.txt"):
                data = BUILD / tb.name / "cov" / f"{name}.dat"
                data.unlink(missing_ok=True)
                jobs.append((tb.name, name, status, args, data))
        data_files = []
        with cf.ThreadPoolExecutor(max_workers=max(1, opts.j)) as pool:
            futures = [(job, pool.submit(run_tests.run, job[0], job[1],
                                         job[3] + [f"+verilator+coverage+file+{job[4]}"],
                                         opts.timeout))
                       for job in jobs]
            for (tb, name, status, _, data), future in futures:
                ok, why, _ = future.result()
                if data.is_file():
                    data_files.append(data)
                if ok and not data.is_file():
                    ok, why = False, f"no coverage data in {data.relative_to(ROOT)}"
                if not ok and status == "known":
                    print(f"KNOWN {tb}/{name}  {why}  (listed known issue)")
                elif not ok:
                    failed += 1
                    print(f"FAIL  {tb}/{name}  {why}")

    # MERGE
    if not data_files:
        raise SystemExit("coverage: no test wrote coverage data")
    merged.unlink(missing_ok=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                   cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--annotate-all", "--annotate", str(BUILD / "annotated"),
                    str(merged)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    print(f"coverage: {len(data_files)} tests merged into {merged.relative_to(ROOT)}")
    points, covers = read_points(merged)
    files, stale = tally(points, exclusions)
    if not files:
        raise SystemExit("coverage: no RTL coverage point found")
    if not covers:
        raise SystemExit("coverage: no cover point of rtl/chk found")
    for name, line in sorted(stale):
        print(f"coverage: exclusion {name}:{line} matches no coverage point")
    low, missing = report(files, LIMIT)
    for unit in missing:
        print(f"coverage: unit {unit} has no coverage point")
    for unit in low:
        print(f"coverage: {unit} below {LIMIT:.0f} %")

    # COVER POINTS
    print(f"{'cover point':56s} {'hits':>10s}")
    for name in sorted(covers):
        print(f"{name:56s} {covers[name]:10d}")
    never = [name for name in sorted(covers) if covers[name] == 0]
    for name in never:
        print(f"coverage: cover point {name} never hit")
    print(f"coverage: {time.time() - started:.0f} s")
    return 1 if failed or low or missing or stale or never else 0


if __name__ == "__main__":
    sys.exit(main())
