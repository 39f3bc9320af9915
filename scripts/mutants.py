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

UNITS = ["ddc", "psd", "reg", "dma", "llr", "cap", "tim", "car", "cyc", "cum", "sch", "top"]
SEED = "teakwood-mutants-1"
PER_CLASS = 15
PER_UNIT_CLASS = 2
HEADER = ("# deliberate test bugs: each row is applied to a temporary copy of rtl/ by "
          "scripts/mutants.py run, never to the product")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old_text", "new_text", "test_area", "test"]

# binary built by each unit's bench, relative to its BUILD folder
BINARY = {"cap": "array/Vtkd_cap", "cyc": "Vtb_cyc_top", "cum": "Vtb_cum_top"}
# units whose RTL is not a folder of rtl/
UNIT_FILES = {"top": ["rtl/tkd_top.v"]}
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
        for relative in unit_files(unit):
            for number, line in module_lines(os.path.join(ROOT, relative)):
                result = mutate(line)
                if result:
                    rows.append((unit, relative, number, classify(line), result[0], line, result[1]))
    return rows


def unit_files(unit, root=ROOT):
    if unit in UNIT_FILES:
        return list(UNIT_FILES[unit])
    folder = os.path.join(root, "rtl", unit)
    return [f"rtl/{unit}/{name}" for name in sorted(os.listdir(folder)) if name.endswith(".v")]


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


def unit_tests(unit, bench=None):
    makefile = os.path.join(ROOT, "dv", "unit", unit, "Makefile")
    with open(makefile) as handle:
        text = handle.read().replace("\\\n", " ")
    listed = re.search(r"^TESTS\s*:?=(.*)$", text, re.M)
    if listed:
        return listed.group(1).split()
    # the top-level bench lists its tests itself
    binary = bench or os.path.join(ROOT, "build", "unit", unit, BINARY.get(unit, f"Vtkd_{unit}"))
    if not os.path.exists(binary):
        sys.exit(f"mutants: {binary} is needed to list the tests of {unit}, build it with "
                 f"make -C dv/unit/{unit} build")
    output = subprocess.run([binary, "+list"], capture_output=True, text=True, check=True).stdout
    return output.split()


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
    tests = {unit: unit_tests(unit, args.bench) for unit in units}
    for offset, (unit, path, number, kind, operator, old, new) in enumerate(picked, 1):
        text = with_context(read_lines(os.path.join(ROOT, path)), number)
        if text is None:
            sys.exit(f"mutants: no context makes {path}:{number} unique")
        rows.append({"id": f"m{start + offset:03d}", "unit": unit, "file": path, "line": number,
                     "class": kind, "operator": operator, "old_text": text, "new_text": new.strip(),
                     "test_area": f"dv/unit/{unit}", "test": tests[unit][0]})
    write_table(rows)
    print(f"mutants: {len(pool)} candidate lines, {len(picked)} rows added to {TABLE}")
    for unit in units:
        print(f"mutants: tests of {unit}: {' '.join(tests[unit])}")
    return 0


GONE = "old text is on no line"
# old text may begin with the lines above the row's line that make it unique, each ended by this mark
CONTEXT_MARK = "\\n"


def significant(lines):
    # (number, stripped text) of the lines that hold code, the ones that context is matched against
    return [(index, line.strip()) for index, line in enumerate(lines, 1)
            if line.strip() and not line.strip().startswith("//")]


def matches(lines, text):
    # numbers of the lines that hold the row's text, with its context right above
    wanted = text.split(CONTEXT_MARK)
    code = significant(lines)
    found = []
    for position in range(len(wanted) - 1, len(code)):
        if [line for _, line in code[position - len(wanted) + 1:position + 1]] == wanted:
            found.append(code[position][0])
    return found


def with_context(lines, number):
    # the line's text, preceded by as many lines as make it unique in the file
    code = significant(lines)
    position = [index for index, _ in code].index(number)
    for size in range(position + 1):
        text = CONTEXT_MARK.join(line for _, line in code[position - size:position + 1])
        if matches(lines, text) == [number]:
            return text
    return None


def read_lines(path):
    with open(path) as handle:
        return handle.read().split("\n")


def locate(row, root):
    # the one line that holds the row's old text, in the row's own file or else in another file of
    # its unit. Two or more such lines are an error, as is a line in a reset branch, which the draw
    # never takes.
    own = row["file"]
    places = []
    if os.path.exists(os.path.join(root, own)):
        places = [(own, index) for index in matches(read_lines(os.path.join(root, own)), row["old_text"])]
    if not places:
        for relative in unit_files(row["unit"], root):
            if relative != own:
                places += [(relative, index) for index in
                           matches(read_lines(os.path.join(root, relative)), row["old_text"])]
    where = "its file" if places and places[0][0] == own else f"unit {row['unit']}"
    if not places:
        return None, None, f"{row['id']}: {GONE} of {own} or unit {row['unit']}"
    if len(places) > 1:
        lines = ", ".join(f"{relative}:{index}" for relative, index in places)
        return None, None, (f"{row['id']}: old text stands on {len(places)} lines of {where} ({lines}), "
                            f"give it the lines above as context")
    relative, index = places[0]
    if index not in {number for number, _ in module_lines(os.path.join(root, relative))}:
        return None, None, f"{row['id']}: old text is on {relative}:{index}, a line the draw never takes"
    if (relative, index) == (own, int(row["line"])):
        return relative, index, ""
    return relative, index, f"moved from {own}:{row['line']} to {relative}:{index}"


def known_issues():
    path = os.path.join(ROOT, "dv", "known_issues.list")
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}


def bench_makefile(unit):
    with open(os.path.join(ROOT, "dv", "unit", unit, "Makefile")) as handle:
        return handle.read()


def prepare_cases(units):
    # scenario files are made once per unit and linked into every build of that unit. They go to
    # the folder of make test, where make ci has already made them.
    made = {}
    os.makedirs(os.path.join(BUILD, "cases"), exist_ok=True)
    for unit in sorted(units):
        if not re.search(r"^cases:", bench_makefile(unit), re.M):
            continue
        build = os.path.join(ROOT, "build", "unit", unit)
        os.makedirs(build, exist_ok=True)
        with open(os.path.join(BUILD, "cases", f"{unit}.log"), "w") as log:
            result = subprocess.run(["make", "--no-print-directory", "-C", os.path.join(ROOT, "dv", "unit", unit),
                                     f"BUILD={build}", f"PYTHON={sys.executable}", "cases"],
                                    stdout=log, stderr=subprocess.STDOUT)
        made[unit] = (os.path.join(build, "cases"), result.returncode == 0)
    return made


def run_one(row, timeout, cases, baseline=False):
    began = time.time()
    verdict, reason = run_row(row, timeout, cases, baseline)
    return verdict, reason, time.time() - began


def run_row(row, timeout, cases, baseline):
    # a test that already fails on main would count every mutant as killed
    if row["test"] in known_issues():
        return "ERROR", "test is on the known-issues list"
    unit = row["unit"]
    if unit in cases and not cases[unit][1]:
        return "ERROR", f"scenario files of {unit} not made, see {BUILD}/cases/{unit}.log"
    work = tempfile.mkdtemp(prefix=f"tkd_mutant_{row['id']}_", dir="/tmp")
    try:
        # only rtl/ is copied: the bench, models and checkers of the tree build against it, so that
        # the compiler cache filled by the unit tests serves every file the row leaves unchanged
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"), symlinks=True)
        relative, number, note = locate(row, work)
        if relative is None:
            return "ERROR", f"not applied, {note}"
        path = os.path.join(work, relative)
        with open(path) as handle:
            lines = handle.read().split("\n")
        if not baseline:
            indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
            lines[number - 1] = indent + row["new_text"]
            with open(path, "w") as handle:
                handle.write("\n".join(lines))

        build = os.path.join(BUILD, row["id"] + ("_base" if baseline else ""))
        shutil.rmtree(build, ignore_errors=True)
        os.makedirs(build)
        if unit in cases:
            os.symlink(cases[unit][0], os.path.join(build, "cases"))
        binary = os.path.join(build, BINARY.get(unit, f"Vtkd_{unit}"))
        bench = os.path.join(ROOT, row["test_area"])
        # one compile process per row, so that the job count caps the whole run
        build_log = os.path.join(build, "make.log")
        with open(build_log, "w") as log:
            made = subprocess.run(["make", "--no-print-directory", "-C", bench, f"BUILD={build}",
                                   f"PYTHON={sys.executable}", f"TKD_RTL={os.path.join(work, 'rtl')}",
                                   "TKD_JOBS=1", binary],
                                  stdout=log, stderr=subprocess.STDOUT)
        if made.returncode != 0:
            with open(build_log, errors="replace") as handle:
                text = handle.read()
            # only an error at the changed line makes the row one that does not build
            if not baseline and f"{relative}:{number}:" in text:
                return "NOBUILD", f"{relative}:{number} rejected, see {build_log}"
            return "ERROR", f"bench build failed away from the row, see {build_log}"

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
        moved = f", {note}" if note else ""
        if baseline:
            passed = verdicts == ["PASS"] and (result.returncode == 0 or unit in SINGLE_PROCESS)
            return ("PASS", note) if passed else ("FAIL", f"exit {result.returncode}{moved}")
        if "FAIL" in verdicts:
            return "KILLED", f"FAIL {row['test']}{moved}"
        if verdicts == ["PASS"] and result.returncode == 0:
            return "SURVIVED", note
        if verdicts == ["PASS"] and unit in SINGLE_PROCESS:
            return "SURVIVED", f"another test in the binary failed{moved}"
        if not verdicts and result.returncode != 0:
            return "KILLED", f"exit {result.returncode} before a verdict{moved}"
        return "ERROR", f"unparsed result, exit {result.returncode}{moved}"
    finally:
        shutil.rmtree(work, ignore_errors=True)


def prove(row):
    # equivalence of a survivor with its original line, by the eqy script dv/mutants/<id>.eqy
    script = os.path.join(ROOT, "dv", "mutants", f"{row['id']}.eqy")
    if not os.path.exists(script):
        return None
    relative, number, _ = locate(row, ROOT)
    if relative is None:
        return False
    work = os.path.join(BUILD, "eqy", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl", "include"), os.path.join(work, "include"))
    shutil.copy(os.path.join(ROOT, relative), os.path.join(work, "gold.v"))
    with open(os.path.join(work, "gold.v")) as handle:
        lines = handle.read().split("\n")
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new_text"]
    with open(os.path.join(work, "mutant.v"), "w") as handle:
        handle.write("\n".join(lines))
    # whole trees for scripts that read more than the changed file
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "gold", "rtl"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "gate", "rtl"))
    shutil.copy(os.path.join(work, "mutant.v"), os.path.join(work, "gate", relative))
    for name in os.listdir(os.path.dirname(script)):
        if name.startswith(row["id"] + "_"):
            shutil.copy(os.path.join(os.path.dirname(script), name), work)
    shutil.copy(script, work)
    with open(os.path.join(work, "eqy.log"), "w") as log:
        result = subprocess.run(["eqy", "-f", os.path.basename(script)], cwd=work, stdout=log,
                                stderr=subprocess.STDOUT)
    with open(os.path.join(work, "eqy.log")) as handle:
        text = handle.read()
    return result.returncode == 0 and "Successfully proved designs equivalent" in text


def read_waivers():
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, _, reason = line.rstrip("\n").partition("\t")
                    waived[ident] = reason
    return waived


def run(args):
    rows = read_table()
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            print(f"mutants: no row {' '.join(sorted(unknown))} in {TABLE}")
            return 1
        rows = [row for row in rows if row["id"] in args.ids]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.test:
        rows = [dict(row, test=args.test) for row in rows]
    if not rows:
        print("mutants: no row selected")
        return 1
    waived = read_waivers()
    if len(waived) > 2 or any(not reason.strip() for reason in waived.values()):
        print(f"mutants: {WAIVERS} must hold at most two waivers, each with a reason")
        return 1
    os.makedirs(BUILD, exist_ok=True)
    began = time.time()
    cases = prepare_cases({row["unit"] for row in rows})
    print(f"mutants: {len(rows)} rows of {' '.join(sorted({row['unit'] for row in rows}))}, "
          f"{args.jobs} jobs, scenario files made in {time.time() - began:.0f} s", flush=True)
    # rows of the top-level bench take several times longer than a unit row, so they start first
    rows.sort(key=lambda row: row["unit"] != "top")
    failed = False
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, args.timeout, cases, args.baseline): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, reason, seconds = future.result()
            label = {"KILLED": "killed", "SURVIVED": "survived", "NOBUILD": "does not build",
                     "ERROR": "error", "PASS": "passed unmutated", "FAIL": "failed unmutated"}[verdict]
            if verdict == "SURVIVED" and not args.baseline:
                proved = prove(row)
                if proved:
                    verdict, label = "EQUIVALENT", "survived, proved equivalent by eqy"
                elif proved is False:
                    reason = "eqy did not prove equivalence" + (f", {reason}" if reason else "")
                elif row["id"] in waived:
                    verdict, label = "WAIVED", "survived, waived"
            counts[verdict] = counts.get(verdict, 0) + 1
            if args.baseline:
                failed = failed or verdict != "PASS"
            else:
                failed = failed or verdict in ("SURVIVED", "NOBUILD", "ERROR")
            print(f"{verdict} {row['id']} {row['unit']} {row['test']}: {label}"
                  + (f" ({reason})" if reason else "") + f", {seconds:.0f} s", flush=True)
    keys = ("PASS", "FAIL", "ERROR") if args.baseline else \
        ("KILLED", "EQUIVALENT", "WAIVED", "SURVIVED", "NOBUILD", "ERROR")
    summary = ", ".join(f"{counts.get(key, 0)} {key.lower()}" for key in keys)
    print(f"mutants: {len(rows)} rows, {summary}, {time.time() - began:.0f} s with {args.jobs} jobs")
    return 1 if failed else 0


def sync(args):
    # rows whose exact old text moved within the unit follow it, rows whose line is gone leave
    rows = read_table()
    kept = []
    changed = False
    for row in rows:
        relative, number, note = locate(row, ROOT)
        if relative is None and GONE in note and args.drop_gone:
            print(f"mutants: {row['id']} leaves the table, line gone from {row['file']}:{row['line']}")
            changed = True
            continue
        if relative is None:
            print(f"mutants: {note}")
        elif note:
            print(f"mutants: {row['id']} {note}")
            row = dict(row, file=relative, line=number)
            changed = True
        kept.append(row)
    if changed:
        write_table(kept)
    return 0


def check(args):
    # every row must name exactly one line, so that run and sync never guess
    rows = read_table()
    if not rows:
        print(f"mutants: no rows in {TABLE}")
        return 1
    errors = 0
    for row in rows:
        relative, _, note = locate(row, ROOT)
        if relative is None:
            print(f"mutants: ERROR {note}")
            errors += 1
        elif note:
            print(f"mutants: {row['id']} {note}")
    waived = read_waivers()
    unknown = sorted(set(waived) - {row["id"] for row in rows})
    if unknown:
        print(f"mutants: ERROR waiver of no row: {' '.join(unknown)}")
        errors += 1
    if len(waived) > 2 or any(not reason.strip() for reason in waived.values()):
        print(f"mutants: ERROR {WAIVERS} must hold at most two waivers, each with a reason")
        errors += 1
    print(f"mutants: {len(rows)} rows, {errors} errors")
    return 1 if errors else 0


def main():
    parser = argparse.ArgumentParser(prog="mutants.py")
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--units", nargs="+", default=UNITS)
    drawing.add_argument("--count", type=int)
    drawing.add_argument("--list", action="store_true")
    drawing.add_argument("--bench", help="built bench that lists its tests with +list")
    running = commands.add_parser("run")
    running.add_argument("ids", nargs="*")
    running.add_argument("--units", nargs="+", help="run only the rows of these units")
    running.add_argument("-j", "--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=600)
    running.add_argument("--test", help="run this test instead of the one in the table")
    running.add_argument("--baseline", action="store_true", help="run each row's test on the unmutated copy")
    commands.add_parser("check")
    syncing = commands.add_parser("sync")
    syncing.add_argument("--drop-gone", action="store_true", help="remove rows whose line is gone")
    args = parser.parse_args()
    if args.command == "draw" and args.list:
        for item in candidates(args.units):
            print("\t".join(str(field) for field in item[:5]) + "\t" + item[5].strip() + "\t" + item[6].strip())
        return 0
    return {"draw": draw, "run": run, "sync": sync, "check": check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
