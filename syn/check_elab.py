#!/usr/bin/env python3
"""Check the outputs of syn/elab.tcl and print a short elaboration report."""
import json
import pathlib
import re
import sys

LATCH_TYPES = ("$dlatch", "$adlatch", "$dlatchsr", "$_DLATCH_", "$_DLATCHSR_")
FLOP_TYPES = ("$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$dffsr",
              "$dffsre", "$aldff", "$aldffe")
X_CONST = re.compile(r"\d+'[01xz]*x[01xz]*")


def fail(message):
    print(f"elab: FAIL: {message}")
    sys.exit(1)


def undriven(buffers_path):
    """Public signals that read_slang tied to a constant x because nothing drives them."""
    found = []
    cell_input = None
    for line in buffers_path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "cell":
            cell_input = None
        elif words[0] == "connect" and words[1] == "\\A":
            cell_input = " ".join(words[2:])
        elif words[0] == "connect" and words[1] == "\\Y":
            target = " ".join(words[2:])
            # names with $ are temporaries inside one process
            if cell_input and X_CONST.search(cell_input) and "$" not in target:
                found.append(target)
    return found


def main():
    out = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/elab")
    for name in ("stat.json", "check_hier.log", "check.log", "buffers.il"):
        if not (out / name).is_file():
            fail(f"{out / name} missing, elaboration did not finish")

    # hierarchical check first, then the flattened one
    for name in ("check_hier.log", "check.log"):
        check_text = (out / name).read_text()
        if "Found and reported 0 problems." not in check_text:
            for line in check_text.splitlines():
                if line.startswith("Warning:"):
                    print(f"elab: {line}")
            fail(f"check reported problems, see {out / name}")

    missing = undriven(out / "buffers.il")
    for name in missing:
        print(f"elab: undriven: {name}")
    if missing:
        fail(f"{len(missing)} undriven signals")

    stat = json.loads((out / "stat.json").read_text())
    modules = stat.get("modules", {})
    if len(modules) != 1:
        fail(f"expected one flattened module, found {len(modules)}")
    top_name, top = next(iter(modules.items()))
    by_type = top.get("num_cells_by_type")
    if by_type is None or "num_cells" not in top:
        fail("stat.json has no cell counts")

    latches = sum(n for t, n in by_type.items() if t.startswith(LATCH_TYPES))
    if latches:
        fail(f"{latches} latches")
    flops = sum(n for t, n in by_type.items() if t in FLOP_TYPES)
    blackboxes = {t: n for t, n in by_type.items() if not t.startswith("$")}

    print(f"elab: top {top_name.lstrip(chr(92))}")
    print(f"elab: {top['num_cells']} cells, {flops} flop cells, "
          f"{top.get('num_memories', 0)} flop arrays of {top.get('num_memory_bits', 0)} bits")
    for cell, count in sorted(blackboxes.items()):
        print(f"elab: {count:4d} x {cell}")
    print("elab: no latch, no combinational loop, no undriven or multiply driven net, "
          "checked per module and flattened")
    return 0


if __name__ == "__main__":
    sys.exit(main())
