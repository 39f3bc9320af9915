#!/usr/bin/env python3
# yosys keeps the parameter list of every black-boxed unit instance in the glue,
# which the opensta reader rejects. Each unit is synthesized as its own top with
# default parameters, so the list is dropped only after it has been compared with
# the defaults the same front end elaborates for an instance without overrides.

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

LITERAL = re.compile(r"^(\d+)'s?([bdho])([0-9a-fA-F_]+)$")
BASES = {"b": 2, "d": 10, "h": 16, "o": 8}


def value(text):
    match = LITERAL.match(text.strip())
    if not match:
        return text.strip()
    width, base, digits = match.groups()
    return (int(width), int(digits.replace("_", ""), BASES[base]))


def parameter_blocks(lines, units):
    # unit: (first line, closing line, instance, parameters)
    blocks = {}
    index = 0
    while index < len(lines):
        match = re.match(r"^\s*(\S+) #\($", lines[index])
        if not match:
            index += 1
            continue
        module = match.group(1)
        params = {}
        first = index
        index += 1
        while True:
            if index >= len(lines):
                sys.exit(f"glue: parameter list of {module} at line {first + 1} does not close")
            close = re.match(r"^\s*\) (\S+) \($", lines[index])
            if close:
                break
            entry = re.match(r"^\s*\.(\w+)\((.*)\),?$", lines[index])
            if not entry:
                sys.exit(f"glue: line {index + 1} of a parameter list not understood: {lines[index].strip()}")
            if entry.group(1) in params:
                sys.exit(f"glue: {module} at line {first + 1} lists {entry.group(1)} twice")
            params[entry.group(1)] = value(entry.group(2))
            index += 1
        if module not in units:
            sys.exit(f"glue: {module} at line {first + 1} has parameters and is no unit")
        if module in blocks:
            sys.exit(f"glue: {module} is instantiated twice")
        blocks[module] = (first, index, close.group(1), params)
        index += 1
    return blocks


def unit_defaults(unit, args):
    work = os.path.join(args.work, unit)
    os.makedirs(work, exist_ok=True)
    probe = os.path.join(work, "probe.v")
    with open(probe, "w") as handle:
        handle.write(f"module tkd_param_probe;\n  {unit} u_probe ();\nendmodule\n")
    files = subprocess.run([sys.executable, os.path.join(ROOT, "scripts", "flist.py"),
                            os.path.join(ROOT, "rtl", f"{unit}.f")],
                           check=True, capture_output=True, text=True).stdout.split()
    macros = args.macros.split()
    commands = [f"read_liberty -lib {os.path.join(args.lib_dir, m + '.lib')}" for m in macros]
    slang = ["read_slang", "-D", "SYNTHESIS", "--keep-hierarchy", "--compat=vcs",
             "--ignore-assertions", "--top", "tkd_param_probe",
             "-I" + os.path.join(ROOT, "rtl", "include"), *args.defines.split()]
    for name in macros + [unit]:
        slang += ["--blackboxed-module", name]
    commands.append(" ".join(slang + files + [probe]))
    netlist = os.path.join(work, "probe_netlist.v")
    commands.append(f"write_verilog -noattr {netlist}")
    log = os.path.join(work, "yosys.log")
    with open(log, "w") as handle:
        status = subprocess.run(["yosys", "-m", "slang", "-p", "; ".join(commands)],
                                stdout=handle, stderr=subprocess.STDOUT).returncode
    if status != 0:
        sys.exit(f"glue: elaboration of the {unit} defaults failed, see {log}")
    with open(netlist) as handle:
        blocks = parameter_blocks(handle.read().splitlines(), {unit})
    if unit not in blocks:
        sys.exit(f"glue: no parameters of {unit} in {netlist}")
    return blocks[unit][3]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--glue", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--defines", default="")
    parser.add_argument("--macros", default="")
    parser.add_argument("--lib-dir", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    with open(args.glue) as handle:
        lines = handle.read().splitlines()
    blocks = parameter_blocks(lines, set(args.units))

    failed = False
    for unit in args.units:
        if unit not in blocks:
            print(f"glue: no instance of {unit} with parameters")
            failed = True
            continue
        glue_params = blocks[unit][3]
        defaults = unit_defaults(unit, args)
        for name in sorted(set(glue_params) | set(defaults)):
            if glue_params.get(name) != defaults.get(name):
                print(f"glue: {unit}.{name} is {glue_params.get(name)} in the glue, "
                      f"{defaults.get(name)} in the unit build")
                failed = True
        print(f"glue: {blocks[unit][2]} of {unit}, {len(glue_params)} parameters equal to the unit build")
    if failed:
        sys.exit(1)

    # instance line without the list, the ports follow unchanged
    output = []
    skip = {}
    for unit, (first, last, instance, _) in blocks.items():
        skip[first] = (last, f"  {unit} {instance} (")
    index = 0
    while index < len(lines):
        if index in skip:
            last, replacement = skip[index]
            output.append(replacement)
            index = last + 1
            continue
        output.append(lines[index])
        index += 1
    if any("#(" in line for line in output):
        sys.exit("glue: a parameter list is left in the glue netlist")
    with open(args.out, "w") as handle:
        handle.write("\n".join(output) + "\n")


if __name__ == "__main__":
    main()
