#!/usr/bin/env python3
"""Cumulant classifier prototype for tkd_cum and its default decision tree.

Symbols are generated at symbol level as the equalized, blind-scaled output of
tkd_car would give them: a CMA gain, complex Gaussian noise at the given
Es/N0, a residual carrier offset and a noise floor known to within a random
error. The per-symbol powers are quantized to the formats of the tkd_cum page,
the moments are exact sums, and the cumulants, noise correction and
normalization are computed in double precision (the block floating-point
rounding of the unit is not modelled). The tree is walked with the integer
node format. The figures are floating-point prototype figures, not hardware
results.

    python3 tkd_float_cum.py [bursts] [symbols]     default 100 and 4096
    python3 tkd_float_cum.py tables                 noise constants K0, B, LD
    python3 tkd_float_cum.py chain [bursts] [EsN0]  acquisition blocks through
                                                    the integer tkd_tim and
                                                    tkd_car of tkd_float_demod

The default run prints the share classified correctly at 15 dB and the confusion matrices
at 8, 11 and 15 dB, and exits non-zero if a class is below 95% at 15 dB.
"""

import sys
import numpy as np
import tkd_proto_common as pc
from tkd_proto_common import rnd, sat

FEATS = ["C20", "C40", "C41", "C42", "C60", "C63", "C80", "NSR", "RAT"]
REJECT = 15
CLS_CODE = {"BPSK": 1, "QPSK": 2, "8PSK": 3, "16APSK": 4, "32APSK": 5, "16QAM": 6, "64QAM": 7}
CODE_CLS = {v: k for k, v in CLS_CODE.items()}
CODE_CLS[REJECT] = "reject"
CODE_CLS[0] = "none"

FLOOR_ERR_DB = 0.25
FREQ_RES = {"APSK": 3e-3, "other": 1e-5}


def leaf(cls):
    return 0x20 | (REJECT if cls == "reject" else CLS_CODE[cls])


def node(feat, thr, lo, hi):
    return (int(round(thr * 4096)) & 0xFFFF) | (FEATS.index(feat) << 16) | (lo << 20) | (hi << 26)


DEFAULT_TREE = [
    node("NSR", 4.0, 1, leaf("reject")),
    node("C20", 0.5, 2, leaf("BPSK")),
    node("RAT", 0.81, 3, 4),
    node("C40", 0.30, leaf("8PSK"), leaf("QPSK")),
    node("C40", 0.15, 5, 6),
    node("RAT", 0.98, leaf("16APSK"), 7),
    node("C42", -0.6512, leaf("16QAM"), 8),
    node("RAT", 1.6, leaf("32APSK"), leaf("reject")),
    node("C42", -0.40, leaf("64QAM"), leaf("reject")),
]


def walk(tree, feat):
    idx = 0
    for _ in range(32):
        word = tree[idx] if idx < len(tree) else 0
        thr = word & 0xFFFF
        thr = thr - 0x10000 if thr & 0x8000 else thr
        f = (word >> 16) & 0xF
        value = feat[f] if f < len(feat) else 0
        child = (word >> 20) & 0x3F if value < thr else (word >> 26) & 0x3F
        if child & 0x20:
            return child & 0xF, idx
        idx = child & 0x1F
    return REJECT, idx


def quantized_powers(y):
    """Per-symbol powers in the formats of the tkd_cum page."""
    yr = np.clip(np.round(y.real * 16384), -32768, 32767).astype(np.int64)
    yi = np.clip(np.round(y.imag * 16384), -32768, 32767).astype(np.int64)

    def cm(ar, ai, br, bi):
        return (sat(rnd(ar * br - ai * bi, 15), 16), sat(rnd(ar * bi + ai * br, 15), 16))

    p2 = cm(yr, yi, yr, yi)
    q = sat(rnd(yr * yr + yi * yi, 15), 16)
    p4 = cm(*p2, *p2)
    m41 = (sat(rnd(p2[0] * q, 15), 16), sat(rnd(p2[1] * q, 15), 16))
    q2 = sat(rnd(q * q, 15), 16)
    p6 = cm(*p4, *p2)
    q3 = sat(rnd(q2 * q, 15), 16)
    p8 = cm(*p4, *p4)
    c = lambda t, f: (t[0] + 1j * t[1]) / 2.0 ** f
    return {"M20": c(p2, 13), "M21": q / 2.0 ** 13, "M40": c(p4, 11), "M41": c(m41, 11),
            "M42": q2 / 2.0 ** 11, "M60": c(p6, 9), "M63": q3 / 2.0 ** 9, "M80": c(p8, 7)}


def features(y, noise):
    m = {k: np.mean(v) for k, v in quantized_powers(y).items()}
    m20, m21 = m["M20"], m["M21"].real
    c40 = m["M40"] - 3 * m20 ** 2
    c41 = m["M41"] - 3 * m20 * m21
    c42 = m["M42"].real - abs(m20) ** 2 - 2 * m21 ** 2
    c60 = m["M60"] - 15 * m20 * m["M40"] + 30 * m20 ** 3
    c63 = m["M63"].real - 9 * m21 * m["M42"].real + 12 * m21 ** 3
    c80 = m["M80"] - 35 * m["M40"] ** 2
    c21s = m21 - noise
    if c21s <= 0:
        return None, c21s, m21
    r = 1.0 / c21s
    ratio = 12 * (-c42) ** 3 / c63 ** 2 if c63 != 0 else 0.0
    f = [abs(m20) ** 2 * r ** 2, abs(c40) ** 2 * r ** 4, abs(c41) ** 2 * r ** 4, c42 * r ** 2,
         abs(c60) ** 2 * r ** 6, c63 * r ** 3, abs(c80) ** 2 * r ** 8, noise * r, ratio]
    q = [int(np.clip(np.round(v * 4096), -32768, 32767)) for v in f]
    return q, c21s, m21


def burst(cls, esn0_db, nsym, rng):
    pts = pc.points(cls)
    s = pts[rng.integers(0, len(pts), nsym)]
    n0 = 10 ** (-esn0_db / 10)
    kappa = np.mean(np.abs(pts) ** 4)
    g = np.sqrt((1 + n0) / (kappa + 4 * n0 + 2 * n0 ** 2))
    df = FREQ_RES["APSK" if "APSK" in cls else "other"] * rng.uniform(-1, 1)
    ph = rng.uniform(0, 2 * np.pi) + 2 * np.pi * df * np.arange(nsym)
    w = np.sqrt(n0 / 2) * (rng.standard_normal(nsym) + 1j * rng.standard_normal(nsym))
    y = g * (s + w) * np.exp(1j * ph)
    noise = g * g * n0 * 10 ** (rng.normal(0, FLOOR_ERR_DB) / 10)
    return y, noise


def classify(y, noise, tree=DEFAULT_TREE):
    f, c21s, m21 = features(y, noise)
    if f is None:
        return REJECT
    return walk(tree, f)[0]


def confusion(esn0_db, bursts, nsym, rng):
    mat = np.zeros((7, 9), int)
    cols = [1, 2, 3, 4, 5, 6, 7, REJECT, 0]
    for i, cls in enumerate(pc.CLASSES):
        for _ in range(bursts):
            y, noise = burst(cls, esn0_db, nsym, rng)
            mat[i, cols.index(classify(y, noise))] += 1
    return mat


def show(mat, esn0_db, bursts):
    heads = [CODE_CLS[c] for c in (1, 2, 3, 4, 5, 6, 7)] + ["reject"]
    print("Es/N0 %g dB, %d bursts per class, rows sent, columns decided" % (esn0_db, bursts))
    print("%-7s" % "" + "".join("%8s" % h for h in heads))
    for i, cls in enumerate(pc.CLASSES):
        print("%-7s" % cls + "".join("%8d" % v for v in mat[i, :8]))


DROOP_SUM = (16384, 16386, 16384, 16382, 16384, 16383, 16384)


def noise_tables():
    from scipy.stats import gamma
    k0 = 1024 * np.log2(1 / 0.09375)
    b = [-1024 * np.log2(gamma.ppf(0.25, 2 << f) / (2 << f)) for f in range(8)]
    ld = [1024 * np.log2((32767 / 4096 * s / 16384) ** 2) for s in DROOP_SUM]
    for v in [k0] + b + ld:
        assert abs(v - np.floor(v) - 0.5) > 1e-6, "table entry near a tie"
    print("K0 %d" % round(k0))
    print("B  " + " ".join("%d" % round(v) for v in b))
    print("LD " + " ".join("%d" % round(v) for v in ld))


def chain_burst(args):
    """One acquisition block through the integer tkd_tim and tkd_car
    rendering of tkd_float_demod, with the noise from the chain rule: the
    lane noise density times W times the noise gain of the held taps."""
    import tkd_float_demod as dm
    cls, esn0, nsym, seed = args
    rng = np.random.default_rng(seed)
    alpha = rng.choice([0.2, 0.25, 0.3, 0.35])
    sps = rng.uniform(2 * (1 + alpha), 4 * (1 + alpha))
    settle = 1500
    fo = rng.uniform(-0.02, 0.02)
    x, sym = pc.channel(cls, settle + nsym + 200, sps, alpha, esn0, tau=rng.uniform(0, 1),
                        fo=fo, rng=rng, level=dm.LEVEL)
    n0 = dm.LEVEL ** 2 * sps / 10 ** (esn0 / 10)
    bank = int(round(alpha / 0.05)) - 1
    rate = int(round(4 / sps * 2 ** 30))
    kd = dm.gardner_detector_gain(bank)
    kp_r, ki_r = dm.loop_gains(dm.BNT_TIM)
    z = dm.Tim(int(round((fo + 1e-5 / sps) * 2 ** 32)), rate, bank,
               int(round(kp_r / kd * 2 ** 16)), int(round(ki_r / kd * 2 ** 24))).run(x)
    car = dm.Car(cls, 12, 10)
    out = car.run(z, None, hold_from=settle)
    y = (out[settle:settle + nsym, 0] + 1j * out[settle:settle + nsym, 1]) / 16384.0
    noise = n0 * (rate / 2 ** 30) * dm.noise_gain(car.held, bank)
    lag = dm.align(y[:2000], sym[settle - 200:settle + 2200]) + settle - 200
    s = sym[lag:lag + len(y)]
    g = np.vdot(s, y[:len(s)]) / np.vdot(s, s)
    measured = np.mean(np.abs(y[:len(s)] - g * s) ** 2)
    return cls, classify(y, noise), noise / measured


def run_chain(bursts, esn0=15.0, nsym=4096):
    import multiprocessing
    jobs = [(cls, esn0, nsym, 1000 * i + b) for i, cls in enumerate(pc.CLASSES) for b in range(bursts)]
    with multiprocessing.Pool(6) as pool:
        res = pool.map(chain_burst, jobs)
    ok = True
    for cls in pc.CLASSES:
        got = [c for k, c, _ in res if k == cls]
        ratio = [r for k, _, r in res if k == cls]
        right = sum(1 for c in got if c == CLS_CODE[cls])
        print("%-6s Es/N0 %.0f dB: %d of %d correct, decided %s, chain noise over measured noise %.2f to %.2f"
              % (cls, esn0, right, len(got), " ".join(CODE_CLS[c] for c in got), min(ratio), max(ratio)))
        ok = ok and right >= 0.95 * len(got)
    return ok


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "tables":
        noise_tables()
        return
    if len(sys.argv) > 1 and sys.argv[1] == "chain":
        bursts = int(sys.argv[2]) if len(sys.argv) > 2 else 10
        esn0 = float(sys.argv[3]) if len(sys.argv) > 3 else 15.0
        sys.exit(0 if run_chain(bursts, esn0) else 1)
    bursts = int(sys.argv[1]) if len(sys.argv) > 1 else 100
    nsym = int(sys.argv[2]) if len(sys.argv) > 2 else 4096
    rng = np.random.default_rng(20261220)
    ok = True
    for esn0 in (8.0, 11.0, 15.0):
        mat = confusion(esn0, bursts, nsym, rng)
        show(mat, esn0, bursts)
        if esn0 == 15.0:
            share = np.diag(mat[:, :7]) / bursts
            print("correct at 15 dB: " + " ".join("%s %.2f" % (c, s) for c, s in zip(pc.CLASSES, share)))
            ok = bool(np.all(share >= 0.95))
        print()
    noise_lane = 0
    for _ in range(bursts):
        w = np.sqrt(0.5) * (rng.standard_normal(nsym) + 1j * rng.standard_normal(nsym))
        noise = 10 ** (rng.normal(0, FLOOR_ERR_DB) / 10)
        noise_lane += classify(w, noise) != REJECT
    print("pure noise classified as a class: %d of %d" % (noise_lane, bursts))
    ok = ok and noise_lane == 0
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
