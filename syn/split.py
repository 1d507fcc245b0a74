#!/usr/bin/env python3
"""Merges repeated modules of the elaborated bf_bridge and splits it into partitions."""

import argparse
import hashlib
import os
import re
import sys
from collections import defaultdict

TOKEN = re.compile(r'"(?:[^"\\]|\\.)*"|\S+')
CELL = re.compile(r"^  cell (\S+) ")
PORT = re.compile(r"^  wire .*\b(input|output|inout) \d+ ")
TOP = "\\bf_bridge"


def fail(reason):
    print(f"FAIL synth: {reason}")
    sys.exit(1)


def read_modules(path):
    """Header lines, and each module as its leading attributes, name and body."""
    header = []
    modules = {}
    order = []
    attributes = []
    name = None
    body = []
    with open(path) as handle:
        for line in handle:
            if name is None:
                if line.startswith("attribute "):
                    attributes.append(line)
                elif line.startswith("module "):
                    name = line.split()[1]
                    body = []
                elif not order and not attributes:
                    header.append(line)
                else:
                    fail(f"unparsed line in {path}: {line.strip()}")
            elif line == "end\n":
                modules[name] = (attributes, body)
                order.append(name)
                attributes = []
                name = None
            else:
                body.append(line)
    if name is not None or TOP not in modules:
        fail(f"{path} is incomplete")
    return header, modules, order


def children(body, modules):
    found = []
    for line in body:
        match = CELL.match(line)
        if match and match.group(1) in modules and not library(modules[match.group(1)][0]):
            found.append(match.group(1))
    return found


# Cells of the standard cell and macro libraries, which stay as they are
def library(attributes):
    return any(line.split()[1] in ("\\blackbox", "\\whitebox", "\\liberty_cell")
               for line in attributes)


# Yosys numbers its internal names ($procmux$381624) across the whole design,
# so copies of one module differ there. Each internal name is replaced by its
# order of first use, except cell types, and names in strings stay as they are.
def signature(base, attributes, body, classes):
    names = {}
    out = [base]
    out += [line for line in attributes if not line.startswith("attribute \\src ")]
    for line in body:
        if line.lstrip().startswith("attribute \\src "):
            continue
        tokens = TOKEN.findall(line)
        for index, token in enumerate(tokens):
            if index == 1 and tokens[0] == "cell":
                tokens[index] = classes.get(token, token)
            elif token.startswith("$"):
                tokens[index] = names.setdefault(token, f"${len(names)}")
        out.append(" ".join(tokens))
    return hashlib.md5("\n".join(out).encode()).hexdigest()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--input", required=True, help="canonical RTLIL of the flow")
    parser.add_argument("--root", required=True, help="results folder of the flow")
    parser.add_argument("--list", required=True, help="partition list to write")
    parser.add_argument("--units", required=True, help="partitions of each unit, to write")
    parser.add_argument("--min-lines", type=int, default=5000,
                        help="flat RTLIL size from which a repeated module is a partition")
    args = parser.parse_args()
    header, modules, order = read_modules(args.input)

    # Elaborated modules below the top, children before parents
    design = {}
    post = []

    def visit(name):
        if name in design:
            return
        design[name] = children(modules[name][1], modules)
        for child in design[name]:
            visit(child)
        post.append(name)
    visit(TOP)

    # Merge copies bottom-up, so that a parent's copies name the same children
    classes = {}
    members = defaultdict(list)
    keys = {}
    for name in post:
        base = name.split("$")[0]
        key = signature(base, modules[name][0], modules[name][1], classes)
        keys.setdefault(key, name)
        classes[name] = keys[key]
        members[keys[key]].append(name)

    # Plain names without a dollar sign, numbered where one source module
    # elaborates to several bodies
    bases = defaultdict(list)
    for first in members:
        bases[first.split("$")[0].lstrip("\\")].append(first)
    plain = {}
    for base, firsts in bases.items():
        for index, first in enumerate(firsts):
            plain[first] = base if len(firsts) == 1 else f"{base}_{index + 1}"
    rename = {name: plain[classes[name]] for name in post}

    # Instances in the whole design, of each merged module and of each source
    # module, and flat size of each merged module in RTLIL lines
    count = defaultdict(int)
    count[TOP] = 1
    for name in reversed(post):
        for child in design[name]:
            count[classes[child]] += count[classes[name]] if name == classes[name] else 0
    base_count = defaultdict(int)
    for name in post:
        base_count[name.split("$")[0]] += 1
    size = {}
    for name in members:
        size[name] = len(modules[name][1]) + sum(size[classes[child]] for child in design[name])

    # Partitions: the top, every unit, every module of more than a wrapper's
    # size that the design repeats, and very large single modules (the cell
    # RAM). A repeated source module whose copies differ in a parameter
    # still gets one partition per copy, which run in parallel.
    units = {classes[child] for child in design[TOP]}

    def partition(name):
        if name == TOP or name in units:
            return True
        if len(modules[name][1]) < 100:
            return False
        repeated = base_count[name.split("$")[0]] > 1
        return size[name] >= (args.min_lines if repeated else 16 * args.min_lines)
    parts = [name for name in members if partition(name)]

    def text(name, blackbox=False):
        attributes, body = modules[name]
        lines = [line for line in attributes if not line.startswith("attribute \\blackbox")]
        if blackbox:
            lines = ["attribute \\blackbox 1\n"]
            body = [line for line in body if PORT.match(line)]
        lines.append(f"module \\{rename[name]}\n")
        for line in body:
            match = CELL.match(line)
            if match and match.group(1) in rename:
                line = line.replace(match.group(1), "\\" + rename[match.group(1)], 1)
            lines.append(line)
        lines.append("end\n")
        return lines

    # Each partition holds its own modules down to the next partitions,
    # which are black boxes with their ports
    contents = {}
    for part in parts:
        keep = []
        boxes = []
        stack = [part]
        while stack:
            name = stack.pop()
            if name in keep or name in boxes:
                continue
            if name != part and name in parts:
                boxes.append(name)
                continue
            keep.append(name)
            stack += [classes[child] for child in design[name]]
        contents[part] = (keep, boxes, sum(len(modules[name][1]) for name in keep))

    # Largest first, so that the longest runs start early, and the top last
    parts.sort(key=lambda name: (name == TOP, -contents[name][2]))
    cell_library = [line for name in order if name not in design
               for line in modules[name][0] + [f"module {name}\n"] + modules[name][1] + ["end\n"]]
    with open(args.list + ".new", "w") as listing:
        for part in parts:
            keep, boxes, lines = contents[part]
            folder = os.path.join(args.root, f"part_{rename[part]}")
            os.makedirs(folder, exist_ok=True)
            path = os.path.join(folder, "1_1_yosys_canonicalize.rtlil")
            with open(path + ".new", "w") as out:
                out.writelines(header)
                out.writelines(cell_library)
                for name in boxes:
                    out.writelines(text(name, blackbox=True))
                for name in reversed(keep):
                    out.writelines(text(name))
            os.replace(path + ".new", path)
            path = members[part][0].split("$", 1)[1] if part != TOP else "top"
            listing.write(f"{rename[part]} {count[part]} {lines} {path}\n")
    os.replace(args.list + ".new", args.list)

    # Each unit instance with the partitions of its subtree, for timing
    with open(args.units, "w") as listing:
        for line in modules[TOP][1]:
            match = CELL.match(line)
            if match and match.group(1) in classes:
                unit = classes[match.group(1)]
                below = [unit]
                for name in below:
                    below += [box for box in contents[name][1] if box not in below]
                instance = line.split()[2].lstrip("\\")
                listing.write(f"{instance} {' '.join(rename[name] for name in below)}\n")


if __name__ == "__main__":
    main()
