"""Shared pieces of the floating-point prototypes of the demodulator.

Constellations with the labelling of the tkd_car page, the RRC pulse and the
tap tables of tkd_tim, a channel generator (random data, RRC shaping at a
fractional rate, timing and carrier offset, AWGN at a given Es/N0) and the
integer rounding helpers of the arithmetic conventions. Nothing here is run
on its own.
"""

import numpy as np

CLASSES = ["BPSK", "QPSK", "8PSK", "16APSK", "32APSK", "16QAM", "64QAM"]
BITS = {"BPSK": 1, "QPSK": 2, "8PSK": 3, "16APSK": 4, "32APSK": 5, "16QAM": 4, "64QAM": 6}

# ring ratios of DVB-S2 rate 3/4, normalized to unit energy below
GAMMA16 = 2.85
GAMMA32 = (2.84, 5.27)

OUTER12 = [0b0000, 0b0001, 0b0101, 0b0111, 0b0011, 0b1011,
           0b1001, 0b1000, 0b1010, 0b0010, 0b0110, 0b0100]
INNER4 = [0b1100, 0b1101, 0b1111, 0b1110]


def gray(m):
    return m ^ (m >> 1)


def apsk_radii(cls):
    if cls == "16APSK":
        r = np.array([1.0, GAMMA16])
        n = np.array([4, 12])
    else:
        r = np.array([1.0, GAMMA32[0], GAMMA32[1]])
        n = np.array([4, 12, 16])
    return r / np.sqrt(np.sum(n * r ** 2) / np.sum(n))


def points(cls, radii=None):
    """Unit-energy points indexed by label, as complex128."""
    if cls == "BPSK":
        return np.array([1.0 + 0j, -1.0 + 0j])
    if cls == "QPSK":
        p = np.zeros(4, complex)
        for lab in range(4):
            p[lab] = ((-1) ** (lab >> 1) + 1j * (-1) ** (lab & 1)) / np.sqrt(2)
        return p
    if cls == "8PSK":
        p = np.zeros(8, complex)
        for m in range(8):
            p[gray(m)] = np.exp(2j * np.pi * m / 8)
        return p
    if cls in ("16QAM", "64QAM"):
        b = 2 if cls == "16QAM" else 3
        lv = 2 ** b
        scale = np.sqrt(10.0) if b == 2 else np.sqrt(42.0)
        p = np.zeros(lv * lv, complex)
        for i in range(lv):
            for q in range(lv):
                p[(gray(i) << b) | gray(q)] = ((2 * i - lv + 1) + 1j * (2 * q - lv + 1)) / scale
        return p
    r = apsk_radii(cls) if radii is None else np.asarray(radii)
    if cls == "16APSK":
        p = np.zeros(16, complex)
        for m in range(4):
            p[INNER4[m]] = r[0] * np.exp(1j * np.deg2rad(45 + 90 * m))
        for m in range(12):
            p[OUTER12[m]] = r[1] * np.exp(1j * np.deg2rad(15 + 30 * m))
        return p
    p = np.zeros(32, complex)
    for m in range(4):
        p[0b10000 | INNER4[m]] = r[0] * np.exp(1j * np.deg2rad(45 + 90 * m))
    for m in range(12):
        p[0b10000 | OUTER12[m]] = r[1] * np.exp(1j * np.deg2rad(15 + 30 * m))
    for m in range(16):
        p[gray(m)] = r[2] * np.exp(1j * np.deg2rad(22.5 * m))
    return p


def rrc_pulse(alpha, t):
    """RRC impulse response, t in symbols, peak 1 - alpha + 4 alpha/pi."""
    t = np.asarray(t, float)
    at0 = np.abs(t) < 1e-12
    atz = np.abs(np.abs(4 * alpha * t) - 1) < 1e-9
    ts = np.where(at0 | atz, 0.3, t)
    h = (np.sin(np.pi * ts * (1 - alpha)) + 4 * alpha * ts * np.cos(np.pi * ts * (1 + alpha))) \
        / (np.pi * ts * (1 - (4 * alpha * ts) ** 2))
    h = np.where(at0, 1 - alpha + 4 * alpha / np.pi, h)
    hz = alpha / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                               + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
    return np.where(atz, hz, h)


def rrc_taps_int(bank):
    """65-tap table of tkd_tim: DC gain 2^15, four samples per symbol."""
    alpha = 0.05 * (bank + 1)
    g0 = rrc_pulse(alpha, (np.arange(65) - 32) / 4.0)
    x = 32768 * g0 / np.sum(g0)
    frac = np.abs(x - np.floor(x) - 0.5)
    assert np.all(frac > 1e-6), "rrc table entry near a tie"
    return np.round(x).astype(np.int64)


def rot_table():
    i = np.arange(1024)
    x = 32767 * np.cos(2 * np.pi * (i + 0.5) / 4096)
    assert np.all(np.abs(x - np.floor(x) - 0.5) > 1e-6), "rotator table entry near a tie"
    return np.round(x).astype(np.int64)


ROT_C = rot_table()


def cos_sin(phase32):
    """Rotator table lookup for 32-bit phases (array or int)."""
    a = np.asarray(phase32, dtype=np.int64) >> 20
    j = a & 1023
    quad = a >> 10
    cj = ROT_C[j]
    cr = ROT_C[1023 - j]
    c = np.select([quad == 0, quad == 1, quad == 2], [cj, -cr, -cj], cr)
    s = np.select([quad == 0, quad == 1, quad == 2], [cr, cj, -cr], -cj)
    return c, s


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    lo = -(1 << (w - 1))
    hi = (1 << (w - 1)) - 1
    return np.clip(x, lo, hi) if isinstance(x, np.ndarray) else max(lo, min(hi, x))


def channel(cls, nsym, sps, alpha, esn0_db, tau=0.0, fo=0.0, rng=None, level=0.25, span=40):
    """Returns lane samples (complex, float) and the symbols sent.

    sps is lane samples per symbol (any real value), tau a timing offset in
    symbols, fo a carrier offset in cycles per lane sample. level is the RMS
    of the signal part. The pulse is evaluated at the exact fractional
    instants, so no resampling filter is involved.
    """
    rng = np.random.default_rng() if rng is None else rng
    pts = points(cls)
    sym = pts[rng.integers(0, len(pts), nsym)]
    nsamp = int((nsym - span) * sps)
    t = np.arange(nsamp) / sps - tau
    x = np.zeros(nsamp, complex)
    kmin = np.floor(t - span / 2).astype(int)
    for d in range(span + 1):
        k = kmin + d
        ok = (k >= 0) & (k < nsym)
        x[ok] += sym[k[ok]] * rrc_pulse(alpha, t[ok] - k[ok])
    x *= level / np.sqrt(np.mean(np.abs(x) ** 2))
    es = level ** 2 * sps
    n0 = es / 10 ** (esn0_db / 10)
    x += np.sqrt(n0 / 2) * (rng.standard_normal(nsamp) + 1j * rng.standard_normal(nsamp))
    x *= np.exp(2j * np.pi * fo * np.arange(nsamp))
    return x, sym


def ideal_mer(cls, x, sym, sps, alpha, tau, fo, level=0.25, span=40, ks=None):
    """MER of the ideal receiver: carrier removed, matched filter at the exact
    symbol instants (filter before resampling), gain fitted by least squares.
    ks selects the symbols to measure (default all away from the ends)."""
    n = np.arange(len(x))
    xb = x * np.exp(-2j * np.pi * fo * n)
    nsym = len(sym)
    k = np.arange(span, nsym - 2 * span) if ks is None else np.asarray(ks)
    tk = (k + tau) * sps
    y = np.zeros(len(k), complex)
    half = int(np.ceil(span / 2 * sps))
    for i, tc in enumerate(tk):
        lo = int(np.floor(tc)) - half
        idx = np.arange(max(lo, 0), min(lo + 2 * half + 1, len(x)))
        y[i] = np.sum(xb[idx] * rrc_pulse(alpha, (idx - tc) / sps))
    s = sym[k]
    g = np.vdot(s, y) / np.vdot(s, s)
    err = y / g - s
    return 10 * np.log10(np.mean(np.abs(s) ** 2) / np.mean(np.abs(err) ** 2))
