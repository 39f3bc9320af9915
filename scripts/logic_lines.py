#!/usr/bin/env python3
"""Lines of logic of Verilog modules, the measure of the file split rule.

A line of logic is a line of a module after its port list that is not blank,
not a comment and not a port declaration. Inputs of functions and tasks are
logic.
"""

import re
import sys

PORT = re.compile(r"(input|output|inout)\b")


def logic_lines(text):
    text = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text, flags=re.S)
    lines = [re.sub(r"//.*", "", line).strip() for line in text.split("\n")]
    count = 0
    in_header = False
    in_routine = False
    for line in lines:
        if not line:
            continue
        if re.match(r"module\b", line):
            in_header = True
        if in_header:
            in_header = not line.endswith(");")
            continue
        if re.match(r"(automatic\s+)?(function|task)\b", line):
            in_routine = True
        elif re.match(r"end(function|task)\b", line):
            in_routine = False
        if (PORT.match(line) and not in_routine) or line == "endmodule":
            continue
        count += 1
    return count


def main(paths):
    if not paths:
        print("usage: logic_lines.py FILE.v ...", file=sys.stderr)
        return 2
    for path in paths:
        with open(path) as source:
            text = source.read()
        print(f"{path}: {text.count(chr(10))} lines, {logic_lines(text)} of logic")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
