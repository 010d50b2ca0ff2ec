#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to mutants.tsv."""
import argparse
import pathlib
import random
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).resolve().parent / "mutants.tsv"

# unit -> (file globs, testbench, test that is expected to catch the fault)
UNITS = {
    "fabric_port": (["rtl/sfx_fabric_*.sv"], "out_tracker", "random_mixed"),
    "out_tracker": (["rtl/sfx_out_*.sv"], "out_tracker", "random_conflict"),
    "in_tracker": (["rtl/sfx_in_*.sv"], "inbound", "random_s2_bp"),
    "export_snoop": (["rtl/sfx_export_*.sv"], "inbound", "random_s3_bp"),
    "sharer_filter": (["rtl/sfx_sharer_filter.sv", "rtl/sfx_filter_*.sv"], "filter", "random_mix"),
    "link": (["rtl/sfx_link_*.sv"], "link", "credit_bit_errors"),
    "cfg": (["rtl/sfx_cfg*.sv"], "cfg", "rw_fields"),
}

# files whose faults are aimed at another test of their unit's testbench
FILE_TESTS = {
    "rtl/sfx_link_switch.sv": "switch_routes",
    "rtl/sfx_cfg_err_log.sv": "err_log",
}

# fixed operator list, tried in order; the first one that applies is used
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " >= "),
    (" > ", " <= "),
    ("+ 1", "- 1"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
]

CONTROL = re.compile(
    r"\b(if|case|state|valid|ready|busy|park|wake|owner|credit|alloc|retire|grant|pin|hit|"
    r"seq|ack|replay|fatal|pop|push|full|empty|stall|pending|stale)\b|_valid|_ready|_en\b")
SKIP = re.compile(r"^\s*(//|import|localparam|parameter|typedef|module|endmodule|`|input|output|\.|logic|assert|cover)")


def candidates(files):
    lines = []
    for path in files:
        text = path.read_text().splitlines()
        in_comment = False
        for number, raw in enumerate(text, start=1):
            code = raw.split("//", 1)[0]
            if "/*" in code:
                in_comment = True
            if in_comment:
                if "*/" in raw:
                    in_comment = False
                continue
            if not code.strip() or SKIP.match(code):
                continue
            for old, new in OPERATORS:
                if old in code and not (old == "~" and "~^" in code):
                    kind = "control" if CONTROL.search(code) else "data"
                    lines.append((str(path.relative_to(ROOT)), number, kind, old, new, raw))
                    break
    return lines


def shuf(items, count, seed):
    """Pick count items with shuf, fed by a seeded byte stream so a redraw is repeatable."""
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 16))
        source.flush()
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                             input="\n".join(str(i) for i in range(len(items))),
                             capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", default=list(UNITS))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    opts = parser.parse_args()

    pools = {"control": [], "data": []}
    owner = {}
    for unit in opts.units:
        globs, bench, test = UNITS[unit]
        files = sorted({p for g in globs for p in ROOT.glob(g)})
        for row in candidates(files):
            pools[row[2]].append(row)
            owner[(row[0], row[1])] = (unit, bench, test)

    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    rows = [line for line in existing if line and not line.startswith("#")]
    taken = {(r.split("\t")[2], int(r.split("\t")[3])) for r in rows[1:]} if rows else set()
    need = opts.count - max(0, len(rows) - 1)
    picked = []
    for kind, share in (("control", (need + 1) // 2), ("data", need // 2)):
        pool = [r for r in pools[kind] if (r[0], r[1]) not in taken]
        picked += shuf(pool, min(share, len(pool)), opts.seed + len(kind))

    header = [
        "# Deliberate test bugs: one-line faults that dv/mutants/run.py applies to a copy of",
        "# the repository under build/mutants, never to the product. Rows are drawn by",
        "# dv/mutants/draw.py (shuf over the candidate lines, half in control logic, the",
        "# first operator of its fixed list that applies). A row leaves only if it does not",
        "# build or its line is gone; later draws only add rows.",
        "id\tunit\tfile\tline\tkind\told\tnew\ttestbench\ttest",
    ]
    # ids are never reused, so a row that left keeps its number
    next_id = max((int(r.split("\t")[0][1:]) for r in rows[1:]), default=0) + 1
    out = header + rows[1:] if rows else header
    for file, number, kind, old, new, raw in picked:
        unit, bench, test = owner[(file, number)]
        test = FILE_TESTS.get(file, test)
        old_text = raw.strip()
        new_text = old_text.replace(old, new, 1)
        out.append(f"m{next_id:02d}\t{unit}\t{file}\t{number}\t{kind}\t{old_text}\t{new_text}\t{bench}\t{test}")
        next_id += 1
    TABLE.write_text("\n".join(out) + "\n")
    print(f"{len(picked)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
