#!/usr/bin/env python3
"""Summarize the synthesis and layout reports of one flow run.

Every line of the parsed reports must match a known form, and every expected
section must be present, or the script exits with an error.
"""
import argparse
import collections
import json
import pathlib
import re
import sys


class ReportError(Exception):
    pass


# YOSYS STAT
STAT_HEADER = re.compile(r"^\s*(\+-+Local Count, excluding submodules\.|\|\s+\+-Local Area, excluding submodules\.|\|\s+\|\s*)$")
STAT_NOTE = re.compile(r"^(Found gzip magic in file `\S+', decompressing using zlib\.|\d+(\.\d+)*\. Printing statistics\.)$")
STAT_MODULE = re.compile(r"^=== (\S+) ===$")
STAT_TOTAL = re.compile(r"^\s*(\d+)\s+(\S+)\s+(wires|wire bits|public wires|public wire bits|ports|port bits|memories|memory bits|processes|cells)$")
STAT_CELL = re.compile(r"^\s*(\d+)\s+(\S+)\s+(\S+)$")
STAT_CHIP = re.compile(r"^\s*Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)$")
STAT_SEQ = re.compile(r"^\s*of which used for sequential elements: ([0-9.]+) \(([0-9.]+)%\)$")
STAT_UNKNOWN = re.compile(r"^\s*Area for cell type (\S+) is unknown!$")


def parse_stat(path):
    modules = {}
    module = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path}:{number}"
        if not line.strip() or STAT_HEADER.match(line) or STAT_NOTE.match(line):
            continue
        match = STAT_MODULE.match(line)
        if match:
            module = {"cells": None, "types": {}, "area": None, "sequential": None}
            modules[match.group(1).lstrip("\\")] = module
            continue
        if module is None:
            raise ReportError(f"{where}: line before the first module: {line!r}")
        match = STAT_UNKNOWN.match(line)
        if match:
            raise ReportError(f"{where}: unmapped cell type {match.group(1)}")
        match = STAT_TOTAL.match(line)
        if match:
            if match.group(3) == "cells":
                module["cells"] = int(match.group(1))
            continue
        match = STAT_CHIP.match(line)
        if match:
            module["area"] = float(match.group(2))
            continue
        match = STAT_SEQ.match(line)
        if match:
            module["sequential"] = float(match.group(1))
            continue
        match = STAT_CELL.match(line)
        if match:
            area = None if match.group(2) == "-" else float(match.group(2))
            module["types"][match.group(3)] = (int(match.group(1)), area)
            continue
        raise ReportError(f"{where}: line not understood: {line!r}")
    if not modules:
        raise ReportError(f"{path}: no module statistics")
    for name, module in modules.items():
        for key in ("cells", "area"):
            if module[key] is None:
                raise ReportError(f"{path}: module {name} has no {key} line")
    return modules


# INFERRED MEMORIES
FLOP_LIMIT = 4096


def parse_memories(path):
    """Arrays that synthesis turned into flops, largest first."""
    design = json.loads(path.read_text())
    arrays = []
    for module in design["modules"].values():
        for name, cell in module.get("cells", {}).items():
            if not cell["type"].startswith("$mem"):
                continue
            size, width = (int(cell["parameters"][key], 2) for key in ("SIZE", "WIDTH"))
            source = cell.get("attributes", {}).get("src", "")
            arrays.append((size * width, size, width, name, source))
    return sorted(arrays, reverse=True)


# OPENSTA REPORTS
SECTION = re.compile(r"^== (\S+)(?: (\S+))?(?: (\S+))?$")
DESIGN = re.compile(r"^design (\S+) stage (\S+)$")
NO_PATHS = re.compile(r"^No paths found\.$")
RULE = re.compile(r"^-+$")
GROUP = re.compile(r"^(max_delay/setup|min_delay/hold) group (\S+)$")
END_HEADER = re.compile(r"^\s*(Required Actual|Endpoint\s+Delay\s+Delay\s+Slack)$")
END_ROW = re.compile(r"^(\S+) \((.*?)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((VIOLATED|MET)\)$")
SUMMARY_HEADER = re.compile(r"^Startpoint\s+Endpoint\s+Slack$")
SUMMARY_ROW = re.compile(r"^(\S+) \((.*?)\)\s+(\S+) \((.*?)\)\s+(-?[\d.]+)$")
PATH_POINT = re.compile(r"^(Startpoint|Endpoint): (\S+) \((.*)\)$")
PATH_FIELD = re.compile(r"^(Path Group|Path Type|Corner|Scene): (\S+)$")
PATH_HEADER = re.compile(r"^\s*Delay\s+Time\s+Description$")
PATH_TWO = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+\s+\S.*$")
PATH_ONE = re.compile(r"^\s*-?[\d.]+\s+\S.*$")
PATH_SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \((VIOLATED|MET)\)$")
SETUP_WARNING = re.compile(r"^Warning: There (?:is|are) \d+ .*\.$")
SETUP_ITEM = re.compile(r"^\s+\S+.*$")
ROUTED = re.compile(r"^routed ([01])$")
SIZE = re.compile(r"^(cells|macros) (\d+) area ([0-9.]+)$")
DRC_TYPE = re.compile(r"^violation type: (.+)$")
DRC_DETAIL = re.compile(r"^\s+(srcs:.*|bbox = .*)$")

CHECKS = (("max", "WC"), ("max", "BC"), ("min", "WC"), ("min", "BC"))
KINDS = ("worst", "failing", "paths")


def split_sections(path):
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"{path}: empty report")
    design = DESIGN.match(lines[0])
    if not design:
        raise ReportError(f"{path}:1: no design line: {lines[0]!r}")
    sections = collections.OrderedDict()
    current = None
    for number, line in enumerate(lines[1:], 2):
        match = SECTION.match(line)
        if match:
            current = " ".join(word for word in match.groups() if word)
            if current in sections:
                raise ReportError(f"{path}:{number}: section {current} twice")
            sections[current] = []
            continue
        if current is None:
            raise ReportError(f"{path}:{number}: line outside a section: {line!r}")
        sections[current].append((f"{path}:{number}", line))
    expected = [f"{check} {scene} {kind}" for check, scene in CHECKS for kind in KINDS]
    expected += ["setup", "end"]
    if design.group(2) != "synth":
        expected += ["route", "size"]
    missing = [name for name in expected if name not in sections]
    if missing:
        raise ReportError(f"{path}: missing sections: {', '.join(missing)}")
    if sections["end"]:
        raise ReportError(f"{path}: text after the end marker")
    return (design.group(1), design.group(2)), sections


def parse_worst(lines):
    rows = []
    for where, line in lines:
        if not line.strip() or RULE.match(line) or GROUP.match(line) or END_HEADER.match(line):
            continue
        if NO_PATHS.match(line):
            continue
        match = END_ROW.match(line)
        if match:
            rows.append({"end": match.group(1), "slack": float(match.group(5))})
            continue
        raise ReportError(f"{where}: line not understood: {line!r}")
    return min((row["slack"] for row in rows), default=None)


def parse_failing(lines):
    rows = []
    for where, line in lines:
        if not line.strip() or RULE.match(line) or SUMMARY_HEADER.match(line) or NO_PATHS.match(line):
            continue
        match = SUMMARY_ROW.match(line)
        if match:
            slack = float(match.group(5))
            # one decimal is printed, so a slack just below zero reads 0.0
            if slack > 0:
                raise ReportError(f"{where}: listed as failing with slack {slack}")
            rows.append({"start": match.group(1), "end": match.group(3), "slack": slack})
            continue
        raise ReportError(f"{where}: line not understood: {line!r}")
    return rows


def parse_paths(lines):
    paths = []
    for where, line in lines:
        if not line.strip() or RULE.match(line) or PATH_HEADER.match(line) or NO_PATHS.match(line):
            continue
        match = PATH_POINT.match(line)
        if match:
            if match.group(1) == "Startpoint":
                paths.append({"start": match.group(2), "end": None, "slack": None})
            else:
                paths[-1]["end"] = match.group(2)
            continue
        if PATH_FIELD.match(line):
            continue
        match = PATH_SLACK.match(line)
        if match:
            paths[-1]["slack"] = float(match.group(1))
            continue
        if PATH_TWO.match(line) or PATH_ONE.match(line):
            continue
        raise ReportError(f"{where}: line not understood: {line!r}")
    for path in paths:
        if path["end"] is None or path["slack"] is None:
            raise ReportError(f"path from {path['start']} has no endpoint or slack")
    return paths


def parse_setup(lines):
    findings = []
    for where, line in lines:
        if not line.strip():
            continue
        if SETUP_WARNING.match(line) or SETUP_ITEM.match(line):
            findings.append(line.strip())
            continue
        raise ReportError(f"{where}: line not understood: {line!r}")
    return findings


def parse_route(lines):
    values = []
    for where, line in lines:
        match = ROUTED.match(line)
        if not match:
            raise ReportError(f"{where}: line not understood: {line!r}")
        values.append(match.group(1) == "1")
    if len(values) != 1:
        raise ReportError("route section must hold exactly one line")
    return values[0]


def parse_size(lines):
    values = {}
    for where, line in lines:
        match = SIZE.match(line)
        if not match or match.group(1) in values:
            raise ReportError(f"{where}: line not understood: {line!r}")
        values[match.group(1)] = (int(match.group(2)), float(match.group(3)))
    if set(values) != {"cells", "macros"}:
        raise ReportError("size section must hold a cells and a macros line")
    return values


def count_drc(path):
    if not path.exists():
        raise ReportError(f"{path}: router DRC report missing")
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_TYPE.match(line):
            violations += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: line not understood: {line!r}")
    return violations


def parse_timing(path):
    (design, stage), sections = split_sections(path)
    timing = {"design": design, "stage": stage, "checks": {}}
    for check, scene in CHECKS:
        worst = parse_worst(sections[f"{check} {scene} worst"])
        failing = parse_failing(sections[f"{check} {scene} failing"])
        paths = parse_paths(sections[f"{check} {scene} paths"])
        if worst is not None and worst != 0 and (worst < 0) != bool(failing):
            raise ReportError(f"{path}: {check} {scene} worst slack {worst} disagrees with the failing list")
        timing["checks"][(check, scene)] = {"worst": worst, "failing": failing, "paths": paths}
    timing["setup"] = parse_setup(sections["setup"])
    timing["routed"] = parse_route(sections["route"]) if stage != "synth" else None
    timing["size"] = parse_size(sections["size"]) if stage != "synth" else None
    return timing


# SUMMARY
def unit_of(name):
    """Instance path of a flat netlist pin, at most three levels deep."""
    if "/" not in name:
        return "(ports)"
    parts = name.lstrip("\\").rsplit("/", 1)[0].split(".")[:-1]
    return ".".join(parts[:3]) if parts else "(top)"


def print_timing(timing, limit):
    for (check, scene), result in timing["checks"].items():
        name = "setup" if check == "max" else "hold"
        worst = "no paths" if result["worst"] is None else f"{result['worst']:.1f} ps"
        print(f"{name} at {scene}: worst slack {worst}, {len(result['failing'])} failing endpoints")
        pairs = collections.OrderedDict()
        for row in result["failing"]:
            key = (unit_of(row["start"]), unit_of(row["end"]))
            entry = pairs.setdefault(key, {"count": 0, "worst": row})
            entry["count"] += 1
            if row["slack"] < entry["worst"]["slack"]:
                entry["worst"] = row
        if pairs:
            print(f"  failing endpoints by start and end unit ({name}, {scene}):")
            for (start, end), entry in sorted(pairs.items(), key=lambda item: item[1]["worst"]["slack"]):
                row = entry["worst"]
                print(f"    {start} -> {end}: {entry['count']} endpoints, worst {row['slack']:.1f} ps,"
                      f" {row['start']} -> {row['end']}")
        if result["failing"]:
            print(f"  worst {min(limit, len(result['failing']))} failing paths:")
            for row in sorted(result["failing"], key=lambda row: row["slack"])[:limit]:
                print(f"    {row['slack']:8.1f}  {row['start']} -> {row['end']}")
    for finding in timing["setup"]:
        print(f"check_setup: {finding}")


def synth(args):
    modules = parse_stat(args.stat)
    timing = parse_timing(args.timing)
    top = modules.get(timing["design"])
    if top is None:
        raise ReportError(f"{args.stat}: no statistics for {timing['design']}")
    print(f"design {timing['design']}: {top['cells']} cells, area {top['area']:.1f} um^2", end="")
    if top["sequential"] is not None:
        print(f" ({top['sequential']:.1f} um^2 sequential)")
    else:
        print()
    macros = {name: count for name, (count, _) in top["types"].items() if name.startswith("fake")}
    for name, count in sorted(macros.items()):
        print(f"macro {name}: {count}")
    for name, (count, _) in top["types"].items():
        if name.startswith("$"):
            raise ReportError(f"{args.stat}: unmapped cell type {name}")
    for bits, size, width, name, source in parse_memories(args.memories):
        if bits > FLOP_LIMIT:
            print(f"array over {FLOP_LIMIT} bits in flops: {name} ({size} x {width}, {source})")
    print_timing(timing, args.limit)
    return 0


def pnr(args):
    modules = parse_stat(args.stat)
    timing = parse_timing(args.timing)
    violations = count_drc(args.drc)
    top = modules.get(timing["design"])
    if top is None:
        raise ReportError(f"{args.stat}: no statistics for {timing['design']}")
    (cells, cell_area), (macros, macro_area) = timing["size"]["cells"], timing["size"]["macros"]
    print(f"design {timing['design']}: {top['cells']} cells after synthesis, {cells} cells and"
          f" {macros} macros after layout, area {cell_area:.1f} um^2 in cells and {macro_area:.1f} um^2 in macros")
    print(f"design {timing['design']}: {violations} router DRC violations,"
          f" {'all nets routed' if timing['routed'] else 'unrouted nets'}")
    print_timing(timing, args.limit)

    # Unconstrained endpoints, unclocked flops and every other check_setup
    # finding fail the layout, because their paths are not timed.
    failed = violations > 0 or not timing["routed"] or bool(timing["setup"])
    for result in timing["checks"].values():
        failed |= result["worst"] is None or result["worst"] < 0 or bool(result["failing"])
    print(f"design {timing['design']}: {'FAIL' if failed else 'pass'}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="mode", required=True)
    synth_parser = sub.add_parser("synth")
    synth_parser.add_argument("--stat", type=pathlib.Path, required=True)
    synth_parser.add_argument("--timing", type=pathlib.Path, required=True)
    synth_parser.add_argument("--memories", type=pathlib.Path, required=True)
    synth_parser.add_argument("--limit", type=int, default=20)
    pnr_parser = sub.add_parser("pnr")
    pnr_parser.add_argument("--stat", type=pathlib.Path, required=True)
    pnr_parser.add_argument("--timing", type=pathlib.Path, required=True)
    pnr_parser.add_argument("--drc", type=pathlib.Path, required=True)
    pnr_parser.add_argument("--limit", type=int, default=20)
    args = parser.parse_args()
    try:
        return synth(args) if args.mode == "synth" else pnr(args)
    except (ReportError, OSError, KeyError, ValueError) as error:
        print(f"report_synth: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
