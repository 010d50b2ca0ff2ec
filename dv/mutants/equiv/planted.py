#!/usr/bin/env python3
import os
import pathlib
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))
import run  # noqa: E402

# PLANTED FAULTS
# Deliberate test bugs. Each is applied on top of its row's mutant, in a copy
# under build/equiv/planted, and the row's proof must find it not equivalent.
PLANTED = [
    ("m22", "move_without_ok", "rtl/sfx_sharer_filter.sv",
     ".move_valid     (move_go && move_ok),", ".move_valid     (move_go),"),
    ("m22", "occupied_unless_stale", "rtl/sfx_filter_pin_table.sv",
     "|(from_select & slot_occupied) | ~|from_select;",
     "|(from_select & slot_occupied) | ~|(from_select & slot_stale);"),
    ("m41", "abandon_any_set", "rtl/sfx_filter_aging.sv",
     "if (acc_write && acc_set == age_set_q) begin", "if (acc_write) begin"),
    ("m41", "abandon_kept", "rtl/sfx_filter_aging.sv",
     "age_abandon_q <= 1'b0;", "age_abandon_q <= age_abandon_q;"),
]


def plant(row_id, name, file, old, new):
    run.WORK = ROOT / "build" / "equiv" / "planted" / name
    row = run.load(None, [row_id])[0]
    copy, why = run.prepare(row)
    if copy is None:
        return f"ERROR row {row_id}: {why}"
    target = copy / file
    text = target.read_text()
    if text.count(old) != 1:
        return f"ERROR planted text found {text.count(old)} times in {file}"
    target.write_text(text.replace(old, new))
    env = dict(os.environ, EQUIV_BUILD=str(run.WORK / "proof"))
    result = subprocess.run([str(HERE / "prove.sh"), row_id, str(copy)],
                            capture_output=True, text=True, env=env)
    lines = result.stdout.strip().splitlines()
    last = lines[-1] if lines else "no output"
    timing = next((line for line in lines if line.startswith("result ")), "")
    # only a proof that ran and failed counts, never an error or a time-out
    if result.returncode != 0 and last == f"NOT EQUIVALENT {row_id}: FAIL":
        return f"CAUGHT    {timing}"
    return f"MISSED    {last}"


def main():
    names = sys.argv[1:]
    chosen = [entry for entry in PLANTED if not names or entry[1] in names]
    if not chosen:
        print("no planted fault selected")
        return 1
    missed = 0
    for row_id, name, file, old, new in chosen:
        verdict = plant(row_id, name, file, old, new)
        print(f"{row_id}  {name:22s} {verdict}")
        missed += not verdict.startswith("CAUGHT")
    print(f"{len(chosen) - missed} caught, {missed} missed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
