#!/usr/bin/env python3
"""Ports of the layout blocks that are wired straight to a top-level port."""

import argparse
import re
import sys

TOP = "\\bf_bridge"
# Clock ports have constraints of their own
CLOCKS = ("clk_core", "xgmii_rx_clk", "xgmii_tx_clk")
WIRE = re.compile(r"^  wire (.*?)(\S+)$")
CELL = re.compile(r"^  cell (\S+) (\S+)$")
PORT_CONNECT = re.compile(r"^    connect (\S+) (.+)$")
CONSTANT = re.compile(r"^\d+'[01xzm-]*$")
INTEGER = re.compile(r"^-?\d+$")
# Cells that pass their input through unchanged
WIRE_CELLS = ("$pos", "$buf")


class Module:
    def __init__(self, name):
        self.name = name
        self.widths = {}
        self.ports = {}
        self.cells = {}
        self.connects = []
        self.parent = {}

    def bits(self, text):
        """Bits of a signal, least significant first."""
        tokens = text.replace("{", " { ").replace("}", " } ").split()
        return self._parts(tokens)

    def _parts(self, tokens):
        parts = []
        position = 0
        while position < len(tokens):
            token = tokens[position]
            if token == "{":
                depth = 1
                end = position + 1
                while depth:
                    depth += {"{": 1, "}": -1}.get(tokens[end], 0)
                    end += 1
                parts.append(self._parts(tokens[position + 1:end - 1]))
                position = end
                continue
            if INTEGER.match(token):
                value = format(int(token) & 0xFFFFFFFF, "032b")
                parts.append([("const", bit) for bit in reversed(value)])
                position += 1
                continue
            if CONSTANT.match(token):
                value = token.split("'", 1)[1]
                parts.append([("const", bit) for bit in reversed(value)])
                position += 1
                continue
            width = self.widths.get(token)
            if width is None:
                raise ValueError(f"unknown signal {token} in {self.name}")
            low, high = 0, width - 1
            if position + 1 < len(tokens) and tokens[position + 1].startswith("["):
                index = tokens[position + 1][1:-1].split(":")
                high = int(index[0])
                low = int(index[-1])
                position += 1
            parts.append([(token, bit) for bit in range(low, high + 1)])
            position += 1
        # Concatenations list the most significant part first
        return [bit for part in reversed(parts) for bit in part]

    def aliases(self):
        """Groups of bits joined by plain wires."""
        parent = self.parent

        def find(bit):
            root = bit
            while parent.get(root, root) != root:
                root = parent[root]
            while parent.get(bit, bit) != root:
                parent[bit], bit = root, parent[bit]
            return root

        def join(left, right):
            if len(left) != len(right):
                raise ValueError(f"width mismatch in {self.name}")
            for a, b in zip(left, right):
                if a[0] != "const" and b[0] != "const":
                    parent[find(a)] = find(b)

        for left, right in self.connects:
            join(self.bits(left), self.bits(right))
        for cell_type, connections in self.cells.values():
            if cell_type in WIRE_CELLS and "\\A" in connections and "\\Y" in connections:
                source = self.bits(connections["\\A"])
                target = self.bits(connections["\\Y"])
                if len(source) == len(target):
                    join(source, target)
        groups = {}
        for name in self.ports:
            for bit in range(self.widths[name]):
                groups.setdefault(find((name, bit)), []).append((name, bit))
        self.find = find
        self.port_groups = groups


def split_connect(text):
    """The two signals of a module-level connect."""
    tokens = text.replace("{", " { ").replace("}", " } ").split()
    if tokens[0] == "{":
        depth = 0
        for end, token in enumerate(tokens):
            depth += {"{": 1, "}": -1}.get(token, 0)
            if depth == 0:
                break
        end += 1
    else:
        end = 2 if len(tokens) > 1 and tokens[1].startswith("[") else 1
    return " ".join(tokens[:end]), " ".join(tokens[end:])


def read_modules(path, wanted):
    """Wanted modules in full, and for every cell its module's type."""
    modules = {}
    cell_owner = {}
    current = None
    cell = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("module "):
                name = line.split(" ", 1)[1]
                current = Module(name) if name in wanted or name == TOP else None
                if current is not None:
                    modules[name] = current
                owner = name
                continue
            if line.startswith("  cell "):
                cell_type, cell_name = CELL.match(line).groups()
                cell_owner[cell_type] = (owner, cell_name)
                if current is not None:
                    cell = {}
                    current.cells[cell_name] = (cell_type, cell)
                continue
            if current is None:
                continue
            if line.startswith("    connect ") and cell is not None:
                port, signal = PORT_CONNECT.match(line).groups()
                cell[port] = signal
                continue
            if line == "  end":
                cell = None
                continue
            if line.startswith("  wire "):
                options, name = WIRE.match(line).groups()
                words = options.split()
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                current.widths[name] = width
                for direction in ("input", "output", "inout"):
                    if direction in words:
                        current.ports[name] = direction
                continue
            if line.startswith("  connect "):
                current.connects.append(split_connect(line[len("  connect "):]))
    return modules, cell_owner


def top_pins(rtlil, blocks):
    """For each block, its ports wired to a top-level port, as port:pin."""
    with open(rtlil) as handle:
        names = [line.split(" ", 1)[1].rstrip("\n") for line in handle if line.startswith("module ")]
    block_modules = {}
    for block, instance in blocks:
        tail = f"$bf_bridge.{instance}"
        found = [name for name in names if name.endswith(tail)]
        if len(found) != 1:
            raise ValueError(f"no single module for {instance}")
        block_modules[block] = found[0]

    # Every module on the way up is named after its own instance path
    wanted = set()
    for module in block_modules.values():
        path = module.split("$bf_bridge.", 1)[1].split(".")
        wanted.add(module)
        for depth in range(1, len(path)):
            prefix = "$bf_bridge." + ".".join(path[:depth])
            wanted.update(name for name in names if name.endswith(prefix))
    modules, cell_owner = read_modules(rtlil, wanted)
    for module in modules.values():
        module.aliases()

    def pin_of(module_name, port, bit):
        """The top-level port bit that a port bit of a module is wired to."""
        if module_name == TOP:
            return (port, bit)
        owner, cell_name = cell_owner[module_name]
        parent = modules[owner]
        signal = parent.cells[cell_name][1].get(port)
        if signal is None:
            return None
        wire = parent.bits(signal)[bit]
        if wire[0] == "const":
            return None
        for name, index in parent.port_groups.get(parent.find(wire), []):
            found = pin_of(owner, name, index)
            if found is not None:
                return found
        return None

    result = {}
    for block, module_name in block_modules.items():
        module = modules[module_name]
        pins = []
        for port in module.ports:
            found = {pin_of(module_name, port, bit) for bit in range(module.widths[port])}
            names = {pin[0] for pin in found if pin is not None}
            if not names:
                continue
            if len(names) > 1 or None in found:
                raise ValueError(f"{block} port {port} is only in part a top-level port")
            pin = names.pop()[1:]
            if pin not in CLOCKS:
                pins.append(f"{port[1:]}:{pin}")
        result[block] = sorted(pins)
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtlil", required=True, help="elaborated reduced bridge")
    parser.add_argument("--blocks", required=True, help="block table")
    parser.add_argument("--check", action="store_true",
                        help="fail when the table's top pins differ from the design's")
    parser.add_argument("names", nargs="*", help="blocks, all of the table by default")
    args = parser.parse_args()

    table = {}
    with open(args.blocks) as handle:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                table[fields[0]] = fields
    names = args.names or list(table)
    found = top_pins(args.rtlil, [(name, table[name][1]) for name in names])
    status = 0
    for name in names:
        pins = ",".join(found[name]) or "-"
        listed = table[name][3] if len(table[name]) > 3 else "-"
        if args.check and listed != pins:
            print(f"FAIL {name}: top pins listed as {listed}, wired as {pins}")
            status = 1
        elif not args.check:
            print(f"{name} {pins}")
    sys.exit(status)


if __name__ == "__main__":
    main()
