#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
BUILD = os.path.join(ROOT, "build", "mutants")

UNITS = ["ddc", "psd", "reg", "dma", "llr", "cap", "tim", "car", "cyc", "cum"]
SEED = "teakwood-mutants-1"
PER_CLASS = 15
PER_UNIT_CLASS = 2
HEADER = ("# deliberate test bugs: each row is applied to a temporary copy of rtl/ by "
          "scripts/mutants.py run, never to the product")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old_text", "new_text", "test_area", "test"]

# binary built by each unit's bench, relative to its BUILD folder
BINARY = {"cap": "array/Vtkd_cap", "cyc": "Vtb_cyc_top", "cum": "Vtb_cum_top"}
# benches that run every test in one process and take no +test
SINGLE_PROCESS = {"ddc", "psd"}

# operators, tried in this order; the first that matches the line is used
def swap_ternary(text):
    match = re.fullmatch(r"(.*?\?)\s*([^?:]+?)\s*:\s*([^?:;]+?)\s*", text)
    if not match:
        return None
    return f"{match.group(1)} {match.group(3)} : {match.group(2)}"


def shift_more(match):
    return f">> {int(match.group(1)) + 1}"


OPERATORS = [
    ("eq_to_ne", r"==", lambda m: "!="),
    ("ne_to_eq", r"!=", lambda m: "=="),
    ("lt_to_le", r"(?<![<])<(?![<=])", lambda m: "<="),
    ("gt_to_ge", r"(?<![>=])>(?![>=])", lambda m: ">="),
    ("le_to_lt", r"<=", lambda m: "<"),
    ("and_to_or", r"&&", lambda m: "||"),
    ("or_to_and", r"\|\|", lambda m: "&&"),
    ("add_to_sub", r"(?<![+])\+(?![+:])", lambda m: "-"),
    ("sub_to_add", r"(?<![-])-(?![-:>])", lambda m: "+"),
    ("drop_not", r"[~!](?!=)", lambda m: ""),
    ("bit_flip", r"1'b[01]", lambda m: "1'b0" if m.group(0) == "1'b1" else "1'b1"),
    ("const_inc", r"(?<![\w'.$])\d+(?![\w'.])", lambda m: str(int(m.group(0)) + 1)),
    ("swap_ternary", None, swap_ternary),
    ("shift_inc", r">>\s*(\d+)", shift_more),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|_vld|_rdy|enable|_en\b|_en_|flag|count|cnt|ptr|pointer|addr|busy|done|start|"
    r"last|first|index|_idx|req|ack|full|empty|lock|pend|active|hold|epoch|level|wrap|stall|"
    r"write|read|wr_|_wr\b|rd_|_rd\b|_we\b|_sel|mode|abort|irq|err|commit|release|overflow|drop|open|"
    r"apply|started|take|issue|job|_go\b|held|hold|push|pop|done|tag", re.I)
SKIP_START = re.compile(
    r"\s*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|`|//|/\*|\*|module|"
    r"endmodule|always|initial|generate|endgenerate|for\s*\(|function|endfunction|begin|end\b|"
    r"case\b|casez\b|endcase|default\s*:\s*(begin)?\s*$|\.|\)|#)")


def strip_comment(text):
    return text.split("//")[0].rstrip()


def regions(text):
    # span of the line that may be mutated: the condition, or the right-hand side
    cond = re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", text)
    if cond:
        depth = 0
        for index in range(cond.end() - 1, len(text)):
            depth += {"(": 1, ")": -1}.get(text[index], 0)
            if depth == 0:
                return cond.end(), index
        return None
    body = text
    label = re.match(r"\s*[\w'., ]+:(?!:)\s*", text)
    offset = label.end() if label and "?" not in text[:label.end()] else 0
    body = text[offset:]
    assign = re.match(r"\s*(assign\s+)?[\w\[\]:+\-*' {},.]+?\s*(<=|=)(?!=)", body)
    if not assign or not body.rstrip().endswith(";"):
        return None
    return offset + assign.end(), len(text.rstrip()) - 1


def mask_brackets(text, start, end):
    # part selects and widths are left alone so that a mutant still builds
    masked = list(text)
    depth = 0
    for index, char in enumerate(text):
        if char == "[":
            depth += 1
        if depth or index < start or index >= end:
            masked[index] = "\0"
        if char == "]":
            depth -= 1
    for match in re.finditer(r"\{\s*(\([^{}]*\)|\w+)\s*\{", text):
        masked[match.start():match.end()] = "\0" * (match.end() - match.start())
    return "".join(masked)


def mutate(text):
    code = strip_comment(text)
    span = regions(code)
    if not span:
        return None
    start, end = span
    masked = mask_brackets(code, start, end)
    for name, pattern, replace in OPERATORS:
        if pattern is None:
            if "?" not in masked:
                continue
            changed = replace(code[start:end])
            if changed and changed != code[start:end]:
                return name, code[:start] + changed + text[end:]
            continue
        for match in re.finditer(pattern, masked):
            if "\0" in match.group(0):
                continue
            real = re.match(pattern, code[match.start():])
            new = code[:match.start()] + replace(real) + text[match.start() + len(real.group(0)):]
            return name, new
    return None


def module_lines(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    if any("generated" in line.lower() for line in lines[:5]):
        return
    in_body = in_header = False
    in_block_comment = False
    reset_indent = None
    for number, line in enumerate(lines, 1):
        if in_block_comment:
            in_block_comment = "*/" not in line
            continue
        if line.strip().startswith("/*"):
            in_block_comment = "*/" not in line
            continue
        if re.match(r"\s*module\b", line):
            in_header = True
            continue
        if in_header:
            in_header = not re.search(r"\)\s*;", line)
            in_body = not in_header
            continue
        if re.match(r"\s*endmodule", line):
            in_body = False
        # reset branches are left out, datapath never relies on its reset value
        indent = len(line) - len(line.lstrip())
        if reset_indent is not None:
            if line.strip() and indent <= reset_indent and re.match(r"\s*end\b", line):
                reset_indent = None
            continue
        if re.match(r"\s*if\s*\(\s*!\s*\w*rst_n\w*\s*\)", line):
            reset_indent = indent
            continue
        if in_body and line.strip() and not SKIP_START.match(line):
            yield number, line


def classify(text):
    code = strip_comment(text)
    if re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", code):
        return "control"
    target = re.split(r"<=|(?<![=!<>])=(?!=)", code)[0]
    return "control" if CONTROL_WORDS.search(target) else "datapath"


def candidates(units):
    rows = []
    for unit in units:
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".v"):
                continue
            path = os.path.join(folder, name)
            for number, line in module_lines(path):
                result = mutate(line)
                if result:
                    rows.append((unit, f"rtl/{unit}/{name}", number, classify(line), result[0], line, result[1]))
    return rows


def shuffled(items):
    # shuf with a random source made from the fixed seed, so the draw is reproducible
    os.makedirs(BUILD, exist_ok=True)
    source = os.path.join(BUILD, "random_source")
    with open(source, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{SEED}:{block}".encode()).digest())
    text = "".join(f"{index}\n" for index in range(len(items)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text, capture_output=True,
                           text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]
    for row in rows:
        if len(row) != len(COLUMNS):
            sys.exit(f"mutants: unparsed row {row.get('id')} in {TABLE}")
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write(HEADER + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def default_test(unit):
    makefile = os.path.join(ROOT, "dv", "unit", unit, "Makefile")
    with open(makefile) as handle:
        text = handle.read().replace("\\\n", " ")
    return re.search(r"^TESTS\s*:?=\s*(\S+)", text, re.M).group(1)


def draw(args):
    rows = read_table()
    done = {row["unit"] for row in rows}
    units = [unit for unit in args.units if unit not in done]
    if not units:
        print("mutants: every requested unit already has rows, nothing drawn")
        return 0
    pool = candidates(units)
    quota = {"control": PER_CLASS, "datapath": PER_CLASS} if args.count is None else \
        {"control": args.count // 2, "datapath": args.count - args.count // 2}
    picked = []
    for kind in ("control", "datapath"):
        taken = {}
        for item in shuffled([item for item in pool if item[3] == kind]):
            if len([p for p in picked if p[3] == kind]) == quota[kind]:
                break
            if taken.get(item[0], 0) < PER_UNIT_CLASS:
                taken[item[0]] = taken.get(item[0], 0) + 1
                picked.append(item)
    picked.sort(key=lambda item: (UNITS.index(item[0]) if item[0] in UNITS else 99, item[1], item[2]))
    start = max([int(row["id"][1:]) for row in rows], default=0)
    for offset, (unit, path, number, kind, operator, old, new) in enumerate(picked, 1):
        rows.append({"id": f"m{start + offset:03d}", "unit": unit, "file": path, "line": number,
                     "class": kind, "operator": operator, "old_text": old.strip(), "new_text": new.strip(),
                     "test_area": f"dv/unit/{unit}", "test": default_test(unit)})
    write_table(rows)
    print(f"mutants: {len(pool)} candidate lines, {len(picked)} rows added to {TABLE}")
    return 0


def known_issues():
    path = os.path.join(ROOT, "dv", "known_issues.list")
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def run_one(row, timeout, baseline=False):
    # a test that already fails on main would count every mutant as killed
    if row["test"] in known_issues():
        return "ERROR", "test is on the known-issues list"
    work = tempfile.mkdtemp(prefix=f"tkd_mutant_{row['id']}_", dir="/tmp")
    try:
        for folder in ("rtl", "dv", "sw"):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder), symlinks=True,
                            ignore=shutil.ignore_patterns("obj_dir", "__pycache__"))
        path = os.path.join(work, row["file"])
        with open(path) as handle:
            lines = handle.read().split("\n")
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old_text"]:
            return "ERROR", "NOT APPLIED"
        if baseline:
            row = dict(row, new_text=row["old_text"], id=row["id"] + "_base")
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new_text"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))

        unit = row["unit"]
        build = os.path.join(BUILD, row["id"])
        shutil.rmtree(build, ignore_errors=True)
        binary = os.path.join(build, BINARY.get(unit, f"Vtkd_{unit}"))
        bench = os.path.join(work, row["test_area"])
        with open(os.path.join(BUILD, f"{row['id']}.log"), "w") as log:
            made = subprocess.run(["make", "--no-print-directory", "-C", bench, f"BUILD={build}",
                                   f"PYTHON={sys.executable}", binary]
                                  + (["cases"] if unit in SINGLE_PROCESS else []),
                                  stdout=log, stderr=subprocess.STDOUT)
        if made.returncode != 0:
            return "ERROR", "build failed"

        command = [binary, "+verilator+rand+reset+2", "+verilator+seed+1", f"+test={row['test']}"]
        try:
            result = subprocess.run(command, capture_output=True, text=True, errors="replace",
                                    timeout=timeout, cwd=build)
        except subprocess.TimeoutExpired:
            return "ERROR", f"wall-clock time-out after {timeout} s"
        output = result.stdout + result.stderr
        with open(os.path.join(build, f"{row['test']}.log"), "w") as handle:
            handle.write(output)
        verdicts = re.findall(rf"^(PASS|FAIL) {re.escape(row['test'])}\s*$", output, re.M)
        if baseline:
            passed = verdicts == ["PASS"] and (result.returncode == 0 or unit in SINGLE_PROCESS)
            return ("PASS", "") if passed else ("FAIL", f"exit {result.returncode}")
        if "FAIL" in verdicts:
            return "KILLED", ""
        if verdicts == ["PASS"] and result.returncode == 0:
            return "SURVIVED", ""
        if verdicts == ["PASS"] and unit in SINGLE_PROCESS:
            return "SURVIVED", "another test in the binary failed"
        if not verdicts and result.returncode != 0:
            return "KILLED", f"exit {result.returncode} before a verdict"
        return "ERROR", f"unparsed result, exit {result.returncode}"
    finally:
        shutil.rmtree(work, ignore_errors=True)


def prove(row):
    # equivalence of a survivor with its original line, by the eqy script dv/mutants/<id>.eqy
    script = os.path.join(ROOT, "dv", "mutants", f"{row['id']}.eqy")
    if not os.path.exists(script):
        return None
    work = os.path.join(BUILD, "eqy", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl", "include"), os.path.join(work, "include"))
    shutil.copy(os.path.join(ROOT, row["file"]), os.path.join(work, "gold.v"))
    with open(os.path.join(work, "gold.v")) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if lines[number - 1].strip() != row["old_text"]:
        return False
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new_text"]
    with open(os.path.join(work, "mutant.v"), "w") as handle:
        handle.write("\n".join(lines))
    shutil.copy(script, work)
    with open(os.path.join(work, "eqy.log"), "w") as log:
        result = subprocess.run(["eqy", "-f", os.path.basename(script)], cwd=work, stdout=log,
                                stderr=subprocess.STDOUT)
    with open(os.path.join(work, "eqy.log")) as handle:
        text = handle.read()
    return result.returncode == 0 and "Successfully proved designs equivalent" in text


def run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, _, reason = line.rstrip("\n").partition("\t")
                    waived[ident] = reason
    if len(waived) > 2 or any(not reason.strip() for reason in waived.values()):
        print(f"mutants: {WAIVERS} must hold at most two waivers, each with a reason")
        return 1
    os.makedirs(BUILD, exist_ok=True)
    began = time.time()
    failed = False
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, args.timeout, args.baseline): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, reason = future.result()
            if verdict == "SURVIVED" and not args.baseline:
                proved = prove(row)
                if proved is not None:
                    reason = "equivalent, proved by eqy" if proved else "eqy did not prove equivalence"
            counts[verdict] = counts.get(verdict, 0) + 1
            note = " waived" if verdict == "SURVIVED" and row["id"] in waived else ""
            if reason == "equivalent, proved by eqy":
                note = " equivalent"
                reason = "proved by eqy"
            if args.baseline:
                failed = failed or verdict != "PASS"
                print(f"{verdict} {row['id']} unmutated {row['test']}" + (f" {reason}" if reason else ""), flush=True)
                continue
            print(f"{verdict} {row['id']}{note}" + (f" {reason}" if reason else ""), flush=True)
            if verdict == "ERROR" or (verdict == "SURVIVED" and not note):
                failed = True
    keys = ("PASS", "FAIL", "ERROR") if args.baseline else ("KILLED", "SURVIVED", "ERROR")
    summary = ", ".join(f"{counts.get(key, 0)} {key.lower()}" for key in keys)
    print(f"mutants: {len(rows)} rows, {summary}, {time.time() - began:.0f} s with {args.jobs} jobs")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(prog="mutants.py")
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--units", nargs="+", default=UNITS)
    drawing.add_argument("--count", type=int)
    drawing.add_argument("--list", action="store_true")
    running = commands.add_parser("run")
    running.add_argument("ids", nargs="*")
    running.add_argument("-j", "--jobs", type=int, default=4)
    running.add_argument("--timeout", type=int, default=600)
    running.add_argument("--test", help="run this test instead of the one in the table")
    running.add_argument("--baseline", action="store_true", help="run each row's test on the unmutated copy")
    args = parser.parse_args()
    if args.command == "draw" and args.list:
        for item in candidates(args.units):
            print("\t".join(str(field) for field in item[:5]) + "\t" + item[5].strip() + "\t" + item[6].strip())
        return 0
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
