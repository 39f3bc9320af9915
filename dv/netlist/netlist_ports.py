#!/usr/bin/env python3
"""Write the port declarations and the instance of a netlist's top module for tkd_netlist_tb.

usage: netlist_ports.py <netlist.v> <top> <out.vh>
"""
import re
import sys

CLOCK = "clk"
RESET = "rst_n"
DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_][A-Za-z0-9_$]*)\s*;")


def read_ports(path, top):
    ports = []
    inside = False
    with open(path) as handle:
        for line in handle:
            if not inside:
                if re.match(rf"^\s*module\s+{re.escape(top)}\s*\(", line):
                    inside = True
                continue
            if re.match(r"^\s*endmodule\b", line):
                return ports
            match = DECLARATION.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    sys.exit(f"netlist_ports: module {top} not found or not closed in {path}")


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    path, top, out = sys.argv[1:]
    ports = read_ports(path, top)
    names = {name for _, name, _ in ports}
    for name in (CLOCK, RESET):
        if name not in names:
            sys.exit(f"netlist_ports: {top} has no port {name}")
    if any(direction == "inout" for direction, _, _ in ports):
        sys.exit(f"netlist_ports: {top} has an inout port, which the bench cannot drive")
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    if not outputs:
        sys.exit(f"netlist_ports: {top} has no output")

    lines = []
    for direction, name, width in ports:
        if name in (CLOCK, RESET):
            continue
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"{kind} [{width - 1}:0] {name};")
    lines.append(f"localparam OUTPUT_BITS = {sum(width for _, width in outputs)};")
    lines.append(f"localparam OUTPUT_PORTS = {len(outputs)};")
    lines.append("wire [OUTPUT_BITS-1:0] dut_outputs = {")
    lines.append(",\n".join(f"  {name}" for name, _ in outputs))
    lines.append("};")

    lines.append("task drive_inputs_idle;")
    lines.append("  begin")
    for direction, name, width in ports:
        if direction == "input" and name not in (CLOCK, RESET):
            lines.append(f"    {name} = {width}'d0;")
    lines.append("  end")
    lines.append("endtask")

    lines.append("task report_unknown_outputs;")
    lines.append("  begin")
    for name, _ in outputs:
        lines.append(f"    if (^{name} === 1'bx) $display(\"netlist: cycle %0d output {name} = %b\", cycle, {name});")
    lines.append("  end")
    lines.append("endtask")

    lines.append(f"{top} dut (")
    lines.append(",\n".join(f"    .{name}({name})" for _, name, _ in ports))
    lines.append(");")
    with open(out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"netlist_ports: {top} has {len(ports)} ports, {len(outputs)} outputs of "
          f"{sum(width for _, width in outputs)} bits")


if __name__ == "__main__":
    main()
