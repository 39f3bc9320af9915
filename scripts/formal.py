#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys


def options(path):
    mode, depth, engine = None, None, None
    section = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line.strip("[]")
                continue
            if section == "options":
                match = re.match(r"(mode|depth)\s+(\S+)$", line)
                if match and match.group(1) == "mode":
                    mode = match.group(2)
                elif match:
                    depth = int(match.group(2))
            elif section == "engines" and line and engine is None:
                engine = line
    return mode, depth, engine


def run(path, build, timeout):
    name = os.path.splitext(os.path.basename(path))[0]
    mode, depth, engine = options(path)
    if mode not in ("prove", "bmc"):
        print(f"FAIL {name} (mode {mode} not handled)")
        return False
    if mode == "bmc" and depth is None:
        depth = 20
    work = os.path.join(build, name)
    log = work + ".log"
    # sby runs in its own process group, so a time-out also ends the solvers
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", "-d", work, os.path.basename(path)],
                                   cwd=os.path.dirname(path), stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            print(f"FAIL {name} (time-out after {timeout} s)")
            return False
    status = ""
    status_file = os.path.join(work, "status")
    if os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
        status = words[0] if words else ""
    if code != 0 or status != "PASS":
        print(f"FAIL {name} ({status or 'no status'}, see {log})")
        return False

    # a full proof of abc pdr or k-induction has no depth
    if mode == "prove":
        print(f"PASS {name} ({mode} {engine}, depth unbounded)")
    else:
        print(f"PASS {name} ({mode} {engine}, depth {depth})")
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("proofs", nargs="+")
    args = parser.parse_args()

    if shutil.which("sby") is None:
        for path in args.proofs:
            print(f"FAIL {os.path.splitext(os.path.basename(path))[0]} (sby not found on PATH)")
        return 1
    os.makedirs(args.build, exist_ok=True)
    passed = [run(os.path.abspath(path), os.path.abspath(args.build), args.timeout) for path in args.proofs]
    return 0 if all(passed) else 1


if __name__ == "__main__":
    sys.exit(main())
