#!/usr/bin/env python3
"""Cells per unit, macros per kind, repair buffers and slack per clock from make synth."""

import argparse
import re
import sys

MACRO = re.compile(r"^fake(regfile|ram)\w*$")
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)\w*_ASAP7_75t_\w+$")
SECTION = re.compile(r"^=== \\?(.+?) ===$")
COUNT = re.compile(r"^\s+(\d+)\s+(-|[\d.]+(?:E[+-]\d+)?)(\s+)(\S+)$")
AREA = re.compile(r"^\s+Chip area for (?:top )?module '\\?(.+?)':\s+([\d.]+)$")
SLACK = re.compile(r"^slack (WC|BC) (setup|hold) (\S+) (-?[\d.]+|none)$")
CROSSINGS = re.compile(r"^crossings (\d+) (\d+) (\d+)$")
TNS = re.compile(r"^tns (WC|BC) (setup|hold) (\S+) (-?[\d.]+) (\d+)$")
VIA = re.compile(r"^via (\d+) (\S+)$")
PATH = re.compile(r"^path (WC|BC) (setup|hold) (-?[\d.]+) (\d+) (\S+) (\S+) (\S+)$")
HOLD_AT = re.compile(r"^hold_at (WC|BC) (macros|outputs) (-?[\d.]+|none)$")
REPAIR = re.compile(r"^(\S+) repair (\d+) (\d+) (\d+) (\d+) (\d+) (\d+) (\d+) ([01])$")
WHOLE_SIZE = re.compile(r"^instances (\d+)$")
WHOLE_MEMORY = re.compile(r"^memory (WC|BC) ([\d.]+|unknown) (\d+) (\d+) (\S+)$")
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


def whole_timing(folder):
    """Prints the slack of the whole netlist, and returns why it fails, if it does."""
    instances = None
    memory = {}
    for line in read(f"{folder}/size"):
        match = WHOLE_SIZE.match(line)
        if match:
            instances = int(match.group(1))
            continue
        match = WHOLE_MEMORY.match(line)
        if match:
            memory[match.group(1)] = match.groups()[1:]
            continue
        fail(f"unparsed line in {folder}/size: {line}")
    if instances is None:
        fail(f"no instance count in {folder}/size")
    print(f"whole netlist, {instances} instances, one OpenSTA run per corner:")
    problems = []
    rows = []
    hold_at = {}
    timed = []
    for corner in ("WC", "BC"):
        if corner not in memory:
            problems.append(f"whole-netlist timing at {corner} did not run")
            continue
        peak, limit, status, elapsed = memory[corner]
        print(f"  {corner}: peak {peak} GB within a limit of {limit} GB, exit status {status}, "
              f"{elapsed}")
        if status != "0":
            problems.append(f"whole-netlist timing at {corner} failed with exit status {status}, "
                            f"peak {peak} GB within {limit} GB")
            continue
        lines = read(f"{folder}/bf_bridge_{corner}.rpt")
        if not lines or lines[-1] != "end":
            problems.append(f"whole-netlist report at {corner} is incomplete")
            continue
        slacks = {}
        totals = {}
        timed.append(corner)
        for line in lines[:-1]:
            match = SLACK.match(line)
            if match:
                slacks[match.groups()[:3]] = match.group(4)
                continue
            match = TNS.match(line)
            if match:
                totals[match.groups()[:3]] = (float(match.group(4)), int(match.group(5)))
                continue
            match = HOLD_AT.match(line)
            if match:
                hold_at[match.groups()[:2]] = match.group(3)
                continue
            if not (CROSSINGS.match(line) or PATH.match(line) or VIA.match(line)):
                fail(f"unparsed line in {folder}/bf_bridge_{corner}.rpt: {line}")
        if not slacks:
            problems.append(f"no slack in the whole-netlist report at {corner}")
        for key in sorted(slacks, key=lambda key: (key[1] != "setup", key[2])):
            if key not in totals:
                fail(f"no total negative slack for {' '.join(key)} of the whole netlist")
            rows.append((key, slacks[key], *totals[key]))
            if slacks[key] == "none":
                problems.append(f"{' '.join(key)} found no path")
            elif float(slacks[key]) < 0:
                problems.append(f"{' '.join(key)} slack {slacks[key]} ps")
    if rows:
        print(f"{'corner':<6} {'check':<6} {'clock':<17} {'worst slack ps':>14} {'TNS ps':>12} "
              f"{'failing':>8}")
        for (corner, check, clock), slack, total, failing in rows:
            print(f"{corner:<6} {check:<6} {clock:<17} {slack:>14} {total:>12.1f} {failing:>8}")
        print()
        print_hold_at(hold_at, timed)
    print()
    for problem in problems:
        print(f"whole netlist: {problem}")
    if problems:
        return f"{len(problems)} problems in the whole-netlist timing"
    return None


def print_hold_at(hold_at, corners=("WC", "BC")):
    """Worst hold slack at the register file inputs and at the outputs."""
    for corner in corners:
        for name, what in (("macros", "register file inputs"), ("outputs", "outputs")):
            value = hold_at.get((corner, name))
            if value is None:
                fail(f"no hold slack at the {what} at {corner}")
            shown = value if value == "none" else f"{float(value):.1f} ps"
            print(f"{corner} hold at the {what}: {shown}")


def print_unit(unit, parts, local, instances, flops, cells, macros, area):
    """Cells, macros and flops of one unit, every copy of its partitions counted."""
    for name, (count, _) in parts.items():
        if name not in instances or instances[name] > count:
            fail(f"partition {name} has {instances.get(name, 0)} instances in {unit}, "
                 f"the split found {count} in the design")
    print(f"{'partition':<26} {'in unit':>7} {'cells each':>10} {'macros each':>11} {'flops each':>10}")
    for name in parts:
        print(f"{name:<26} {instances[name]:>7} {local[name][0]:>10} {sum(local[name][1].values()):>11} "
              f"{flops[name]:>10}")
    print()
    total_flops = sum(instances[name] * flops[name] for name in parts)
    print(f"unit {unit}: {cells} standard cells, of which {total_flops} flops, "
          f"{sum(macros.values())} macros, {area:.0f} um2")
    for kind in sorted(macros):
        print(f"macros {kind}: {macros[kind]}")
    print("PASS synth unit")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--parts", required=True, help="partition list of the split step")
    parser.add_argument("--timing", nargs="+",
                        help="timing reports of syn/timing.tcl, every unit at WC and BC")
    parser.add_argument("--stats", required=True, help="flow reports folder with part_<name>")
    parser.add_argument("--units", required=True, help="unit list of the split step")
    parser.add_argument("--repair", nargs="+",
                        help="repair reports of syn/repair.tcl, one per unit")
    parser.add_argument("--whole", help="folder of the whole-netlist timing")
    parser.add_argument("--unit", help="module of the one unit whose partitions were synthesized")
    args = parser.parse_args()
    if args.unit is None and not (args.timing and args.repair and args.whole):
        fail("the report of the whole bridge needs its timing, repair and whole-netlist results")

    # Partitions: name, instances in the design, RTLIL lines, first instance
    parts = {}
    for line in read(args.parts):
        fields = line.split()
        if len(fields) != 4 or not fields[1].isdigit():
            fail(f"unparsed line in {args.parts}: {line}")
        parts[fields[0]] = (int(fields[1]), fields[3])
    if "bf_bridge" not in parts:
        fail(f"no top in {args.parts}")
    top = "bf_bridge"
    if args.unit is not None:
        below = [line.split()[2:] for line in read(args.units) if line.split()[1:2] == [args.unit]]
        if not below:
            fail(f"no unit {args.unit} in {args.units}")
        top = args.unit
        parts = {name: parts[name] for name in [args.unit] + below[0]}

    # Cells of each partition alone, then with the partitions below it
    local = {}
    flops = {}
    for name in parts:
        cells, types, area = parse_stat(f"{args.stats}/part_{name}/synth_stat.txt", name)
        macros = {kind: count for kind, count in types.items() if MACRO.match(kind)}
        boxes = {kind: count for kind, count in types.items() if kind in parts}
        local[name] = (cells - sum(macros.values()) - sum(boxes.values()), macros, boxes, area)
        flops[name] = sum(count for kind, count in types.items() if FLOP.match(kind))
    instances = {}

    def count_instances(name, copies):
        instances[name] = instances.get(name, 0) + copies
        for child, count in local[name][2].items():
            count_instances(child, copies * count)
    count_instances(top, 1)
    total = {}

    def roll_up(name):
        if name not in total:
            cells, macros, boxes, area = local[name]
            macros = dict(macros)
            for child, count in boxes.items():
                child_cells, child_macros, child_area = roll_up(child)
                cells += count * child_cells
                area += count * child_area
                for kind, number in child_macros.items():
                    macros[kind] = macros.get(kind, 0) + count * number
            total[name] = (cells, macros, area)
        return total[name]
    cells, macros, area = roll_up(top)
    if args.unit is not None:
        print_unit(args.unit, parts, local, instances, flops, cells, macros, area)
        return
    for name, (count, _) in parts.items():
        if instances.get(name) != count:
            fail(f"partition {name} has {instances[name]} instances, the split found {count}")

    print(f"{'partition':<22} {'instances':>9} {'cells each':>10} {'macros each':>11}  first instance")
    for name, (count, path) in parts.items():
        print(f"{name:<22} {count:>9} {local[name][0]:>10} {sum(local[name][1].values()):>11}  {path}")
    print()
    print(f"{'unit':<22} {'cells':>10} {'macros':>7} {'area um2':>10}")
    units = sorted(local["bf_bridge"][2], key=lambda unit: -total[unit][0])
    for unit in units:
        print(f"{unit:<22} {total[unit][0]:>10} {sum(total[unit][1].values()):>7} {total[unit][2]:>10.0f}")
    print(f"{'top glue':<22} {local['bf_bridge'][0]:>10} {sum(local['bf_bridge'][1].values()):>7} "
          f"{local['bf_bridge'][3]:>10.0f}")
    print(f"{'total':<22} {cells:>10} {sum(macros.values()):>7} {area:>10.0f}")
    print()
    for kind in sorted(macros):
        print(f"macros {kind}: {macros[kind]}")
    print()

    # Buffers of the electrical and hold repair, and the violations they left
    unit_names = [line.split()[0] for line in read(args.units) if line.strip()]
    repaired = {}
    for source in args.repair:
        lines = read(source)
        match = REPAIR.match(lines[0]) if len(lines) == 1 else None
        if not match:
            fail(f"unparsed repair report {source}")
        repaired[match.group(1)] = tuple(int(group) for group in match.groups()[1:])
    for unit in unit_names:
        if unit not in repaired:
            fail(f"no repair report for {unit}")
        for corner in ("WC", "BC"):
            if not any(source.endswith(f"/{unit}_{corner}.rpt") for source in args.timing):
                fail(f"no timing report for {unit} at {corner}")
    print("repair buffers per unit, and the slew, capacitance, fanout and hold violations left:")
    print(f"{'unit':<22} {'instances':>10} {'buffers':>8} {'hold':>7} {'slew':>5} {'cap':>5} "
          f"{'fanout':>6} {'hold left':>9}")
    left = 0
    hold_left = 0
    stopped = []
    for unit in unit_names:
        before, trees, after, slew, cap, fanout, hold, halted = repaired[unit]
        left += slew + cap + fanout
        hold_left += hold
        if halted:
            stopped.append(unit)
        print(f"{unit:<22} {before:>10} {trees - before:>8} {after - trees:>7} {slew:>5} {cap:>5} "
              f"{fanout:>6} {hold:>9}{'  stopped' if halted else ''}")
    print(f"{'total':<22} {sum(entry[0] for entry in repaired.values()):>10} "
          f"{sum(entry[1] - entry[0] for entry in repaired.values()):>8} "
          f"{sum(entry[2] - entry[1] for entry in repaired.values()):>7}")
    print()

    # Slack per clock and the worst paths, over the timing runs of all units
    worst = {}
    totals = {}
    paths = []
    crossings = {}
    hold_at = {}
    for source in args.timing:
        lines = read(source)
        if not lines or lines[-1] != "end":
            fail(f"{source} is incomplete")
        found = None
        path = None
        for line in lines[:-1]:
            match = CROSSINGS.match(line)
            if match:
                found = tuple(int(group) for group in match.groups())
                continue
            match = SLACK.match(line)
            if match:
                corner, check, clock, value = match.groups()
                key = (corner, check, clock)
                if value != "none" and (worst.get(key) is None or float(value) < worst[key]):
                    worst[key] = float(value)
                else:
                    worst.setdefault(key, None)
                continue
            match = TNS.match(line)
            if match:
                key = match.groups()[:3]
                total, failing = totals.get(key, (0.0, 0))
                totals[key] = (total + float(match.group(4)), failing + int(match.group(5)))
                continue
            match = PATH.match(line)
            if match:
                path = list(match.groups()) + [[]]
                paths.append(path)
                continue
            match = VIA.match(line)
            if match and path is not None:
                path[-1].append(match.group(2))
                continue
            match = HOLD_AT.match(line)
            if match:
                key, value = match.groups()[:2], match.group(3)
                if value != "none" and (hold_at.get(key, "none") == "none" or
                                        float(value) < float(hold_at[key])):
                    hold_at[key] = value
                else:
                    hold_at.setdefault(key, value)
                continue
            fail(f"unparsed line in {source}: {line}")
        if found is None or not worst:
            fail(f"no crossing count or no slack in {source}")
        corner = next(line.split()[1] for line in lines if line.startswith("slack "))
        crossings[corner] = tuple(map(sum, zip(found, crossings.get(corner, (0, 0, 0)))))
    for corner in ("WC", "BC"):
        if corner not in crossings or 0 in crossings[corner]:
            fail(f"the SDC found no synchronizer inputs, FIFO storage or held words at {corner}")
    print(f"crossing exceptions: {crossings['WC'][0]} synchronizer input flops, "
          f"{crossings['WC'][1]} FIFO storage flops, {crossings['WC'][2]} held word flops")
    print()

    negative = []
    missing = 0
    print(f"{'corner':<6} {'check':<6} {'clock':<17} {'worst slack ps':>14} {'TNS ps':>12} "
          f"{'failing':>8}")
    for key in sorted(worst, key=lambda key: (key[0] != "WC", key[1], key[2])):
        corner, check, clock = key
        total, failing = totals.get(key, (None, None))
        if total is None:
            fail(f"no total negative slack for {corner} {check} {clock}")
        value = worst[key]
        if value is None:
            missing += 1
        elif value < 0:
            negative.append(f"{corner} {check} {clock} {value}")
        shown = "none" if value is None else f"{value:.1f}"
        print(f"{corner:<6} {check:<6} {clock:<17} {shown:>14} {total:>12.1f} {failing:>8}")
    print()
    print("units:")
    print_hold_at(hold_at)
    print()
    for corner, check in (("WC", "setup"), ("BC", "hold")):
        selected = sorted((path for path in paths if path[:2] == [corner, check]),
                          key=lambda path: float(path[2]))[:20]
        if not selected:
            fail(f"no {check} paths at {corner}")
        print(f"twenty worst {check} paths at {corner} (slack ps, levels, clock, start -> end):")
        for path in selected:
            print(f"  {float(path[2]):8.1f} {int(path[3]):4d}  {path[6]:<16} {path[4]} -> {path[5]}")
            if check == "setup":
                print(f"{'':33}via {' '.join(path[7]) or '-'}")
        print()

    whole_failed = whole_timing(args.whole)

    if missing:
        fail(f"{missing} clock and corner checks found no path")
    if whole_failed:
        fail(whole_failed)
    if left:
        fail(f"{left} slew, capacitance or fanout violations left after the repair")
    if stopped:
        fail(f"hold repair stopped with an error in {', '.join(stopped)}")
    if hold_left:
        fail(f"{hold_left} hold violations left after the repair")
    if negative:
        fail(f"{len(negative)} clock and corner checks with negative slack")
    print("PASS synth")


if __name__ == "__main__":
    main()
