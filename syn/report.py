#!/usr/bin/env python3
"""Cells per unit, macros per kind and slack per clock from make synth."""

import argparse
import re
import sys

MACRO = re.compile(r"^fake(regfile|ram)\w*$")
SECTION = re.compile(r"^=== \\?(.+?) ===$")
COUNT = re.compile(r"^\s+(\d+)\s+(-|[\d.]+(?:E[+-]\d+)?)(\s+)(\S+)$")
AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\?(.+?)':\s+([\d.]+)$")
SLACK = re.compile(r"^slack (WC|BC) (setup|hold) (\S+) (-?[\d.]+|none)$")
CROSSINGS = re.compile(r"^crossings (\d+) (\d+)$")
PATH = re.compile(r"^path (WC|BC) (setup|hold) (-?[\d.]+) (\d+) (\S+) (\S+) (\S+)$")
CATEGORIES = {"wires", "wire", "bits", "public", "ports", "port", "memories", "memory",
              "processes", "cells", "submodules"}


def fail(reason):
    print(f"FAIL synth: {reason}")
    sys.exit(1)


def read(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        fail(f"cannot read {path} ({error.strerror})")


def parse_stat(path, module):
    """Local cell count, cell types and area of one module's section."""
    cells = None
    types = {}
    area = None
    section = None
    for line in read(path):
        match = SECTION.match(line)
        if match:
            section = match.group(1)
            continue
        if section != module:
            continue
        match = AREA.match(line)
        if match:
            area = float(match.group(2))
            continue
        match = COUNT.match(line)
        if not match:
            continue
        count, name, indent = int(match.group(1)), match.group(4), len(match.group(3))
        if name == "cells":
            cells = count
        elif indent > 1 and name not in CATEGORIES:
            types[name] = count
    if cells is None or area is None:
        fail(f"no cell count or area for {module} in {path}")
    return cells, types, area


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--parts", required=True, help="partition list of the split step")
    parser.add_argument("--timing", required=True, help="timing report of syn/timing.tcl")
    parser.add_argument("stats", nargs="+", help="synth_stat.txt of each partition and the top")
    args = parser.parse_args()

    # Partitions, in the order of the stat files, then the top glue
    parts = []
    for line in read(args.parts):
        fields = line.split()
        if len(fields) != 2:
            fail(f"unparsed line in {args.parts}: {line}")
        parts.append(tuple(fields))
    parts.append(("bf_bridge", "top"))
    if len(parts) != len(args.stats):
        fail(f"{len(parts)} partitions but {len(args.stats)} statistics files")
    names = {name for name, _ in parts}

    # Cells and macros
    macro_kinds = {}
    total_cells = total_macros = 0
    total_area = 0.0
    print(f"{'partition':<22} {'instance':<15} {'cells':>9} {'macros':>7} {'area um2':>10}")
    for (name, path), stat in zip(parts, args.stats):
        cells, types, area = parse_stat(stat, name)
        macros = 0
        boxes = 0
        for kind, count in types.items():
            if MACRO.match(kind):
                macros += count
                macro_kinds[kind] = macro_kinds.get(kind, 0) + count
            elif kind in names:
                boxes += count
        cells -= macros + boxes
        total_cells += cells
        total_macros += macros
        total_area += area
        print(f"{name:<22} {path:<15} {cells:>9} {macros:>7} {area:>10.0f}")
    print(f"{'total':<22} {'':<15} {total_cells:>9} {total_macros:>7} {total_area:>10.0f}")
    print()
    for kind in sorted(macro_kinds):
        print(f"macros {kind}: {macro_kinds[kind]}")
    print()

    # Slack per clock and the worst paths
    lines = read(args.timing)
    if not lines or lines[-1] != "end":
        fail(f"{args.timing} is incomplete")
    slacks = []
    paths = []
    crossings = None
    for line in lines[:-1]:
        match = CROSSINGS.match(line)
        if match:
            crossings = tuple(int(group) for group in match.groups())
            continue
        match = SLACK.match(line)
        if match:
            slacks.append(match.groups())
            continue
        match = PATH.match(line)
        if match:
            paths.append(match.groups())
            continue
        fail(f"unparsed line in {args.timing}: {line}")
    if not slacks:
        fail(f"no slack lines in {args.timing}")
    if crossings is None or 0 in crossings:
        fail(f"the SDC found no synchronizer inputs or no FIFO storage ({args.timing})")
    print(f"crossing exceptions: {crossings[0]} synchronizer input flops, "
          f"{crossings[1]} FIFO storage flops")
    print()

    negative = []
    missing = 0
    print(f"{'corner':<6} {'check':<6} {'clock':<17} {'worst slack ps':>14}")
    for corner, check, clock, value in slacks:
        if value == "none":
            missing += 1
        elif float(value) < 0:
            negative.append(f"{corner} {check} {clock} {value}")
        print(f"{corner:<6} {check:<6} {clock:<17} {value:>14}")
    print()
    for corner, check in (("WC", "setup"), ("BC", "hold")):
        selected = [path for path in paths if path[:2] == (corner, check)]
        if not selected:
            fail(f"no {check} paths at {corner} in {args.timing}")
        print(f"twenty worst {check} paths at {corner} (slack ps, levels, clock, start -> end):")
        for path in selected:
            print(f"  {float(path[2]):8.1f} {int(path[3]):4d}  {path[6]:<16} {path[4]} -> {path[5]}")
        print()

    if missing:
        fail(f"{missing} clock and corner checks found no path")
    if negative:
        fail(f"{len(negative)} clock and corner checks with negative slack")
    print("PASS synth")


if __name__ == "__main__":
    main()
