#!/usr/bin/env python3
import os
import re
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNIT_DIR = ROOT / "dv" / "unit"
# --coverage builds every bench with coverage in its own tree, and each test writes its data there
COVERAGE = "--coverage" in sys.argv[1:]
BUILD_DIR = ROOT / "build" / ("coverage/unit" if COVERAGE else "unit")
COVERAGE_DIR = ROOT / "build" / "coverage" / "data"
KNOWN_ISSUES = ROOT / "dv" / "known_issues.list"
RESULT_LINE = re.compile(r"^(PASS|FAIL) (\S+)")
# a test area that runs longer than this is killed and counted as failed. The top-level area builds
# its bench and then runs 48 tests of up to about 15 minutes each, one per core.
AREA_TIMEOUT = 3600
# compile jobs of each area's Verilator build, with up to eight areas building at once
COMPILE_JOBS = max(2, (os.cpu_count() or 2) // 2)
LONG_AREAS = ["top", "cyc", "cum", "cap", "car", "llr", "tim", "sch", "mer"]


def read_known_issues():
    known = {}
    if not KNOWN_ISSUES.exists():
        return known
    for line in KNOWN_ISSUES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"{KNOWN_ISSUES}: line without a reason: {line}")
        known[parts[0]] = parts[1]
    return known


def run_area(area):
    log_path = BUILD_DIR / f"{area.name}.log"
    build = BUILD_DIR / area.name
    command = ["make", "-C", str(area), "run", f"BUILD={build}", f"TKD_JOBS={COMPILE_JOBS}"]
    environment = dict(os.environ)
    if COVERAGE:
        command.append("TKD_COVERAGE=1")
        data = COVERAGE_DIR / area.name
        data.mkdir(parents=True, exist_ok=True)
        environment["TKD_COVERAGE_DIR"] = str(data)
    timed_out = False
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=environment)
        try:
            process.wait(timeout=AREA_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            timed_out = True
    results = []
    for line in log_path.read_text(errors="replace").splitlines():
        match = RESULT_LINE.match(line)
        if match:
            results.append((match.group(2), match.group(1) == "PASS"))
    failed_lines = any(not passed for _, passed in results)
    if timed_out:
        results.append((f"{area.name}:timeout", False))
    elif not results or (process.returncode != 0 and not failed_lines):
        results.append((f"{area.name}:run", False))
    return area.name, log_path, results


def main():
    known = read_known_issues()
    # the longest areas start first, so that they do not start last in the pool
    areas = sorted((path.parent for path in UNIT_DIR.glob("*/Makefile")),
                   key=lambda area: (LONG_AREAS.index(area.name) if area.name in LONG_AREAS else len(LONG_AREAS),
                                     area.name))
    if not areas:
        print("no test area found under dv/unit")
        print("0 passed, 0 failed")
        return 1
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    if COVERAGE:
        shutil.rmtree(COVERAGE_DIR, ignore_errors=True)
    jobs = min(8, os.cpu_count() or 1)
    print(f"running {len(areas)} test areas with {jobs} jobs: {' '.join(a.name for a in areas)}")
    sys.stdout.flush()

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = list(pool.map(run_area, areas))

    passed = 0
    unexpected = []
    known_failures = []
    known_passes = []
    seen = set()
    for area, log_path, results in outcomes:
        for name, ok in results:
            seen.add(name)
            if ok:
                passed += 1
                if name in known:
                    known_passes.append(name)
            elif name in known:
                known_failures.append((name, log_path))
            else:
                unexpected.append((name, log_path))

    for name, log_path in known_failures:
        print(f"known failure: {name} ({known[name]}), log {log_path}")
    for name in known_passes:
        print(f"listed in {KNOWN_ISSUES.relative_to(ROOT)} but passed: {name}")
    for name in sorted(set(known) - seen):
        print(f"listed in {KNOWN_ISSUES.relative_to(ROOT)} but not run: {name}")
    for name, log_path in unexpected:
        print(f"FAILED {name}, log {log_path}")
    print(f"{passed} passed, {len(unexpected)} failed")
    if unexpected or passed + len(known_failures) == 0:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
