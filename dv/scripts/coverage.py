#!/usr/bin/env python3
"""Merges the coverage data of the named test targets and reports it per unit."""

import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

GOAL = 90.0
EXCLUSIONS = Path("dv/coverage_exclusions.tsv")


def data_file(build, target):
    kind, name = target.split("-", 1)
    if kind == "unit":
        return build / "unit" / name / "coverage.dat"
    return build / os.environ.get("TOP_RUNS", "top-cov") / name / "coverage.dat"


def points(path):
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        yield fields, int(match.group(2))


def spans(text):
    for part in text.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def read_exclusions():
    # file, source text of the line (stripped), reason
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        cols = line.split("\t")
        if len(cols) != 3 or not cols[2].strip():
            sys.exit(f"FAIL coverage: {EXCLUSIONS}:{number} needs file, line text and reason")
        rules.append((cols[0], cols[1].strip(), number))
    return rules


def main():
    build = Path(os.environ.get("BUILD", "build"))
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    failed = False

    # A failing simulation stops on $fatal and writes no data. That is a
    # failure here too, unless the test is a listed known failure.
    known = set()
    known_list = Path("dv/known_failures.txt")
    if known_list.is_file():
        known = {line.split()[0] for line in known_list.read_text().splitlines()
                 if line.strip() and not line.startswith("#")}
    inputs = []
    for target in sys.argv[1:]:
        path = data_file(build, target)
        if path.is_file():
            inputs.append(str(path))
        elif target in known:
            print(f"coverage: no data from {target}, a known failure ({path})")
        else:
            print(f"FAIL coverage: no data from {target} ({path})")
            failed = True
    if not inputs:
        print("FAIL coverage: no coverage data, run make coverage")
        return 1

    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    # Points of one source position are summed over instances
    counts = defaultdict(int)
    meta = {}
    for fields, count in points(merged):
        name = fields.get("f", "")
        kind = fields.get("t", "")
        key = (name, int(fields.get("l", 0)), fields.get("n", ""), kind, fields.get("o", ""))
        counts[key] += count
        meta[key] = fields

    # Exclusions name a line by its text, so they follow the line when it moves
    excluded = set()
    used = set()
    sources = {}
    for name, text, number in read_exclusions():
        if not Path(name).is_file():
            print(f"FAIL coverage: exclusion {number} names a missing file {name}")
            failed = True
            continue
        lines = sources.setdefault(name, Path(name).read_text().splitlines())
        hits = [at + 1 for at, source in enumerate(lines) if source.strip() == text]
        if not hits:
            print(f"FAIL coverage: exclusion {number} no longer matches a line of {name}")
            failed = True
        for line in hits:
            excluded.add((name, line))
        used.add(number)

    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: [0, 0])
    cover = []
    for key, count in counts.items():
        name, line, _, kind, comment = key
        if kind == "user":
            if name.startswith("rtl/") or name.startswith("dv/"):
                cover.append((name, line, meta[key].get("h", ""), comment, count))
            continue
        if not name.startswith("rtl/") or name.startswith("rtl/chk/"):
            continue
        if (name, line) in excluded:
            continue
        unit = name.split("/")[1]
        if kind == "line":
            for covered in spans(meta[key].get("S", str(line))):
                if (name, covered) not in excluded:
                    lines[unit][(name, covered)] = max(lines[unit][(name, covered)], count)
        elif kind == "branch":
            branches[unit][0] += 1
            branches[unit][1] += int(count > 0)

    total_lines = [0, 0]
    total_branches = [0, 0]
    print(f"{'unit':8} {'lines':>16} {'branches':>16}")
    for unit in sorted(set(lines) | set(branches)):
        hit = sum(1 for count in lines[unit].values() if count > 0)
        seen = len(lines[unit])
        arms, taken = branches[unit]
        total_lines[0] += seen
        total_lines[1] += hit
        total_branches[0] += arms
        total_branches[1] += taken
        print(f"{unit:8} {hit:6}/{seen:<6} {percent(hit, seen):5.1f} % "
              f"{taken:6}/{arms:<6} {percent(taken, arms):5.1f} %")
    line_figure = percent(total_lines[1], total_lines[0])
    branch_figure = percent(total_branches[1], total_branches[0])
    print(f"{'total':8} {total_lines[1]:6}/{total_lines[0]:<6} {line_figure:5.1f} % "
          f"{total_branches[1]:6}/{total_branches[0]:<6} {branch_figure:5.1f} %")
    print(f"exclusions: {len(excluded)} lines from {len(used)} entries of {EXCLUSIONS}")

    # Cover points, per point over all instances
    merged_cover = defaultdict(int)
    for name, line, _, comment, count in cover:
        merged_cover[(name, line, comment)] += count
    unhit = 0
    for (name, line, comment), count in sorted(merged_cover.items()):
        state = "hit" if count else "UNHIT"
        unhit += int(count == 0)
        print(f"cover {state:5} {count:9} {name}:{line} {comment}")
    if not merged_cover:
        print("FAIL coverage: no cover points in the data")
        failed = True

    # A cover point of a bound checker that no run built counts as not hit
    seen = {(name, line) for name, line, _ in merged_cover}
    for path in sorted(Path("rtl/chk").glob("*.sv")):
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if re.search(r"\bcover\s+property\b", text) and (str(path), number) not in seen:
                print(f"cover MISSING {str(path)}:{number} (in no build that was run)")
                unhit += 1

    if line_figure < GOAL or branch_figure < GOAL:
        print(f"FAIL coverage: lines {line_figure:.1f} %, branches {branch_figure:.1f} %, "
              f"{GOAL:.0f} % needed")
        failed = True
    if unhit:
        print(f"FAIL coverage: {unhit} cover points not hit")
        failed = True
    if not failed:
        print(f"PASS coverage: lines {line_figure:.1f} %, branches {branch_figure:.1f} %, "
              f"{len(merged_cover)} cover points hit")
    return int(failed)


def percent(part, whole):
    return 100.0 * part / whole if whole else 0.0


if __name__ == "__main__":
    sys.exit(main())
