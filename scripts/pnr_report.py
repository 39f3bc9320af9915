#!/usr/bin/env python3
"""Summarize one layout of make pnr and fail unless it meets the layout acceptance rules.

usage: pnr_report.py <work home> <top>
"""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text(errors="replace")


def corner_report(path):
    figures = {}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        match = re.fullmatch(r"corner (\w+) (setup|hold) (-?\d+\.\d+)", line)
        if match:
            figures[(match[1], match[2])] = float(match[3])
            continue
        match = re.fullmatch(r"(unrouted|unconstrained) (\d+)", line)
        if match:
            figures[match[1]] = int(match[2])
            continue
        raise ReportError(f"{path}: unparsed line: {line}")
    for key in [(corner, check) for corner in CORNERS for check in CHECKS] + ["unrouted", "unconstrained"]:
        if key not in figures:
            raise ReportError(f"{path}: no figure for {key}")
    return figures


def drc_count(report, route_log):
    count = 0
    for line in read(report).splitlines():
        stripped = line.strip()
        if not stripped:
            continue
        if stripped.startswith("violation type:"):
            count += 1
        elif not re.match(r"(srcs:|congestion information:|bbox = )", stripped):
            raise ReportError(f"{report}: unparsed line: {line}")
    totals = re.findall(r"Number of violations = (\d+)", read(route_log))
    if not totals:
        raise ReportError(f"{route_log}: no violation count")
    if int(totals[-1]) != count:
        raise ReportError(f"{report} lists {count} violations, {route_log} ends with {totals[-1]}")
    return count


def cell_figures(final_log):
    text = read(final_log)
    table = re.search(r"Cell type report:\s+Count\s+Area\n(.*?\n\s*Total\s+\d+\s+[\d.]+)", text, re.S)
    if not table:
        raise ReportError(f"{final_log}: no cell type report")
    rows = {}
    for line in table[1].splitlines():
        match = re.fullmatch(r"\s*(\S.*?)\s+(\d+)\s+([\d.]+)", line)
        if not match:
            raise ReportError(f"{final_log}: unparsed cell type line: {line}")
        rows[match[1]] = int(match[2])
    physical = sum(count for name, count in rows.items() if name in ("Fill cell", "Tap cell"))
    area = re.findall(r"Design area ([\d.]+) um\^2 (\d+)% utilization", text)
    if not area:
        raise ReportError(f"{final_log}: no design area")
    return rows["Total"] - physical, rows.get("Macro", 0), float(area[-1][0]), int(area[-1][1])


def run_figures(log_dir):
    seconds = 0.0
    peak = (0, "")
    logs = sorted(path for path in log_dir.glob("*.log") if re.match(r"[1-6]_", path.name))
    if not logs:
        raise ReportError(f"{log_dir}: no step logs")
    for path in logs:
        match = re.search(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*?Peak memory: (\d+)KB", read(path))
        if not match:
            # steps that only copy a database have no timed tool run
            if "Elapsed time" in read(path):
                raise ReportError(f"{path}: unparsed elapsed time")
            continue
        parts = [float(part) for part in match[1].split(":")]
        value = 0.0
        for part in parts:
            value = value * 60 + part
        seconds += value
        peak = max(peak, (int(match[2]), path.stem))
    return seconds, peak


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    work, top = Path(sys.argv[1]), sys.argv[2]
    base = Path("asap7") / top / "base"
    reports, logs = work / "reports" / base, work / "logs" / base
    try:
        figures = corner_report(reports / "7_corners.rpt")
        drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.log")
        cells, macros, area, utilization = cell_figures(logs / "6_report.log")
        seconds, (memory, memory_step) = run_figures(logs)
    except ReportError as error:
        print(f"pnr: FAIL {error}")
        return 1

    print(f"pnr {top}: {cells} cells without tap and fill cells ({macros} macros), design area {area:.1f} um^2 ({utilization}% utilization)")
    for corner in CORNERS:
        print(f"pnr {top}: corner {corner} worst setup slack {figures[(corner, 'setup')]:.2f} ps,"
              f" worst hold slack {figures[(corner, 'hold')]:.2f} ps")
    print(f"pnr {top}: {drc} router DRC violations, {figures['unrouted']} unrouted nets,"
          f" {figures['unconstrained']} unconstrained endpoints")
    print(f"pnr {top}: flow steps took {seconds / 60:.1f} min, peak memory {memory / 1024:.0f} MB ({memory_step})")

    failures = [f"{corner} {check} slack {figures[(corner, check)]:.2f} ps"
                for corner in CORNERS for check in CHECKS if figures[(corner, check)] < 0]
    if drc:
        failures.append(f"{drc} DRC violations")
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} unrouted nets")
    if figures["unconstrained"]:
        failures.append(f"{figures['unconstrained']} unconstrained endpoints")
    if failures:
        print(f"pnr: FAIL {top}: " + ", ".join(failures))
        return 1
    print(f"pnr: PASS {top}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
