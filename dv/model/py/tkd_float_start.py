"""Start phase of a lane that starts its loop at the lag frequency.

Symbol-level prototype of the phase correction after the decision of a lane
whose block gave no phase (front rotator set from the spectral centroid). The
loop runs open at the loaded frequency, which is off by up to the lag
frequency error, the M-th power of y' is summed over a window after the
decision, and theta is corrected by the angle of the sum at a fixed symbol.
The decision-directed loop of the tkd_car page then runs from that symbol.

    python3 tkd_float_start.py phase N      error of the start phase at symbol 256
    python3 tkd_float_start.py loop N       decision error from symbol 256, loop open or running before it
"""

import sys

import numpy as np

from tkd_proto_common import points

ORDER = {"BPSK": 2, "QPSK": 4, "8PSK": 8, "16QAM": 4, "64QAM": 4}
FIRST = 16
LAST = 223
APPLY = 256
DELAY = 16
KP = 556 * 2 * np.pi / 2 ** 18
KI = 59 * 2 * np.pi / 2 ** 22


def symbols(rng, cls, count, esn0_db):
    table = points(cls)
    s = table[rng.integers(0, len(table), count)]
    sigma = np.sqrt(0.5 * 10 ** (-esn0_db / 10))
    return s, s + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def correction(x, order, unit):
    """Phase correction in radians from the sum of x^M, mod 2 pi / M."""
    power = x ** order
    if unit:
        power = power / np.maximum(np.abs(power), 1e-12)
    angle = np.angle(np.sum(power))
    if order == 4:
        angle -= np.pi
    return np.angle(np.exp(1j * angle)) / order


def wrap(value, order):
    period = 2 * np.pi / order
    return (value + period / 2) % period - period / 2


def run_phase(trials, rng):
    print("start phase error at symbol 256, degrees, %d lanes per row" % trials)
    print("class   Es/N0  weight  95th pct   max")
    for cls, esn0 in [("BPSK", 10), ("QPSK", 10), ("8PSK", 13), ("16QAM", 20), ("64QAM", 20),
                      ("QPSK", 20), ("8PSK", 20), ("BPSK", 20)]:
        order = ORDER[cls]
        for unit in (False, True):
            errors = []
            for _ in range(trials):
                _, r = symbols(rng, cls, APPLY, esn0)
                start = rng.uniform(-np.pi, np.pi)
                offset = rng.uniform(-4e-5, 4e-5) * 2 * np.pi
                rotation = start + offset * np.arange(APPLY)
                y = r * np.exp(1j * rotation)
                c = correction(y[FIRST:LAST + 1], order, unit)
                errors.append(abs(wrap(rotation[APPLY - 1] + offset - c, order)))
            errors = np.degrees(np.array(errors))
            print("%-6s  %3d dB  %-6s  %7.2f  %7.2f" % (cls, esn0, "unit" if unit else "power",
                                                        np.percentile(errors, 95), errors.max()))


def run_loop(trials, rng):
    print("lanes with a mean decision error over symbols 256 to 511 above 2 N0, %d per row" % trials)
    print("class   Es/N0  loop running            loop open")
    print("               no correction  correction  correction")
    for cls, esn0 in [("QPSK", 20), ("16QAM", 20), ("64QAM", 20), ("8PSK", 20), ("BPSK", 10), ("QPSK", 10)]:
        counts = {}
        for frozen in (False, True):
            for correct in (False, True):
                if frozen and not correct:
                    continue
                bad = 0
                for trial in range(trials):
                    local = np.random.default_rng(1000 + trial)
                    _, r = symbols(local, cls, 768, esn0)
                    start = local.uniform(-np.pi, np.pi)
                    offset = local.uniform(-4e-5, 4e-5) * 2 * np.pi
                    table = points(cls)
                    rotated = r * np.exp(1j * (start + offset * np.arange(len(r))))
                    error = judged_error(rotated, table, cls, frozen, correct, offset)
                    bad += error > 2.0 * 10 ** (-esn0 / 10)
                counts[(frozen, correct)] = bad
        print("%-6s  %3d dB  %13d  %10d  %10d" % (cls, esn0, counts[(False, False)], counts[(False, True)],
                                                   counts[(True, True)]))


def judged_error(rotated, table, cls, frozen, correct, offset):
    """Mean decision error over symbols 256 to 511, the first window that tkd_llr judges."""
    count = len(rotated)
    order = ORDER[cls]
    phi = np.zeros(count + 1)
    omega = offset
    err = np.zeros(count)
    dec = np.zeros(count, complex)
    y = np.zeros(count, complex)
    c = 0.0
    for k in range(count):
        theta = phi[k - 15] if k >= 15 else phi[0]
        y[k] = rotated[k] * np.exp(-1j * theta)
        dec[k] = table[np.argmin(np.abs(table - y[k]))]
        if not (frozen and k < APPLY):
            err[k] = np.imag(y[k] * np.conj(dec[k]))
        if k == LAST and correct:
            c = correction(y[FIRST:LAST + 1], order, False)
        e = err[k - DELAY] if k >= DELAY else 0.0
        if frozen and k - DELAY < APPLY:
            e = 0.0
        step = KP * e
        if correct and k == APPLY - DELAY:
            step = c
        phi[k + 1] = phi[k] + omega + step
        omega += KI * e
    window = slice(APPLY, 2 * APPLY)
    return np.mean(np.abs(y[window] - dec[window]) ** 2)


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ("phase", "loop"):
        print(__doc__)
        return 1
    rng = np.random.default_rng(1)
    trials = int(sys.argv[2])
    if sys.argv[1] == "phase":
        run_phase(trials, rng)
    else:
        run_loop(trials, rng)
    return 0


if __name__ == "__main__":
    sys.exit(main())
