#!/usr/bin/env python3
"""Merge the coverage files of a make coverage run and report lines, branches and cover points per unit.

usage: coverage.py DATA_DIR OUT_DIR
Fails when no data is found, when a unit is below its bar, when an exclusion has no reason or names a file
that does not exist, and when a cover point was never hit and is not listed with a reason.
"""
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.list"
BAR = 90.0


def read_exclusions():
    files, points, problems = {}, {}, []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            problems.append(f"{EXCLUSIONS.name}:{number}: no reason given for {parts[0]}")
            continue
        name, reason = parts
        if name.startswith("cover:"):
            points[name[len("cover:"):]] = reason
        elif (ROOT / name).is_file():
            files[name] = reason
        else:
            problems.append(f"{EXCLUSIONS.name}:{number}: {name} is not a file of the tree")
    return files, points, problems


def unit_of(path):
    parts = Path(path).parts
    if len(parts) == 2:
        return "top"
    return parts[1]


def rtl_path(path):
    text = str(path)
    index = text.rfind("/rtl/")
    if index >= 0:
        return text[index + 1:]
    return text if text.startswith("rtl/") else None


def parse_info(info):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for raw in info.read_text(errors="replace").splitlines():
        if raw.startswith("SF:"):
            current = rtl_path(raw[3:])
        elif current is None:
            continue
        elif raw.startswith("DA:"):
            number, count = raw[3:].split(",")[:2]
            lines[current][int(number)] = max(lines[current].get(int(number), 0), int(count))
        elif raw.startswith("BRDA:"):
            number, block, branch, taken = raw[5:].split(",")
            key = (int(number), block, branch)
            hits = 0 if taken == "-" else int(taken)
            branches[current][key] = max(branches[current].get(key, 0), hits)
    return lines, branches


# a point of the merged data file: C '<key/value pairs>' count
POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_user_points(merged):
    points = {}
    for raw in merged.read_text(errors="replace").splitlines():
        match = POINT.match(raw)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if not fields.get("page", "").startswith("v_user"):
            continue
        name = point_name(fields)
        points[name] = points.get(name, 0) + int(match.group(2))
    return points


def point_name(fields):
    """A point of a bound checker is named by the checker and its path inside it, so that the same point in
    the unit bench, in the top bench and in every lane instance counts as one."""
    hierarchy = fields.get("h", "?").replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    # a parameterized checker has its parameters appended to the module name
    checker = fields.get("page", "")[len("v_user/"):].split("__", 1)[0]
    marker = f".u_{checker}."
    if checker and marker in hierarchy:
        return f"{checker}.{hierarchy.rsplit(marker, 1)[1]}"
    return f"{hierarchy}:{fields.get('o', '?')}"


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    data, out = Path(sys.argv[1]), Path(sys.argv[2])
    files = sorted(data.rglob("*.dat"))
    if not files:
        print(f"coverage: no coverage data under {data}")
        return 1
    out.mkdir(parents=True, exist_ok=True)
    info, merged = out / "coverage.info", out / "merged.dat"
    for command in (["verilator_coverage", "--write-info", str(info)], ["verilator_coverage", "--write", str(merged)]):
        result = subprocess.run(command + [str(path) for path in files], capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            print(f"coverage: {command[0]} failed")
            return 1

    excluded, excluded_points, problems = read_exclusions()
    lines, branches = parse_info(info)
    if not lines:
        problems.append("no line of rtl/ in the coverage data")

    totals = defaultdict(lambda: [0, 0, 0, 0])
    for path in sorted(set(lines) | set(branches)):
        if path in excluded:
            continue
        row = totals[unit_of(path)]
        row[0] += sum(1 for count in lines[path].values() if count > 0)
        row[1] += len(lines[path])
        row[2] += sum(1 for count in branches[path].values() if count > 0)
        row[3] += len(branches[path])

    report = [f"coverage from {len(files)} test files, bar {BAR:.0f}% of lines and of branches per unit",
              f"{'unit':<8} {'lines':>16} {'branches':>16}"]
    overall = [0, 0, 0, 0]
    for unit in sorted(totals):
        row = totals[unit]
        overall = [a + b for a, b in zip(overall, row)]
        line_pct, branch_pct = percent(row[0], row[1]), percent(row[2], row[3])
        mark = "" if line_pct >= BAR and branch_pct >= BAR else "  below the bar"
        if mark:
            problems.append(f"unit {unit}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")
        report.append(f"{unit:<8} {row[0]:>6}/{row[1]:<6} {line_pct:5.1f}% {row[2]:>6}/{row[3]:<6} {branch_pct:5.1f}%{mark}")
    line_pct, branch_pct = percent(overall[0], overall[1]), percent(overall[2], overall[3])
    report.append(f"{'overall':<8} {overall[0]:>6}/{overall[1]:<6} {line_pct:5.1f}% {overall[2]:>6}/{overall[3]:<6} {branch_pct:5.1f}%")
    if line_pct < BAR or branch_pct < BAR:
        problems.append(f"overall: lines {line_pct:.1f}%, branches {branch_pct:.1f}%")

    points = parse_user_points(merged)
    report.append(f"cover points: {len(points)}, {sum(1 for count in points.values() if count > 0)} hit")
    for name, count in sorted(points.items()):
        reason = excluded_points.get(name)
        report.append(f"  {name}: {count}" + (f" (listed: {reason})" if reason else ""))
        if count == 0 and reason is None:
            problems.append(f"cover point {name} never hit")
    if not points:
        problems.append("no cover point in the coverage data")

    report += [f"FAIL {problem}" for problem in problems]
    report.append("coverage: " + ("below the bar or incomplete" if problems else "every unit at the bar"))
    (out / "coverage.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
