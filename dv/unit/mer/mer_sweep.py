#!/usr/bin/env python3
import argparse
import copy
import math
import multiprocessing
import os
import subprocess
import sys
import tempfile

import numpy as np
from scipy import signal

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model", "py"))

import tkd_channel  # noqa: E402
import tkd_float_demod  # noqa: E402

ESN0_DB = 20.0
LEVEL_DB = -12.04
BOUND_DB = 0.25
ANCHOR = 2048
SETTLE = 2500
BLOCK = 1024
SKIP = 2500
MEASURED = 4000

# lane samples per symbol and roll-off, from D = 4 at 50 Msym/s to the top of the decimation rule
RATES = ((2.25, 0.2), (2.7, 0.35), (3.1, 0.25), (4.0, 0.2), (5.3, 0.35))

TIMING_PHASES = (0.0, 0.2, 0.4, 0.6, 0.8)
DRIFTS_PPM = (-200.0, -100.0, 50.0, 100.0, 200.0)

# residual carrier offsets in cycles per symbol: the tkd_cyc line error of the QAMs at its 95th
# percentile, and the APSK range of the tkd_car lock tests
OFFSETS = {
    "32APSK": (-0.011, -0.005, 0.002, 0.006, 0.011),
    "64QAM": (-6e-5, -3e-5, 1.5e-5, 3e-5, 6e-5),
}

SWEEPS = ("timing_phase", "timing_drift", "carrier_offset")


def points_for(cls):
    points = [{"cls": cls, "sps": sps, "rolloff": rolloff, "tau": 0.3, "drift_ppm": 0.0, "residual": 0.0}
              for sps, rolloff in RATES]
    sweeps = {}
    for sweep in SWEEPS:
        values = {"timing_phase": TIMING_PHASES, "timing_drift": DRIFTS_PPM, "carrier_offset": OFFSETS[cls]}[sweep]
        rows = []
        for index, value in enumerate(values):
            point = dict(points[index])
            point["sweep"] = sweep
            point["value"] = value
            if sweep == "timing_phase":
                point["tau"] = value
            elif sweep == "timing_drift":
                point["drift_ppm"] = value
            else:
                point["residual"] = value
            rows.append(point)
        sweeps[sweep] = rows
    return sweeps


def make_lane(point, seed):
    """16-bit lane samples from the channel model at one lane sample per unit of time, the symbols sent,
    the noise variance per lane sample and the rate and rotator words."""
    rng = np.random.default_rng(seed)
    sps = point["sps"]
    count = ANCHOR + int(math.ceil((SETTLE + BLOCK + SKIP + MEASURED + 300) * sps))
    coarse = float(rng.uniform(-0.02, 0.02))
    spec = {
        "symbol_rate": 1.0 / sps,
        "rolloff": point["rolloff"],
        "offset_hz": coarse + point["residual"] / sps,
        "power_db": LEVEL_DB,
        "modulation": point["cls"].lower(),
        "timing_phase": point["tau"],
        "drift_ppm": point["drift_ppm"],
    }

    # the channel model draws the labels first, so a copy of its generator gives the symbols sent
    shadow = copy.deepcopy(rng)
    x = tkd_channel.carrier(spec, count, 1.0, rng)
    position = np.arange(count) * (1.0 / sps) * (1 + point["drift_ppm"] * 1e-6) - point["tau"]
    first = int(np.floor(position.min())) - 16
    last = int(np.ceil(position.max())) + 16
    constellation = tkd_channel.constellation(spec["modulation"])
    sent = constellation[shadow.integers(0, len(constellation), last - first + 1)]

    power = 10 ** (LEVEL_DB / 10)
    n0 = power * sps / 10 ** (ESN0_DB / 10)
    x = x + math.sqrt(n0 / 2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    codes = np.empty(2 * count, dtype="<i2")
    codes[0::2] = np.clip(np.round(x.real * 32768), -32768, 32767)
    codes[1::2] = np.clip(np.round(x.imag * 32768), -32768, 32767)
    rate_word = int(round(2 ** 32 / sps))
    rot_word = int(round((coarse % 1.0) * 2 ** 32)) & 0xFFFFFFFF
    return codes, sent, n0, rate_word, rot_word


def da_mer(values, sent):
    """Data-aided MER with the lag of the best correlation and one complex gain fitted over the window."""
    y = np.asarray(values)
    c = signal.correlate(sent, y, mode="valid", method="fft")
    lag = int(np.argmax(np.abs(c)))
    s = sent[lag:lag + len(y)]
    gain = np.vdot(s, y) / np.vdot(s, s)
    error = y / gain - s
    return 10 * math.log10(np.mean(np.abs(s) ** 2) / np.mean(np.abs(error) ** 2))


def window(symbols):
    """The measured symbols: SKIP symbols after the first of the decision, then MEASURED."""
    run = [value for _, value, acq in symbols if not acq]
    if len(run) < SKIP + MEASURED:
        return None
    return run[SKIP:SKIP + MEASURED]


def run_point(job):
    point, seed, binary = job
    result = {"point": point, "problems": []}
    codes, sent, n0, rate_word, rot_word = make_lane(point, seed)
    bank = int(round(point["rolloff"] / 0.05)) - 1
    cls_code = tkd_float_demod.CLASS_CODES[point["cls"]]
    with tempfile.TemporaryDirectory() as folder:
        lane_path = os.path.join(folder, "lane.bin")
        out_path = os.path.join(folder, "symbols.txt")
        codes.tofile(lane_path)
        command = [binary, f"+in={lane_path}", f"+out={out_path}", f"+cls={cls_code}", f"+rate={rate_word}",
                   f"+rot={rot_word}", f"+bank={bank}", f"+n0={n0!r}", f"+anchor={ANCHOR}", f"+settle={SETTLE}",
                   "+ncode=0"]
        done = subprocess.run(command, capture_output=True, text=True)
        if done.returncode != 0:
            result["problems"].append(f"bit-true run failed: {done.stderr.strip()}")
            return result
        decisions = []
        requests = []
        fixed = []
        with open(out_path) as handle:
            for line in handle:
                fields = line.split()
                if fields[0] == "symbol":
                    seq, re, im, flags = (int(v) for v in fields[1:])
                    fixed.append((seq, complex(re, im) / 32768.0, bool(flags & 1)))
                elif fields[0] == "decision":
                    decisions.append([int(v) for v in fields[1:]])
                elif fields[0] == "request":
                    requests.append([int(v) for v in fields[1:]])
                else:
                    result["problems"].append(f"unparsed line: {line.strip()}")
    if len(decisions) != 1 or decisions[0][3] != cls_code or decisions[0][4] != 0:
        result["problems"].append(f"decisions {decisions}, one OK decision of class {cls_code} expected")
        return result
    if requests:
        result["problems"].append(f"reclassification requests {requests}")
    block_start, block_end = decisions[0][0], decisions[0][1]

    lane = codes[0::2].astype(float) / 32768.0 + 1j * codes[1::2].astype(float) / 32768.0
    chain = tkd_float_demod.FloatLane(point["cls"], rate_word, rot_word, bank, n0, block_start, block_end)
    reference = chain.run(lane[ANCHOR:], ANCHOR)

    fixed_window = window(fixed)
    float_window = window(reference)
    if fixed_window is None or float_window is None:
        result["problems"].append("fewer symbols after the decision than measured")
        return result
    result["fixed"] = da_mer(fixed_window, sent)
    result["float"] = da_mer(float_window, sent)
    return result


def main():
    parser = argparse.ArgumentParser(description="MER of the bit-true demodulator against the floating-point chain")
    parser.add_argument("binary", nargs="?", help="tb_mer")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--test", help="run one test only")
    parser.add_argument("--list", action="store_true", help="print the test names")
    args = parser.parse_args()

    # the seed of a point does not depend on which tests run
    tests = []
    for cls in ("32APSK", "64QAM"):
        for sweep, rows in points_for(cls).items():
            first = 1000 * args.seed + 10 * len(tests)
            tests.append((f"mer_{cls.lower()}_{sweep}", [(point, first + index) for index, point in enumerate(rows)]))
    if args.list:
        for name, _ in tests:
            print(name)
        return 0
    if args.test:
        tests = [test for test in tests if test[0] == args.test]
        if not tests:
            print(f"FAIL {args.test}")
            print("  no such test")
            return 1

    jobs = [(point, seed, args.binary) for _, rows in tests for point, seed in rows]
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(run_point, jobs)

    print(f"Es/N0 {ESN0_DB:.0f} dB, MER over {MEASURED} symbols from {SKIP} after the decision, bound {BOUND_DB} dB")
    print(f"{'test':32} {'sps':>5} {'alpha':>5} {'tau':>5} {'drift':>7} {'offset':>9} "
          f"{'fixed':>7} {'float':>7} {'diff':>6}")
    status = 0
    position = 0
    for name, rows in tests:
        failures = []
        for _ in rows:
            result = results[position]
            position += 1
            point = result["point"]
            fixed = result.get("fixed")
            reference = result.get("float")
            text = (f"{name:32} {point['sps']:5.2f} {point['rolloff']:5.2f} {point['tau']:5.2f} "
                    f"{point['drift_ppm']:5.0f}e-6 {point['residual']:9.2e}")
            if fixed is None or reference is None:
                print(f"{text} {'-':>7} {'-':>7} {'-':>6}")
                failures.append(f"sps {point['sps']}: " + "; ".join(result["problems"]))
                continue
            difference = fixed - reference
            print(f"{text} {fixed:7.2f} {reference:7.2f} {difference:+6.2f}")
            for problem in result["problems"]:
                failures.append(f"sps {point['sps']}: {problem}")
            if abs(difference) > BOUND_DB:
                failures.append(f"sps {point['sps']} {point['sweep']} {point['value']}: fixed {fixed:.2f} dB, "
                                f"float {reference:.2f} dB, difference {difference:+.2f} dB beyond {BOUND_DB} dB")
        for failure in failures:
            print(f"  {name}: {failure}")
        print(f"{'FAIL' if failures else 'PASS'} {name}")
        if failures:
            status = 1
    sys.stdout.flush()
    return status


if __name__ == "__main__":
    sys.exit(main())
