#!/usr/bin/env python3
"""Write the port declarations and the instance of a netlist's top module for tkd_netlist_tb.

usage: netlist_ports.py <netlist.v> <top> <data outputs list> <out.vh>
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


def read_data_outputs(path, top):
    qualified = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#")[0].strip()
            if not line:
                continue
            words = line.split(None, 3)
            if len(words) < 4:
                sys.exit(f"netlist_ports: {path}:{number}: give unit, output, valid and reason")
            if words[0] == top:
                qualified[words[1]] = words[2]
    return qualified


def main():
    if len(sys.argv) != 5:
        sys.exit(__doc__)
    path, top, data_list, out = sys.argv[1:]
    ports = read_ports(path, top)
    names = {name for _, name, _ in ports}
    qualified = read_data_outputs(data_list, top)
    for data, valid in qualified.items():
        if data not in names or valid not in names:
            sys.exit(f"netlist_ports: {top} has no port {data} or {valid}")
    for name in (CLOCK, RESET):
        if name not in names:
            sys.exit(f"netlist_ports: {top} has no port {name}")
    if any(direction == "inout" for direction, _, _ in ports):
        sys.exit(f"netlist_ports: {top} has an inout port, which the bench cannot drive")
    outputs = [(name, width) for direction, name, width in ports
               if direction == "output" and name not in qualified]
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

    lines.append(f"localparam QUALIFIED_PORTS = {len(qualified)};")
    lines.append("task check_qualified_outputs;")
    lines.append("  begin")
    for data, valid in qualified.items():
        lines.append(f"    if ({valid} !== 1'b0 && ^{data} === 1'bx) begin")
        lines.append(f"      $display(\"netlist: cycle %0d output {data} = %b with {valid} = %b\", cycle, {data}, {valid});")
        lines.append("      qualified_errors = qualified_errors + 1;")
        lines.append("    end")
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
          f"{sum(width for _, width in outputs)} bits checked always, {len(qualified)} only with their valid")


if __name__ == "__main__":
    main()
