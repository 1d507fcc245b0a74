#!/usr/bin/env python3
"""Ports of a layout block whose child blocks were cut out with expose -evert."""

import argparse
import re

from top_pins import WIRE, CELL, PORT_CONNECT, Module, split_connect

PORT_WIRE = re.compile(r"^(  wire .*?)\b(input|output|inout) (\d+) (\S+)$")


def read(path, top):
    """The lines of the RTLIL file, and the top module's lines and netlist."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    start = lines.index(f"module {top}")
    end = lines.index("end", start)
    module = Module(top)
    module.order = {}
    cell = None
    for line in lines[start + 1:end]:
        if line.startswith("  wire "):
            options, name = WIRE.match(line).groups()
            words = options.split()
            module.widths[name] = int(words[words.index("width") + 1]) if "width" in words else 1
            for direction in ("input", "output", "inout"):
                if direction in words:
                    module.ports[name] = direction
                    module.order[name] = int(words[words.index(direction) + 1])
        elif line.startswith("  cell "):
            cell_type, cell_name = CELL.match(line).groups()
            cell = {}
            module.cells[cell_name] = (cell_type, cell)
        elif line.startswith("    connect ") and cell is not None:
            port, signal = PORT_CONNECT.match(line).groups()
            cell[port] = signal
        elif line == "  end":
            cell = None
        elif line.startswith("  connect "):
            module.connects.append(split_connect(line[len("  connect "):]))
    return lines, start, end, module


def plain(name):
    """A port name that needs no escape in Verilog."""
    text = re.sub(r"[^A-Za-z0-9_]+", "_", name[1:]).strip("_")
    return "\\" + (text if re.match(r"[A-Za-z_]", text) else "p_" + text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--input", required=True, help="RTLIL of the block after expose -evert")
    parser.add_argument("--output", required=True, help="RTLIL to write")
    parser.add_argument("--top", required=True, help="the block's module")
    parser.add_argument("--keep", default="", help="ports never removed, comma separated")
    parser.add_argument("--top-pins", default="", help="port:pin pairs of the block's row")
    parser.add_argument("--pins-out", required=True, help="top pins of the cut block, to write")
    args = parser.parse_args()
    top = "\\" + args.top
    lines, start, end, module = read(args.input, top)
    keep = {"\\" + name for name in args.keep.split(",") if name}
    module.aliases()
    find = module.find

    # What each group of joined bits touches
    driven_by_port = set()
    constant = set()
    used = set()
    for left, right in module.connects:
        for a, b in zip(module.bits(left), module.bits(right)):
            for bit, other in ((a, b), (b, a)):
                if bit[0] != "const" and other[0] == "const":
                    constant.add(find(bit))
    for cell_type, connections in module.cells.values():
        for signal in connections.values():
            for bit in module.bits(signal):
                if bit[0] != "const":
                    used.add(find(bit))
    for name, direction in module.ports.items():
        if direction == "input":
            driven_by_port.update(find((name, bit)) for bit in range(module.widths[name]))

    # An output bit wired to an input or a constant, or left undriven, has no
    # path in the block. It is a wire between two other blocks (or a block and
    # a pin), timed in those, and as a port pair here it would only fail the
    # two half-period budgets. Several outputs on one net (the read word of
    # every reader, say) are one net to several blocks, so only the first
    # port in the module's order keeps it, and the ports of the cut instances
    # come after the block's own.
    kept = {}
    seen = set()
    for name in sorted(module.ports, key=lambda name: module.order[name]):
        direction = module.ports[name]
        bits = range(module.widths[name])
        if name in keep or direction == "inout":
            kept[name] = set(bits)
        elif direction == "output":
            kept[name] = set()
            for bit in bits:
                group = find((name, bit))
                if group not in driven_by_port | constant | seen and group in used:
                    kept[name].add(bit)
                    seen.add(group)
    read_groups = used | {find((name, bit)) for name, bits in kept.items()
                          if module.ports[name] == "output" for bit in bits}
    for name, direction in module.ports.items():
        if direction == "input" and name not in keep:
            kept[name] = {bit for bit in range(module.widths[name])
                          if find((name, bit)) in read_groups}

    # Ports to rename, to drop or to rebuild from their kept bits
    renames = {}
    for name in module.ports:
        if kept[name] and plain(name) != name:
            renames[name] = plain(name)
    taken = (set(module.widths) | set(module.cells)) - set(renames)
    for name, new in renames.items():
        number = 1
        while renames[name] in taken:
            number += 1
            renames[name] = f"{new}_{number}"
        taken.add(renames[name])
    partial = [name for name in module.ports if kept[name] and len(kept[name]) < module.widths[name]]

    # A partly kept port keeps its name and only its kept bits, lowest first.
    # Its body becomes an inner wire.
    inner = dict(renames)
    for name in partial:
        inner[name] = f"$cut${name[1:]}"
    ports = [name for name in module.ports if kept[name]]
    order = {name: index + 1 for index, name in enumerate(ports)}
    out = lines[:start + 1]
    for line in lines[start + 1:end]:
        match = PORT_WIRE.match(line)
        if match:
            head, direction, _, name = match.groups()
            if out[-1].startswith("  attribute \\hdlname "):
                out.pop()
            if kept[name] and name not in partial:
                out.append(f"{head}{direction} {order[name]} {inner.get(name, name)}")
            else:
                out.append(f"{head.rstrip()} {inner.get(name, name)}")
            continue
        if inner:
            tokens = line.split(" ")
            # a cell's own port name stays
            first = 6 if line.startswith("    connect ") else 0
            line = " ".join(tokens[:first] + [inner.get(token, token) for token in tokens[first:]])
        out.append(line)
    for name in partial:
        direction = module.ports[name]
        new = renames.get(name, name)
        out.append(f"  wire width {len(kept[name])} {direction} {order[name]} {new}")
        for index, bit in enumerate(sorted(kept[name])):
            outer, body = f"{new} [{index}]", f"{inner[name]} [{bit}]"
            out.append(f"  connect {outer} {body}" if direction == "output"
                       else f"  connect {body} {outer}")
    out += lines[end:]
    with open(args.output, "w") as handle:
        handle.write("\n".join(out))

    # Top pins of the row that are still ports, under their new names
    pins = []
    for pair in args.top_pins.split(","):
        if pair and pair != "-":
            port, pin = pair.split(":")
            if kept.get("\\" + port):
                pins.append(f"{renames.get(chr(92) + port, chr(92) + port)[1:]}:{pin}")
    with open(args.pins_out, "w") as handle:
        handle.write(",".join(pins) + "\n")

    total = sum(len(bits) for bits in kept.values())
    removed = sum(module.widths.get(name, 0) for name in module.ports) - total
    print(f"ports {len(ports)}, port bits {total}, {removed} bits removed")


if __name__ == "__main__":
    main()
