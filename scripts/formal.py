#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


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


def relocate(path, build, rtl):
    # the proof read against another rtl/ tree, its other files from the proof folder
    folder = os.path.dirname(path)
    lines = []
    section = None
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if text.startswith("["):
                section = text.strip("[]")
            elif section == "files" and text and not text.startswith("#"):
                source = os.path.normpath(os.path.join(folder, text))
                tree = os.path.normpath(os.path.join(folder, "..", "..", "rtl"))
                if source.startswith(tree + os.sep):
                    source = os.path.join(rtl, os.path.relpath(source, tree))
                line = source + "\n"
            lines.append(line)
    copy = os.path.join(build, os.path.basename(path))
    with open(copy, "w") as handle:
        handle.writelines(lines)
    return copy


def prove(path, build, timeout, rtl=None):
    # the verdict PASS, FAIL (a counterexample) or ERROR, with a reason
    name = os.path.splitext(os.path.basename(path))[0]
    mode, depth, engine = options(path)
    if mode not in ("prove", "bmc"):
        return "ERROR", f"mode {mode} not handled"
    work = os.path.join(build, name)
    log = work + ".log"
    script = relocate(path, build, os.path.abspath(rtl)) if rtl else path
    began = time.time()
    # sby runs in its own process group, so a time-out also ends the solvers
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", "-d", work, os.path.basename(script)],
                                   cwd=os.path.dirname(script), stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return "ERROR", f"time-out after {timeout} s"
    seconds = time.time() - began
    status = ""
    status_file = os.path.join(work, "status")
    if os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
        status = words[0] if words else ""
    if status == "FAIL":
        return "FAIL", f"counterexample, see {log}"
    if code != 0 or status != "PASS":
        return "ERROR", f"{status or 'no status'}, see {log}"

    # a full proof of abc pdr or k-induction has no depth
    if mode == "prove":
        return "PASS", f"{mode} {engine}, depth unbounded, {seconds:.0f} s"
    return "PASS", f"{mode} {engine}, depth {depth if depth is not None else 20}, {seconds:.0f} s"


def run(path, build, timeout):
    name = os.path.splitext(os.path.basename(path))[0]
    verdict, reason = prove(path, build, timeout)
    print(f"{'PASS' if verdict == 'PASS' else 'FAIL'} {name} ({reason})", flush=True)
    return verdict == "PASS"


def mutant(args):
    # One proof on the rtl/ copy of a mutant row, answered as a unit bench answers scripts/mutants.py.
    # An undecided proof prints no verdict and exits 0, which that script counts as an error, not a kill.
    name = next((arg.split("=", 1)[1] for arg in args.proofs if arg.startswith("+test=")), None)
    if name is None:
        print("formal: no +test=<proof> given")
        return 0
    path = os.path.join(ROOT, "dv", "formal", name + ".sby")
    if not os.path.exists(path) or shutil.which("sby") is None:
        print(f"formal: {path} or sby not found, no verdict")
        return 0
    os.makedirs(args.build, exist_ok=True)
    verdict, reason = prove(path, os.path.abspath(args.build), args.timeout, args.rtl)
    if verdict == "ERROR":
        print(f"formal: {name} undecided ({reason}), no verdict")
        return 0
    print(f"formal: {name} {reason}")
    print(f"{verdict} {name}")
    return 0 if verdict == "PASS" else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--rtl", help="rtl/ tree of a mutant row, used with --mutant")
    parser.add_argument("--mutant", action="store_true", help="bench arguments with +test=<proof> follow")
    parser.add_argument("proofs", nargs="+")
    args = parser.parse_args()
    if args.mutant:
        return mutant(args)

    if shutil.which("sby") is None:
        for path in args.proofs:
            print(f"FAIL {os.path.splitext(os.path.basename(path))[0]} (sby not found on PATH)")
        return 1
    os.makedirs(args.build, exist_ok=True)
    passed = [run(os.path.abspath(path), os.path.abspath(args.build), args.timeout) for path in args.proofs]
    return 0 if all(passed) else 1


if __name__ == "__main__":
    sys.exit(main())
