#!/usr/bin/env python3
"""Per-unit cells, flops and flop-array bits from the two stat files of syn/size.tcl."""
import argparse
import json
import pathlib
import sys

FLOP_MARK = "DFF"
LATCH_MARK = "DLATCH"


def fail(message):
    print(f"size: FAIL: {message}")
    sys.exit(1)


def load(path):
    if not path.is_file():
        fail(f"{path} missing, the Yosys run did not finish")
    modules = json.loads(path.read_text()).get("modules")
    if not modules:
        fail(f"{path} has no modules")
    return {name.lstrip("\\"): body for name, body in modules.items()}


def own_counts(body, modules):
    """Cells, flop bits and array bits of one module without its submodules."""
    by_type = body.get("num_cells_by_type")
    if by_type is None:
        fail("stat output has no num_cells_by_type")
    cells = flops = latches = 0
    children = {}
    for cell, count in by_type.items():
        name = cell.lstrip("\\")
        if name in modules:
            children[name] = count
        elif cell.startswith("$_"):
            cells += count
            if FLOP_MARK in cell:
                flops += count
            if LATCH_MARK in cell:
                latches += count
        else:
            # macros, the ICG cell and coarse cells left after synthesis
            cells += count
    return cells, flops, latches, body.get("num_memory_bits", 0), children


def totals(name, modules, cache):
    if name not in cache:
        cells, flops, latches, bits, children = own_counts(modules[name], modules)
        for child, count in children.items():
            sub = totals(child, modules, cache)
            cells += count * sub[0]
            flops += count * sub[1]
            latches += count * sub[2]
            bits += count * sub[3]
        cache[name] = (cells, flops, latches, bits)
    return cache[name]


def base_name(module):
    # read_slang names a parameterized copy after its instance path
    return module.split("$")[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", nargs="?", default="build/size")
    parser.add_argument("--top", default="sfx_duo")
    parser.add_argument("--unit-parent", default="sfx_bridge")
    args = parser.parse_args()
    out = pathlib.Path(args.out)

    gates = load(out / "gates.json")
    arrays = load(out / "arrays.json")
    gate_cache = {}
    array_cache = {}

    def find(modules, base):
        names = [m for m in modules if base_name(m) == base]
        if len(names) != 1:
            fail(f"expected one module {base}, found {names}")
        return names[0]

    top = find(gates, args.top)
    parent = find(gates, args.unit_parent)
    array_parent = find(arrays, args.unit_parent)

    rows = []
    _, _, _, _, children = own_counts(gates[parent], gates)
    _, _, _, _, array_children = own_counts(arrays[array_parent], arrays)
    array_by_base = {}
    for child, count in array_children.items():
        bits = totals(child, arrays, array_cache)[3] * count
        array_by_base[base_name(child)] = array_by_base.get(base_name(child), 0) + bits
    units = {}
    for child, count in children.items():
        cells, flops, latches, _ = totals(child, gates, gate_cache)
        unit = units.setdefault(base_name(child), [0, 0, 0, 0])
        unit[0] += count
        unit[1] += count * cells
        unit[2] += count * flops
        unit[3] += count * latches
    for unit, (count, cells, flops, latches) in units.items():
        if latches:
            fail(f"{unit}: {latches} latches")
        rows.append((unit, count, cells, flops, array_by_base.get(unit, 0)))

    own = own_counts(gates[parent], gates)
    rows.append((f"{args.unit_parent} glue", 1, own[0], own[1], own_counts(arrays[array_parent], arrays)[3]))
    top_total = totals(top, gates, gate_cache)
    array_total = totals(find(arrays, args.top), arrays, array_cache)[3]
    rows.sort(key=lambda row: -row[2])

    print(f"{'unit':28s} {'inst':>4s} {'cells':>9s} {'flops':>8s} {'array bits':>10s}")
    for unit, count, cells, flops, bits in rows:
        print(f"{unit:28s} {count:4d} {cells:9d} {flops:8d} {bits:10d}")
    print(f"{args.top + ' total':28s} {'':4s} {top_total[0]:9d} {top_total[1]:8d} {array_total:10d}")

    # SUBUNITS
    print()
    print(f"{'unit / subunit':44s} {'inst':>4s} {'cells':>9s} {'flops':>8s} {'array bits':>10s}")
    array_names = {base_name(m): m for m in arrays}
    for child in sorted(children, key=lambda c: -totals(c, gates, gate_cache)[0]):
        _, _, _, _, grandchildren = own_counts(gates[child], gates)
        own = own_counts(gates[child], gates)
        array_child = next((m for m in arrays if m == child), None)
        own_bits = own_counts(arrays[array_child], arrays)[3] if array_child else 0
        print(f"{base_name(child):44s} {'':4s} {own[0]:9d} {own[1]:8d} {own_bits:10d}  (own logic)")
        grouped = {}
        for grand, count in grandchildren.items():
            cells, flops, _, _ = totals(grand, gates, gate_cache)
            bits = totals(grand, arrays, array_cache)[3] if grand in arrays else 0
            row = grouped.setdefault(base_name(grand), [0, 0, 0, 0])
            row[0] += count
            row[1] += count * cells
            row[2] += count * flops
            row[3] += count * bits
        for grand, (count, cells, flops, bits) in sorted(grouped.items(), key=lambda item: -item[1][1]):
            label = base_name(child) + "/" + grand
            print(f"{label:44s} {count:4d} {cells:9d} {flops:8d} {bits:10d}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
