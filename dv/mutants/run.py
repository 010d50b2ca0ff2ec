#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the repository and run its test or proof."""
import argparse
import concurrent.futures as cf
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"
WAIVERS = pathlib.Path(__file__).resolve().parent / "waivers.tsv"
SURVIVORS = pathlib.Path(__file__).resolve().parent / "survivors.tsv"
WORK = ROOT / "build" / "mutants"


def load(units, ids):
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        row = dict(zip(["id", "unit", "file", "line", "kind", "old", "new", "testbench", "test"], fields))
        if (units is None or row["unit"] in units) and (ids is None or row["id"] in ids):
            rows.append(row)
    return rows


def prepare(row):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("mutants"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # the line may have moved since the draw: take the nearest identical line
        moved = [n + 1 for n, text in enumerate(lines) if text.strip() == row["old"]]
        if not moved:
            return None, "line gone"
        number = min(moved, key=lambda n: abs(n - number))
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return copy, ""


def prove(row, copy, jobs):
    script = ROOT / "dv" / "mutants" / "equiv" / "prove.sh"
    env = dict(os.environ, EQUIV_JOBS=str(jobs))
    result = subprocess.run([str(script), row["id"], str(copy)], cwd=ROOT, capture_output=True,
                            text=True, env=env)
    lines = result.stdout.strip().splitlines()
    last = lines[-1] if lines else "no output"
    if f"proof {row['test']}" not in lines:
        return row, "ERROR", f"prove.sh did not run proof {row['test']}: {last}"
    if result.returncode == 0 and last == f"EQUIVALENT {row['id']}":
        timing = next((line for line in lines if line.startswith("result ")), "")
        return row, "PROVED", f"{row['test']}, {timing}"
    return row, "UNPROVED", last


def run(row, timeout, jobs):
    copy, why = prepare(row)
    if copy is None:
        return row, "LINE GONE", why
    if row["testbench"] == "equiv":
        return prove(row, copy, jobs)
    cmd = [sys.executable, str(copy / "dv" / "run_tests.py"), "--tb", row["testbench"],
           "--test", row["test"], "-j", "1", "--timeout", str(timeout)]
    result = subprocess.run(cmd, cwd=copy, capture_output=True, text=True)
    text = result.stdout
    if "BUILD FAILED" in text:
        return row, "NO BUILD", "does not build"
    if "wall-clock time-out" in text:
        return row, "TIMEOUT", "wall-clock time-out is not a kill"
    if f"FAIL  {row['testbench']}/{row['test']}" in text:
        return row, "KILLED", ""
    if f"PASS  {row['testbench']}/{row['test']}" in text:
        return row, "SURVIVED", ""
    return row, "ERROR", text.strip().splitlines()[-1] if text.strip() else "no output"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+")
    parser.add_argument("--ids", nargs="+")
    parser.add_argument("-j", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    opts = parser.parse_args()
    rows = load(opts.units, opts.ids)
    waived = {}
    for line in WAIVERS.read_text().splitlines():
        if line and not line.startswith("#") and not line.startswith("id\t"):
            key, reason = line.split("\t", 1)
            waived[key] = reason
    survivors = {}
    for line in SURVIVORS.read_text().splitlines():
        if line and not line.startswith("#") and not line.startswith("id\t"):
            key, reason = line.split("\t", 1)
            survivors[key] = reason
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    if not rows:
        print("no mutant selected")
        print("0 passed, 1 failed")
        return 1
    killed = bad = known = 0
    # share the job budget between the rows that run at once
    jobs = max(1, opts.j // min(opts.j, len(rows)))
    with cf.ThreadPoolExecutor(max_workers=opts.j) as pool:
        for row, status, why in pool.map(lambda r: run(r, opts.timeout, jobs), rows):
            print(f"{row['id']}  {status:9s} {row['unit']:13s} {row['file']}:{row['line']}  {why}")
            if status in ("KILLED", "PROVED"):
                killed += 1
            elif status == "SURVIVED" and row["id"] in waived:
                killed += 1
                print(f"{row['id']}  waived: {waived[row['id']]}")
            elif status == "SURVIVED" and row["id"] in survivors:
                known += 1
                print(f"{row['id']}  listed known issue: {survivors[row['id']]}")
            else:
                bad += 1
    print(f"{killed} killed, proved or waived, {known} listed survivors, of {len(rows)}")
    print(f"{killed} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
