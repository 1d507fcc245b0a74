#!/usr/bin/env python3
"""Size, routing and slack of every block from make pnr."""

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
MAX_CELLS = 40000
FIGURE = re.compile(r"^(cells|macros|unrouted) (\d+)$")
AREA = re.compile(r"^(area|core|utilization) ([\d.]+)$")
SLACK = re.compile(r"^slack (WC|BC) (setup|hold) (\S+) (-?[\d.]+|none) (\d+)$")
MACRO_HOLD = re.compile(r"^macro_hold (WC|BC) (-?[\d.]+|none)$")
VIOLATION = re.compile(r"^\s*violation type:")
VIOLATION_DETAIL = re.compile(r"^\s*(srcs:|bbox|congestion information:|comment:)")
ROUTER_COUNT = re.compile(r"Number of violations = (\d+)\.")


def read(path, problems):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as error:
        problems.append(f"cannot read {path} ({error.strerror})")
        return None


def block_figures(folder, block):
    """Figures of one block and the reasons it fails."""
    problems = []
    figures = {}
    slacks = {}
    macro_hold = {}
    lines = read(os.path.join(folder, "signoff.rpt"), problems)
    if lines is not None:
        if not lines or lines[-1] != "end":
            problems.append("signoff report is incomplete")
        for line in lines[:-1]:
            match = FIGURE.match(line) or AREA.match(line)
            if match:
                figures[match.group(1)] = float(match.group(2))
                continue
            match = SLACK.match(line)
            if match:
                corner, check, clock, slack, failing = match.groups()
                slacks[(corner, check, clock)] = (None if slack == "none" else float(slack),
                                                  int(failing))
                continue
            match = MACRO_HOLD.match(line)
            if match:
                macro_hold[match.group(1)] = None if match.group(2) == "none" else float(match.group(2))
                continue
            problems.append(f"unparsed line in signoff report: {line}")

    # The router writes its last iteration's violations, one entry each
    drc = read(os.path.join(folder, "reports", "asap7", block, "base", "5_route_drc.rpt"),
               problems)
    if drc is not None:
        figures["drc"] = sum(1 for line in drc if VIOLATION.match(line))
        for line in drc:
            if line.strip() and not VIOLATION.match(line) and not VIOLATION_DETAIL.match(line):
                problems.append(f"unparsed line in DRC report: {line.strip()}")
                break

    # The router's own count after its last iteration, which the report must agree with
    route_log = read(os.path.join(folder, "logs", "asap7", block, "base", "5_2_route.log"),
                     problems)
    if route_log is not None:
        counts = [int(match.group(1)) for match in map(ROUTER_COUNT.search, route_log) if match]
        if not counts:
            problems.append("no violation count in the detailed route log")
        elif "drc" in figures and counts[-1] != figures["drc"]:
            problems.append(f"router counts {counts[-1]} violations, its DRC report "
                            f"{figures['drc']:.0f}")

    for name in ("cells", "macros", "area", "core", "utilization", "unrouted", "drc"):
        if name not in figures and lines is not None:
            problems.append(f"no {name} figure")
    if figures.get("cells", 0) > MAX_CELLS:
        problems.append(f"{figures['cells']:.0f} cells, more than {MAX_CELLS}")
    if figures.get("unrouted", 0) > 0:
        problems.append(f"{figures['unrouted']:.0f} unrouted nets")
    if figures.get("drc", 0) > 0:
        problems.append(f"{figures['drc']:.0f} DRC violations")

    # Macro inputs have hold checks whenever the block has macros
    for corner in CORNERS:
        if lines is None:
            break
        if corner not in macro_hold:
            problems.append(f"no macro hold figure at {corner}")
        elif macro_hold[corner] is None and figures.get("macros", 0) > 0:
            problems.append(f"no hold check at a macro input at {corner}")
        elif macro_hold[corner] is not None and macro_hold[corner] < 0:
            problems.append(f"macro input hold slack {macro_hold[corner]:.1f} ps at {corner}")
    held = [value for value in macro_hold.values() if value is not None]
    figures["macro_hold"] = min(held) if held else None

    # Worst slack per corner and check, over the clocks
    worst = {}
    clocks = sorted({clock for _, _, clock in slacks})
    for corner in CORNERS:
        for check in CHECKS:
            values = []
            for clock in clocks:
                entry = slacks.get((corner, check, clock))
                if entry is None:
                    problems.append(f"no {check} figure of {clock} at {corner}")
                    continue
                slack, failing = entry
                if slack is None:
                    problems.append(f"{clock} has no timed {check} path at {corner}")
                    continue
                values.append(slack)
                if slack < 0 or failing:
                    problems.append(f"{check} slack {slack:.1f} ps of {clock} at {corner}, "
                                    f"{failing} failing endpoints")
            if lines is not None and not clocks:
                problems.append(f"no {check} figure at {corner}")
            worst[(corner, check)] = min(values) if values else None
    return figures, worst, problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, help="layout folder of make pnr")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    columns = ["block", "cells", "macros", "area um2", "util %"]
    columns += [f"{check} {corner}" for corner in CORNERS for check in CHECKS]
    columns += ["macro hold", "DRC", "unrouted"]
    print(" ".join(f"{name:>12}" for name in columns))
    failed = []
    for block in args.blocks:
        figures, worst, problems = block_figures(os.path.join(args.dir, block), block)

        def show(value, form):
            return "-" if value is None else format(value, form)
        row = [block, show(figures.get("cells"), ".0f"), show(figures.get("macros"), ".0f"),
               show(figures.get("area"), ".1f"), show(figures.get("utilization"), ".1f")]
        row += [show(worst[(corner, check)], ".1f") for corner in CORNERS for check in CHECKS]
        row += [show(figures.get("macro_hold"), ".1f"), show(figures.get("drc"), ".0f"),
                show(figures.get("unrouted"), ".0f")]
        print(" ".join(f"{item:>12}" for item in row))
        failed += [f"{block}: {problem}" for problem in problems]

    for problem in failed:
        print(f"FAIL pnr {problem}")
    if failed:
        sys.exit(1)
    print(f"PASS pnr {len(args.blocks)} blocks")


if __name__ == "__main__":
    main()
