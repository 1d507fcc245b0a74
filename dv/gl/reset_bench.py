#!/usr/bin/env python3
"""Reset testbench of one routed layout block, written for Icarus."""

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
CLOCKS = {"clk": "", "wr_clk": "wr", "rd_clk": "rd"}
HALF_PERIOD = {"core": 1.6, "xgmii": 3.2}


def block_ports(netlist, block):
    """Ports of the block's module in a flow netlist, in declaration order."""
    ports = []
    inside = False
    with open(netlist) as handle:
        for line in handle:
            if not inside:
                inside = re.match(rf"^module\s+{re.escape(block)}\s*\(", line) is not None
                continue
            if line.startswith("endmodule"):
                break
            match = PORT.match(line)
            if match:
                direction, high, low, name = match.groups()
                width = 1 if high is None else abs(int(high) - int(low)) + 1
                ports.append((direction, name, width))
            elif ports and not line.strip().startswith(("input", "output", "inout")) and \
                    re.match(r"^\s*\w+\s+\S+\s*\(", line):
                break
    return ports


def ident(name):
    return name + " " if name.startswith("\\") else name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--block", required=True)
    parser.add_argument("--clock", default="core", help="core, xgmii or write:read")
    parser.add_argument("--output", required=True)
    parser.add_argument("--data-outputs", help="table of data outputs and their valid outputs")
    args = parser.parse_args()

    ports = block_ports(args.netlist, args.block)
    if not ports:
        sys.exit(f"no ports of module {args.block} in {args.netlist}")
    names = {name for _, name, _ in ports}
    domains = args.clock.split(":")
    clocks = {}
    for port, side in CLOCKS.items():
        if port in names:
            domain = domains[0] if side in ("", "wr") else domains[-1]
            if domain not in HALF_PERIOD:
                sys.exit(f"unknown clock domain {domain}")
            clocks[port] = HALF_PERIOD[domain]
    if not clocks:
        sys.exit(f"{args.block} has no clock port")
    for direction, name, _ in ports:
        if direction == "inout":
            sys.exit(f"{args.block} has an inout port {name}")

    # A data output may stay unknown while its valid output is known and 0
    valid_of = {}
    if args.data_outputs:
        # Escaped netlist names (an interface port such as \mgmt_req.mgmt)
        # are listed without the backslash
        outputs = {name.lstrip("\\"): name for direction, name, _ in ports if direction == "output"}
        with open(args.data_outputs) as handle:
            for line in handle:
                fields = line.split("#")[0].split()
                if not fields or fields[0] != args.block:
                    continue
                if len(fields) != 3:
                    sys.exit(f"{args.data_outputs}: bad row {line.strip()}")
                _, data, valid = fields
                for name in (data, valid):
                    if name not in outputs:
                        sys.exit(f"{args.data_outputs}: {name} is no output of {args.block}")
                valid_of[outputs[data]] = outputs[valid]
        for data, valid in valid_of.items():
            if valid in valid_of:
                sys.exit(f"{args.data_outputs}: {valid}, the valid output of {data}, is a data output")

    # Every reset is released after its own clock, other inputs stay 0
    def clock_of(name):
        for port, side in CLOCKS.items():
            if port in clocks and (side == "" or name.startswith(side + "_")):
                return port
        return next(iter(clocks))

    out = []
    out.append(f"// Reset check of the routed {args.block}, written by dv/gl/reset_bench.py")
    out.append("`timescale 1ns / 1ps")
    out.append("")
    out.append("module tb_gl_reset;")
    out.append("")
    out.append("  localparam int ResetCycles = 16;")
    out.append("  localparam int CheckCycles = 256;")
    out.append("")
    for direction, name, width in ports:
        vector = "" if width == 1 else f" [{width - 1}:0]"
        if direction == "input":
            value = "1'b0" if name in clocks else ("1'b1" if name.endswith("rst") else "'0")
            out.append(f"  logic{vector} {ident(name).rstrip()} = {value};")
        else:
            out.append(f"  wire{vector} {ident(name)};")
    out.append("")
    out.append(f"  {args.block} u_dut (")
    connections = [f"      .{ident(name)}({ident(name)})" for _, name, _ in ports]
    out.append(",\n".join(connections))
    out.append("  );")
    out.append("")
    for port, half in clocks.items():
        out.append(f"  always #({half}) {port} = ~{port};")
    out.append("")
    out.append("  int errors = 0;")
    out.append(f"  bit reported[{len(ports)}];")
    out.append("  int checked = 0;")
    for port in clocks:
        out.append(f"  bit released_{port} = 1'b0;")
    out.append("")
    for port in clocks:
        resets = [name for direction, name, _ in ports
                  if direction == "input" and name.endswith("rst") and clock_of(name) == port]
        out.append("  initial begin")
        out.append(f"    repeat (ResetCycles) @(posedge {port});")
        out.append("    #0.4;")
        for name in resets:
            out.append(f"    {ident(name).rstrip()} = 1'b0;")
        out.append(f"    released_{port} = 1'b1;")
        out.append("  end")
        out.append("")

    # Outputs are sampled at the falling edge of their clock, where the
    # zero-delay netlist has settled, and each unknown output is named once
    for port in clocks:
        outputs = [name for direction, name, _ in ports
                   if direction == "output" and clock_of(name) == port]
        out.append(f"  always @(negedge {port}) begin")
        out.append(f"    if (released_{port}) begin")
        for name in outputs:
            label = name.lstrip("\\")
            index = [port for _, port, _ in ports].index(name)
            if name in valid_of:
                out.append(f"      if (({ident(valid_of[name])}!== '0) && $isunknown({ident(name)})) begin")
            else:
                out.append(f"      if ($isunknown({ident(name)})) begin")
            out.append(f"        if (!reported[{index}]) $display(\"FAIL gl {args.block} reset: {label} "
                       "is %b at %0.1f ns\", " + f"{ident(name)}, $realtime);")
            out.append(f"        reported[{index}] = 1'b1;")
            out.append("        errors++;")
            out.append("      end")
        out.append("    end")
        out.append("  end")
        out.append("")
    first = next(iter(clocks))
    out.append("  initial begin")
    out.append(f"    wait (released_{first});")
    out.append(f"    repeat (CheckCycles) @(negedge {first});")
    out.append("    #0.1;")
    out.append(f"    if (errors == 0) $display(\"PASS gl {args.block} reset\");")
    out.append("    $finish;")
    out.append("  end")
    out.append("")
    out.append("endmodule")
    with open(args.output, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print(f"{args.block}: {len(ports)} ports, clocks {', '.join(clocks)}")


if __name__ == "__main__":
    main()
