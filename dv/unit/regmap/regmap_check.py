#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import subprocess
import sys

PAGE_BYTES = 0x1000
LANES = 8
ACTIVE_OFFSET = 0x40
TREE_BASE = 0x200
TREE_BANK_BYTES = 0x80
TREE_NODES = 32
DET_BASE = 0x400
DET_ENTRY_BYTES = 0x10

VH_LINE = re.compile(r"^localparam\s+(?:\[[^\]]*\]\s*)?([A-Z][A-Z0-9_]*)\s*=\s*[^;]+;\s*$")
H_DEFINE = re.compile(r"^#define\s+([A-Z][A-Z0-9_]*)(\(?)")


def parse_vh(path):
    names, bad = [], []
    for number, line in enumerate(open(path), 1):
        text = line.strip()
        if not text or text.startswith("//"):
            continue
        match = VH_LINE.match(text)
        if match:
            names.append(match.group(1))
        else:
            bad.append("%s:%d: %s" % (path, number, text))
    return names, bad


def parse_h(path):
    names, bad = [], []
    continued = False
    in_comment = False
    for number, line in enumerate(open(path), 1):
        text = line.strip()
        if continued:
            continued = text.endswith("\\")
            continue
        if in_comment:
            in_comment = "*/" not in text
            continue
        if not text:
            continue
        if text.startswith("/*"):
            in_comment = "*/" not in text
            continue
        if text in ("#ifndef TKD_REGS_H", "#define TKD_REGS_H", "#endif",
                    "#include <stdint.h>"):
            continue
        match = H_DEFINE.match(text)
        if match:
            continued = text.endswith("\\")
            if match.group(2) != "(":
                names.append(match.group(1))
            continue
        bad.append("%s:%d: %s" % (path, number, text))
    return names, bad


def run(command, log, cwd=None):
    with open(log, "w") as out:
        result = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                cwd=cwd, shell=isinstance(command, str))
    return result.returncode == 0


def read_dump(path):
    values = {}
    for line in open(path):
        parts = line.split()
        if len(parts) == 2 and parts[1].isdigit():
            values[parts[0]] = int(parts[1])
    return values


def registers(values):
    return sorted(name[:-4] for name in values if name.endswith("_RST"))


def field_groups(values, owners):
    groups = {owner: [] for owner in owners}
    for name in values:
        if not name.endswith("_LSB"):
            continue
        stem = name[:-4]
        owner = max((o for o in owners if stem.startswith(o + "_")),
                    key=len, default=None)
        if owner is None:
            continue
        width = values.get(stem + "_W")
        groups[owner].append((stem, values[name], width))
    return groups


def check_fields(label, fields, limit, errors):
    used = 0
    for stem, lsb, width in fields:
        if width is None or width < 1:
            errors.append("%s: %s has no width" % (label, stem))
            continue
        if lsb + width > limit:
            errors.append("%s: %s runs past bit %d" % (label, stem, limit - 1))
            continue
        mask = ((1 << width) - 1) << lsb
        if used & mask:
            errors.append("%s: %s overlaps another field" % (label, stem))
        used |= mask
    return used


def layout_errors(values):
    errors = []
    regs = registers(values)
    groups = field_groups(values, regs)

    global_addrs = {}
    lane_addrs = {}
    for reg in regs:
        offset = values.get(reg)
        if offset is None:
            errors.append("%s has a reset value but no offset" % reg)
            continue
        if offset % 4 or offset >= PAGE_BYTES:
            errors.append("%s offset 0x%x is unaligned or off the page" % (reg, offset))
        if reg.startswith("TKD_LREG_"):
            lane_addrs.setdefault(offset, []).append(reg)
            if offset < ACTIVE_OFFSET:
                lane_addrs.setdefault(offset + ACTIVE_OFFSET, []).append(reg + " (active)")
        elif reg == "TKD_REG_TREE_NODE":
            for bank in range(2):
                for node in range(TREE_NODES):
                    addr = TREE_BASE + bank * TREE_BANK_BYTES + 4 * node
                    global_addrs.setdefault(addr, []).append("%s[%d][%d]" % (reg, bank, node))
        elif reg.startswith("TKD_REG_DET_") and DET_BASE <= offset < DET_BASE + DET_ENTRY_BYTES:
            for entry in range(16):
                addr = offset + entry * DET_ENTRY_BYTES
                global_addrs.setdefault(addr, []).append("%s[%d]" % (reg, entry))
        else:
            global_addrs.setdefault(offset, []).append(reg)

        used = check_fields(reg, groups[reg], 32, errors)
        reset = values.get(reg + "_RST", 0)
        if reset >> 32:
            errors.append("%s reset value is wider than 32 bits" % reg)
        if reset & ~used:
            errors.append("%s reset 0x%08x sets bits outside its fields" % (reg, reset))
        if not groups[reg]:
            errors.append("%s has no fields" % reg)

    for table in (global_addrs, lane_addrs):
        for addr, owners in sorted(table.items()):
            if len(owners) > 1:
                errors.append("0x%03x is decoded by %s" % (addr, ", ".join(owners)))

    for prefix, width_name in (("TKD_DESC", "TKD_DESC_W"), ("TKD_CPL", "TKD_DESC_W"),
                               ("TKD_REC", "TKD_REC_W")):
        fields = field_groups(values, [prefix])[prefix]
        if width_name not in values or not fields:
            errors.append("%s layout missing" % prefix)
            continue
        check_fields(prefix, fields, values[width_name], errors)
    return errors


def parse_tables(path):
    """list-tables of an rst file as (section, caption, rows of cells)"""
    tables = []
    section = caption = None
    lines = open(path).read().splitlines()
    previous = ""
    rows = None
    for line in lines:
        if re.match(r"^[=~-]{3,}$", line) and previous.strip():
            section = previous.strip()
        previous = line
        if line.startswith(".. list-table::"):
            caption = line[len(".. list-table::"):].strip()
            rows = []
            tables.append((section, caption, rows))
            continue
        if rows is None:
            continue
        if re.match(r"^   \* - ?", line):
            rows.append([line[7:].strip()])
        elif re.match(r"^     - ?", line) and rows:
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
        elif line.strip() and not line.startswith("   :"):
            rows = None
    return tables


def bit_range(text):
    match = re.match(r"^(\d+)(?::(\d+))?$", text)
    if not match:
        return None
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high - low + 1


def doc_errors(doc_path, values):
    errors = []
    try:
        tables = parse_tables(doc_path)
    except OSError as error:
        return [str(error)]
    seen_regs, seen_fields = set(), set()

    def check_field(stem, bits, label):
        field = bit_range(bits)
        if field is None:
            errors.append("%s: cannot read bits '%s'" % (label, bits))
            return None
        seen_fields.add(stem)
        got = (values.get(stem + "_LSB"), values.get(stem + "_W"))
        if got != field:
            errors.append("%s bits %s, rtl has lsb %s width %s" % (label, bits, got[0], got[1]))
        return field

    register_tables = {"Global registers": "TKD_REG_", "Lane registers": "TKD_LREG_"}
    found = set()
    for section, caption, rows in tables:
        if not rows:
            continue
        header = rows[0]
        if section in register_tables and header[:6] == ["Offset", "Register", "Field", "Bits", "Access", "Reset"]:
            found.add(section)
            prefix = register_tables[section]
            offset = name = None
            resets = {}
            for row in rows[1:]:
                if len(row) < 6:
                    errors.append("%s: short row %s" % (section, row))
                    continue
                if row[0]:
                    if not re.match(r"^0x[0-9A-Fa-f]+$", row[0]):
                        offset = name = None
                        continue
                    offset, name = int(row[0], 16), prefix + row[1]
                    if not row[2]:
                        continue
                    seen_regs.add(name)
                    if values.get(name) != offset:
                        errors.append("%s offset 0x%x, rtl has %s" % (name, offset, values.get(name)))
                if name is None or not row[2]:
                    continue
                stem = name + "_" + row[2]
                field = check_field(stem, row[3], stem)
                reset_text = row[5]
                if field and re.match(r"^(0x[0-9A-Fa-f]+|\d+)$", reset_text):
                    resets.setdefault(name, 0)
                    resets[name] |= int(reset_text, 0) << field[0]
                elif field:
                    errors.append("%s: cannot read reset '%s'" % (stem, reset_text))
            for name, word in resets.items():
                if values.get(name + "_RST") != word:
                    errors.append("%s reset 0x%08x in the doc, rtl has %s" % (
                        name, word, values.get(name + "_RST")))
        elif section == "Decision tree nodes" and header[:2] == ["Field", "Bits"]:
            found.add(section)
            seen_regs.add("TKD_REG_TREE_NODE")
            for row in rows[1:]:
                check_field("TKD_REG_TREE_NODE_" + row[0], row[1], "TREE_NODE." + row[0])
        elif section == "Detection table" and header[:4] == ["Offset", "Register", "Field", "Bits"]:
            found.add(section)
            name = None
            for row in rows[1:]:
                if row[0]:
                    name = "TKD_REG_" + row[1]
                    seen_regs.add(name)
                    want = 0x400 + int(row[0].lstrip("+"), 16)
                    if values.get(name) != want:
                        errors.append("%s offset 0x%x, rtl has %s" % (name, want, values.get(name)))
                check_field(name + "_" + row[2], row[3], name + "." + row[2])
        elif header[:2] == ["Bits", "Field"] and section in ("Records", "Descriptor rings"):
            prefix = {"Records": "TKD_REC_", "Descriptor as written by software": "TKD_DESC_",
                      "Descriptor as completed by hardware": "TKD_CPL_"}.get(
                          section if section == "Records" else caption)
            if prefix is None:
                continue
            found.add(prefix)
            for row in rows[1:]:
                if row[1]:
                    check_field(prefix + row[1], row[0], prefix + row[1])

    for needed in ("Global registers", "Lane registers", "Decision tree nodes", "Detection table",
                   "TKD_REC_", "TKD_DESC_", "TKD_CPL_"):
        if needed not in found:
            errors.append("table for %s not found in the doc" % needed)
    for reg in registers(values):
        if reg not in seen_regs:
            errors.append("%s is not in the doc" % reg)
    for name in values:
        if name.endswith("_LSB") and name[:-4] not in seen_fields and not name.startswith("TKD_REG_PAGE"):
            errors.append("%s is not in the doc" % name[:-4])
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--verilate", required=True)
    parser.add_argument("--run-args", default="")
    args = parser.parse_args()

    here = os.path.dirname(os.path.abspath(__file__))
    vh_path = os.path.join(args.root, "rtl", "include", "tkd_regmap.vh")
    h_path = os.path.join(args.root, "sw", "tkd_regs.h")
    os.makedirs(args.build, exist_ok=True)
    results = []

    def report(test, errors):
        for error in errors[:20]:
            print("  " + error)
        if len(errors) > 20:
            print("  and %d more" % (len(errors) - 20))
        results.append(not errors)
        print(("PASS " if not errors else "FAIL ") + test)

    # parse both files
    parse_errors = []
    try:
        vh_names, vh_bad = parse_vh(vh_path)
        h_names, h_bad = parse_h(h_path)
    except OSError as error:
        vh_names, h_names, vh_bad, h_bad = [], [], [str(error)], []
    parse_errors += ["unparsed " + line for line in vh_bad + h_bad]
    for names, path in ((vh_names, vh_path), (h_names, h_path)):
        seen = set()
        for name in names:
            if name in seen:
                parse_errors.append("%s defines %s twice" % (path, name))
            seen.add(name)
    if not vh_names or not h_names:
        parse_errors.append("no names found")
    report("regmap_parse", parse_errors)

    # dump the localparams through verilator
    build_errors = []
    dump_v = os.path.join(args.build, "regmap_dump.v")
    with open(dump_v, "w") as out:
        out.write("module regmap_dump;\n")
        out.write('  `include "tkd_regmap.vh"\n')
        out.write("  initial begin\n")
        for name in vh_names:
            out.write('    $display("%s %%0d", %s);\n' % (name, name))
        out.write("  end\nendmodule\n")
    verilate = "%s %s %s" % (args.verilate, shlex.quote(dump_v),
                             shlex.quote(os.path.join(here, "regmap_main.cpp")))
    rtl_txt = os.path.join(args.build, "rtl.txt")
    binary = os.path.join(args.build, "rtl", "Vregmap_dump")
    if not run(verilate, os.path.join(args.build, "rtl_build.log")):
        build_errors.append("verilator build failed, see rtl_build.log")
    elif not run("%s %s > %s" % (binary, args.run_args, rtl_txt),
                 os.path.join(args.build, "rtl_run.log")):
        build_errors.append("verilated dump failed")

    # dump the macros through the c++ compiler
    dump_cpp = os.path.join(args.build, "regmap_dump.cpp")
    with open(dump_cpp, "w") as out:
        out.write("#include <cstdio>\n#include \"tkd_regs.h\"\n\nint main() {\n")
        for name in h_names:
            out.write('  std::printf("%s %%llu\\n", (unsigned long long)(%s));\n' % (name, name))
        out.write("  for (unsigned lane = 0; lane < 8; ++lane) {\n")
        for name in h_names:
            if name.startswith("TKD_LREG_") and name + "_RST" in h_names:
                out.write('    std::printf("LANE_ADDR_%%u_%s %%llu\\n", lane, '
                          '(unsigned long long)TKD_LANE_ADDR(lane, %s));\n' % (name, name))
                out.write('    std::printf("ACTIVE_ADDR_%%u_%s %%llu\\n", lane, '
                          '(unsigned long long)TKD_LANE_ACTIVE_ADDR(lane, %s));\n' % (name, name))
        out.write("  }\n")
        out.write('  for (unsigned bank = 0; bank < 2; ++bank)\n'
                  '    for (unsigned node = 0; node < %d; ++node)\n'
                  '      std::printf("NODE_ADDR_%%u_%%u %%llu\\n", bank, node, '
                  '(unsigned long long)TKD_TREE_NODE_ADDR(bank, node));\n' % TREE_NODES)
        out.write('  for (unsigned entry = 0; entry < 16; ++entry)\n'
                  '    std::printf("DET_ADDR_%u %llu\\n", entry, '
                  '(unsigned long long)TKD_DET_ADDR(entry, TKD_REG_DET_FLAGS));\n')
        for name in h_names:
            if name.endswith("_LSB") and name[:-4] + "_W" in h_names and not name.startswith(
                    ("TKD_DESC", "TKD_CPL", "TKD_REC", "TKD_REG_PAGE")):
                stem = name[:-4]
                out.write('  std::printf("PUT_%s %%llu\\n", (unsigned long long)'
                          'TKD_FIELD_PUT(0xFFFFFFFFu, %s_LSB, %s_W));\n' % (stem, stem, stem))
                out.write('  std::printf("GET_%s %%llu\\n", (unsigned long long)'
                          'TKD_FIELD_GET(0xFFFFFFFFu, %s_LSB, %s_W));\n' % (stem, stem, stem))
        out.write("  return 0;\n}\n")
    sw_txt = os.path.join(args.build, "sw.txt")
    sw_bin = os.path.join(args.build, "regmap_dump_sw")
    include = "-I" + os.path.join(args.root, "sw")
    if not run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
                include, "-x", "c", h_path], os.path.join(args.build, "c_check.log")):
        build_errors.append("tkd_regs.h does not compile as C99, see c_check.log")
    if not run(["g++", "-std=c++17", "-O1", "-Wall", "-Wextra", "-Werror", include,
                "-o", sw_bin, dump_cpp], os.path.join(args.build, "sw_build.log")):
        build_errors.append("c++ dump does not build, see sw_build.log")
    elif not run("%s > %s" % (sw_bin, sw_txt), os.path.join(args.build, "sw_run.log")):
        build_errors.append("c++ dump failed")
    report("regmap_build", build_errors)

    rtl = read_dump(rtl_txt) if os.path.exists(rtl_txt) else {}
    sw = read_dump(sw_txt) if os.path.exists(sw_txt) else {}

    # same names on both sides
    name_errors = list(build_errors and ["build failed"])
    missing_rtl = sorted(set(h_names) - set(vh_names))
    missing_sw = sorted(set(vh_names) - set(h_names))
    name_errors += ["%s is in tkd_regs.h only" % name for name in missing_rtl]
    name_errors += ["%s is in tkd_regmap.vh only" % name for name in missing_sw]
    name_errors += ["%s not printed by the verilated dump" % n for n in vh_names if n not in rtl]
    name_errors += ["%s not printed by the c++ dump" % n for n in h_names if n not in sw]
    report("regmap_names", name_errors)

    # same values on both sides
    value_errors = list(build_errors and ["build failed"])
    common = [name for name in vh_names if name in rtl and name in sw]
    if not common:
        value_errors.append("nothing to compare")
    for name in common:
        if rtl[name] != sw[name]:
            value_errors.append("%s is %d in the rtl and %d in the header" % (name, rtl[name], sw[name]))
    report("regmap_values", value_errors)

    # offsets, fields and reset values
    layout = layout_errors(rtl) if rtl else ["no rtl values"]
    report("regmap_layout", layout)

    # the interface document against the rtl values
    doc_path = os.path.join(args.root, "doc", "interface.rst")
    report("regmap_doc", doc_errors(doc_path, rtl) if rtl else ["no rtl values"])

    # address and field helpers of the header
    helper_errors = list(build_errors and ["build failed"])
    if sw:
        for name in h_names:
            if name.startswith("TKD_LREG_") and name + "_RST" in h_names:
                for lane in range(LANES):
                    want = PAGE_BYTES * (lane + 1) + sw[name]
                    got = sw.get("LANE_ADDR_%d_%s" % (lane, name))
                    if got != want:
                        helper_errors.append("TKD_LANE_ADDR(%d, %s) = %s" % (lane, name, got))
                    got = sw.get("ACTIVE_ADDR_%d_%s" % (lane, name))
                    if got != want + ACTIVE_OFFSET:
                        helper_errors.append("TKD_LANE_ACTIVE_ADDR(%d, %s) = %s" % (lane, name, got))
        for bank in range(2):
            for node in range(TREE_NODES):
                got = sw.get("NODE_ADDR_%d_%d" % (bank, node))
                if got != TREE_BASE + bank * TREE_BANK_BYTES + 4 * node:
                    helper_errors.append("TKD_TREE_NODE_ADDR(%d, %d) = %s" % (bank, node, got))
        for entry in range(16):
            got = sw.get("DET_ADDR_%d" % entry)
            if got != DET_BASE + 0xC + entry * DET_ENTRY_BYTES:
                helper_errors.append("TKD_DET_ADDR(%d, TKD_REG_DET_FLAGS) = %s" % (entry, got))
        puts = [key for key in sw if key.startswith("PUT_")]
        if not puts:
            helper_errors.append("no field helpers printed")
        for key in puts:
            stem = key[4:]
            lsb, width = sw[stem + "_LSB"], sw[stem + "_W"]
            if sw[key] != (((1 << width) - 1) << lsb) & 0xFFFFFFFF:
                helper_errors.append("TKD_FIELD_PUT on %s gives 0x%x" % (stem, sw[key]))
            if sw["GET_" + stem] != (1 << width) - 1:
                helper_errors.append("TKD_FIELD_GET on %s gives 0x%x" % (stem, sw["GET_" + stem]))
    report("regmap_helpers", helper_errors)

    sys.exit(0 if all(results) else 1)


if __name__ == "__main__":
    main()
