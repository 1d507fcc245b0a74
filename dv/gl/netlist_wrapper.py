#!/usr/bin/env python3
"""Stand-in for an RTL module that runs a routed layout block in its place."""

import argparse
import re
import sys

from reset_bench import block_ports, ident

PARAMETER = re.compile(r"\bparameter\s+(?:[\w:]+\s+|\[[^\]]*\]\s*)*?(\w+)\s*=")
UNPACKED = re.compile(r"^\s*(?:input|output)\b.*?\b(\w+)\s*\[[^\]]+\]\s*,?\s*(?://.*)?$")


def module_header(source, module):
    """The module's declaration up to the end of its port list."""
    lines = []
    with open(source) as handle:
        for line in handle:
            if not lines and not re.match(rf"^module\s+{re.escape(module)}\b", line):
                continue
            lines.append(line.rstrip("\n"))
            if re.match(r"^\s*\);", line):
                return lines
    sys.exit(f"no port list of {module} in {source}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--block", required=True)
    parser.add_argument("--source", required=True, help="RTL file of the module")
    parser.add_argument("--module", required=True)
    parser.add_argument("--params", default="-", help="NAME=VALUE,... the block was cut with")
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    ports = block_ports(args.netlist, args.block)
    if not ports:
        sys.exit(f"no ports of module {args.block} in {args.netlist}")
    header = module_header(args.source, args.module)
    parameters = PARAMETER.findall("\n".join(header))
    conditions = []
    if args.params != "-":
        for item in args.params.split(","):
            name, value = item.split("=")
            if name not in parameters:
                sys.exit(f"{args.module} has no parameter {name}")
            conditions.append(f"({name} == {value})")
    condition = " && ".join(conditions) or "1"

    out = [f"// {args.block} from its routed netlist in place of {args.module}, "
           "written by dv/gl/netlist_wrapper.py", ""]

    # The netlist, renamed so that the wrapper can take the module's name
    with open(args.netlist) as handle:
        netlist = handle.read()
    netlist, count = re.subn(rf"^module\s+{re.escape(args.block)}\s*\(",
                             f"module {args.block}_netlist (", netlist, count=1, flags=re.M)
    if count != 1:
        sys.exit(f"no module {args.block} in {args.netlist}")
    out.append(netlist)

    # The RTL, renamed, for instances with other parameters than the block
    with open(args.source) as handle:
        rtl = handle.read()
    rtl, count = re.subn(rf"^module\s+{re.escape(args.module)}\b", f"module {args.module}_rtl",
                         rtl, count=1, flags=re.M)
    if count != 1:
        sys.exit(f"no module {args.module} in {args.source}")
    out.append(rtl)

    out += header
    out.append("")

    # An unpacked array port is one vector in the netlist, element 0 at the top
    unpacked = {match.group(1) for match in map(UNPACKED.match, header) if match}
    directions = {name.lstrip("\\"): direction for direction, name, _ in ports}
    for name in sorted(unpacked):
        if name not in directions:
            continue
        out.append(f"  logic [$bits({name})-1:0] {name}_flat;")
        out.append(f"  for (genvar i = 0; i < $size({name}); i++) begin : g_{name}")
        bits = f"{name}_flat[($size({name}) - 1 - i) * $bits({name}[0]) +: $bits({name}[0])]"
        if directions[name] == "input":
            out.append(f"    assign {bits} = {name}[i];")
        else:
            out.append(f"    assign {name}[i] = {bits};")
        out.append("  end")
        out.append("")

    # An interface member is connected through a vector of the netlist's
    # width, streamed from the member, because an unpacked array member
    # (port_cfg of bf_cfg_if) cannot connect to the netlist's vector directly
    members = {}
    for direction, name, width in ports:
        signal = name.lstrip("\\")
        if direction == "input" and "." in signal:
            members[signal] = signal.replace(".", "__") + "_flat"
            out.append(f"  logic [{width - 1}:0] {members[signal]};")
            out.append(f"  assign {members[signal]} = {{>>{{{signal}}}}};")
    if members:
        out.append("")
    out.append(f"  if ({condition}) begin : g_netlist")
    out.append(f"    {args.block}_netlist u_netlist (")
    connections = []
    for _, name, _ in ports:
        signal = name.lstrip("\\")
        if signal in unpacked:
            signal += "_flat"
        signal = members.get(signal, signal)
        connections.append(f"        .{ident(name)}({signal})")
    out.append(",\n".join(connections))
    out.append("    );")
    out.append("")
    out.append("    initial $display(\"gl netlist instance %m\");")
    out.append("  end else begin : g_rtl")
    overrides = ", ".join(f".{name}({name})" for name in parameters)
    out.append(f"    {args.module}_rtl " + (f"#({overrides}) " if overrides else "") + "u_rtl (.*);")
    out.append("  end")
    out.append("")
    out.append("endmodule")
    with open(args.output, "w") as handle:
        handle.write("\n".join(out) + "\n")
    print(f"{args.module}: {len(ports)} netlist ports, netlist where {condition}")


if __name__ == "__main__":
    main()
