#!/usr/bin/env python3
"""Cyclic rate and offset estimator prototype for tkd_cyc.

Captures of C lane samples (QPSK by default) are generated at a random
normalized rate inside the decimation rule, random roll-off, timing and
carrier offset, and AWGN at the given Es/N0. The estimator of the tkd_cyc
page is applied in double precision: 8,192-point spectrum of |x|^2 with the
capture zero-padded, peak search in the window taken from the occupied
bandwidth, interpolation from the complex neighbours with the padding
correction, and the line quality against the local background, all after
the half-band prefilter. It
prints the share of captures whose rate error is within 2.5e-4 relative, the
95th percentile of the error, the share reported as unknown, and for roll-off
0.05 the share that would be reported with a wrong rate. This is a
floating-point prototype figure, not a hardware result.

    python3 tkd_float_cyc.py rate [captures]       default 300
    python3 tkd_float_cyc.py corr                  padding correction factors
    python3 tkd_float_cyc.py halfband              prefilter taps
    python3 tkd_float_cyc.py tilt                  bins of the tilt of the rate search
    python3 tkd_float_cyc.py hint [captures]       x^n line quality and offset per class

The hint run interpolates the x^n peaks with the same estimator, using a
neighbour only where the line store of the page holds it, and prints the
offset error of the line that sets the hint with and without the
interpolation.
"""

import sys
import numpy as np
import tkd_proto_common as pc

NFFT = 8192
QUAL_MIN_DB = 11.0


def halfband_taps():
    """23-tap half-band prefilter, passband to 0.2, stopband from 0.3 of the
    lane rate, integer taps with a DC gain of 2^15."""
    from scipy import signal
    h = signal.remez(23, [0, 0.2, 0.3, 0.5], [1, 0], fs=1.0)
    h[1::2] = 0.0
    h[11] = 0.0
    h = 0.5 * h / np.sum(h)
    h[11] = 0.5
    return np.round(h * 32768).astype(np.int64)


HB = halfband_taps()


def tilt_bins(taps=HB):
    """First bin k of the 8,192-point |x|^2 spectrum at which
    floor(log2(B(0) / B(k))) reaches 1, 2, ..., with B the autocorrelation of
    the prefilter power response, the |x|^2 background of white noise at the
    lane. These are the CYC_TILT_BIN* constants of tkd_cyc_defs.vh."""
    power = np.abs(np.fft.fft(np.asarray(taps, dtype=float) / 32768.0, NFFT)) ** 2
    background = np.real(np.fft.ifft(np.abs(np.fft.fft(power)) ** 2))[:NFFT // 2]
    octaves = np.floor(np.log2(background[0] / background)).astype(int)
    return [int(np.nonzero(octaves >= n)[0][0]) for n in range(1, octaves.max() + 1)]


def jacobsen(xm, x0, xp):
    den = 2 * x0 - xm - xp
    return np.real((xm - xp) * np.conj(den)) / np.abs(den) ** 2


def corr_factor(clen):
    """Slope of the true fraction against the raw estimate for a tone in a
    zero-padded frame of clen samples (fitted over |delta| < 0.5)."""
    pad = NFFT // clen
    true = []
    raw = []
    n = np.arange(clen)
    for d in np.linspace(-0.45, 0.45, 19):
        f = (1000 + d) / NFFT
        x = np.zeros(NFFT, complex)
        x[:clen] = np.exp(2j * np.pi * f * n)
        spec = np.fft.fft(x)
        k = int(np.argmax(np.abs(spec)))
        raw.append(jacobsen(spec[k - 1], spec[k], spec[k + 1]) + k - 1000)
        true.append(d)
    true = np.array(true)
    raw = np.array(raw)
    return float(np.dot(raw, true) / np.dot(raw, raw)), float(np.max(np.abs(true - raw * np.dot(raw, true) / np.dot(raw, raw)))), pad


CORR = {}


def estimate_rate(x, clen, bw_norm):
    """Returns (rate, quality_db, status) with status 'ok', 'quality',
    'bandwidth' or 'sps'."""
    xf = np.convolve(x[:clen], HB / 32768.0, mode="same")
    a = np.zeros(NFFT)
    a[:clen] = np.abs(xf) ** 2
    spec = np.fft.fft(a)
    pw = np.abs(spec) ** 2
    k_lo_raw = int(np.floor(bw_norm * NFFT / 1.5))
    k_hi_raw = int(np.ceil(bw_norm * NFFT / 0.95))
    if k_lo_raw > NFFT // 2 - 2:
        return None, 0.0, "sps"
    k_lo = max(2, k_lo_raw)
    k_hi = min(NFFT // 2 - 2, k_hi_raw)
    win = pw[k_lo:k_hi + 1]
    k = k_lo + int(np.argmax(win))
    local = np.arange(max(1, k - 64), min(NFFT // 2 - 1, k + 64) + 1)
    local = local[np.abs(local - k) >= 4]
    qual = 10 * np.log10(pw[k] / np.mean(pw[local]))
    if clen not in CORR:
        CORR[clen] = corr_factor(clen)[0]
    d = CORR[clen] * jacobsen(spec[k - 1], spec[k], spec[k + 1])
    rate = (k + d) / NFFT
    if k == k_hi and k_hi_raw > k_hi:
        return rate, qual, "sps"
    if k == k_lo or k == k_hi:
        return rate, qual, "bandwidth"
    if qual < QUAL_MIN_DB:
        return rate, qual, "quality"
    return rate, qual, "ok"


def one_capture(rng, clen, esn0, cls="QPSK", alphas=(0.2, 0.35), fo_max=0.01):
    alpha = rng.uniform(*alphas)
    sps = rng.uniform(2 * (1 + alpha), 4 * (1 + alpha))
    tau = rng.uniform(0, 1)
    fo = rng.uniform(-fo_max, fo_max)
    nsym = int(clen / sps) + 60
    x, _ = pc.channel(cls, nsym, sps, alpha, esn0, tau=tau, fo=fo, rng=rng)
    x = x[:clen]
    bw_norm = (1 + alpha) / sps * (1 + rng.normal(0, 0.03))
    return x, 1 / sps, bw_norm, alpha, fo


def run_rate(captures, thresholds=(0.0, 10.5, 11.0, 11.5)):
    rng = np.random.default_rng(20261221)
    ok_all = True
    for clen in (8192, 4096, 2048):
        for esn0 in (6.0, 10.0):
            rows = []
            for _ in range(captures):
                x, rate, bw, alpha, fo = one_capture(rng, clen, esn0)
                est, qual, status = estimate_rate(x, clen, bw)
                hard = status in ("bandwidth", "sps")
                rows.append((qual, np.inf if hard else abs(est - rate) / rate))
            for th in thresholds:
                errs = np.array([e if q >= th else np.inf for q, e in rows])
                share = np.mean(errs <= 2.5e-4)
                p95 = np.sort(errs)[int(np.ceil(0.95 * len(errs))) - 1]
                unknown = int(np.sum(np.isinf(errs)))
                print("C %5d Es/N0 %4.1f dB threshold %4.1f dB: within 2.5e-4 %.3f, "
                      "95th percentile %s, unknown %d of %d"
                      % (clen, esn0, th, share, "%.2e" % p95 if np.isfinite(p95) else "unknown",
                         unknown, captures))
                if clen == 8192 and th == QUAL_MIN_DB:
                    ok_all = ok_all and share >= 0.95
    rng = np.random.default_rng(5)
    quals = []
    for _ in range(captures):
        x, rate, bw, alpha, fo = one_capture(rng, 8192, 15.0, alphas=(0.05, 0.05))
        est, qual, status = estimate_rate(x, 8192, bw)
        hard = status in ("bandwidth", "sps")
        quals.append((qual, np.inf if hard else abs(est - rate) / rate, hard))
    for th in thresholds:
        wrong = sum(1 for q, e, hard in quals if q >= th and not hard and e > 2.5e-3)
        print("roll-off 0.05, 15 dB, C 8192, threshold %4.1f dB: reported with a wrong rate %d of %d"
              % (th, wrong, captures))
        if th == QUAL_MIN_DB:
            ok_all = ok_all and wrong == 0
    return ok_all


def powers(x, clen):
    """Integer power generator of the page: prefilter, pass-1 shift rule and
    the three squarings of pass 2. Returns |x|^2, x^2, x^4, x^8 as arrays of
    integers (complex for x^n), zero-padded to NFFT."""
    xr = np.clip(np.round(x[:clen].real * 32768), -32768, 32767).astype(np.int64)
    xi = np.clip(np.round(x[:clen].imag * 32768), -32768, 32767).astype(np.int64)

    def sat16(v):
        return np.clip(v, -32768, 32767)

    def rnd(v, s):
        return (v + (1 << (s - 1))) >> s

    vr = sat16(rnd(np.convolve(xr, HB)[11:11 + clen], 15))
    vi = sat16(rnd(np.convolve(xi, HB)[11:11 + clen], 15))
    head = np.concatenate((vr[:32], vi[:32])).astype(np.int64)
    widest = max(int(v if v >= 0 else ~v).bit_length() for v in head)
    k1 = min(max(13 - widest, 0), 7)
    ur = sat16(vr << k1)
    ui = sat16(vi << k1)
    a = sat16(rnd(ur * ur + ui * ui, 15))
    b = sat16(rnd(ur * ur - ui * ui, 15)) + 1j * sat16(rnd(2 * ur * ui, 15))
    big = int(np.sum(a))
    lg = big.bit_length() - int(np.log2(clen))
    k = min(max(((13 - lg) >> 1) + k1, 0), 7)
    wr = sat16(vr << k)
    wi = sat16(vi << k)

    def sq(re, im, shift):
        return sat16(rnd(re * re - im * im, shift)), sat16(rnd(2 * re * im, shift))

    c2 = sq(wr, wi, 15)
    c4 = sq(*c2, 9)
    c8 = sq(*c4, 13)
    out = []
    for v in (a, b, c4[0] + 1j * c4[1], c8[0] + 1j * c8[1]):
        z = np.zeros(NFFT, complex)
        z[:clen] = v
        out.append(z)
    return out, k


def centroid_angle(x, clen):
    """Angle of the lag-one sum of each prefiltered sample against the raw
    sample before it, as a signed 16-bit fraction of a turn."""
    xr = np.clip(np.round(x[:clen].real * 32768), -32768, 32767)
    xi = np.clip(np.round(x[:clen].imag * 32768), -32768, 32767)
    xx = xr + 1j * xi
    vv = np.convolve(xx, HB)[11:11 + clen] / 32768.0
    r1 = np.sum(vv[1:] * np.conj(xx[:-1]))
    a = int(np.round(np.angle(r1) / (2 * np.pi) * 65536))
    return max(-32768, min(32767, a))


def line(spec, n, angle, bw_bins, clen=8192, interp=True):
    """Peak of an x^n spectrum in the window centred on n times the centroid
    offset, half-width a third of the occupied bandwidth. Returns the signed
    peak position in bins, the quality in dB and whether the position was
    interpolated. The store of the line keeps one bin per pair k, k + 4,096,
    the better one in the window, so a neighbour of the peak is known when it
    lies in the window and is the better bin of its pair. Otherwise the
    position is the bin centre."""
    centre = (n * angle) >> 3
    half = min(max((bw_bins * 21845) >> 16, 1), 4095)
    sidx = np.arange(centre - half, centre + half + 1)
    idx = sidx % NFFT
    pw = np.abs(spec) ** 2
    i = int(np.argmax(pw[idx]))
    k = int(idx[i])
    qual = 10 * np.log10(pw[k] / np.mean(pw[idx]))
    pos = float(sidx[i])
    if not interp or i == 0 or i == len(idx) - 1:
        return pos, qual, False
    for m in (i - 1, i + 1):
        other = (int(idx[m]) + 4096) % NFFT
        key = (other - int(idx[0])) % NFFT
        if key < len(idx) and (pw[other] > pw[idx[m]] or (pw[other] == pw[idx[m]] and key < m)):
            return pos, qual, False
    if clen not in CORR:
        CORR[clen] = corr_factor(clen)[0]
    d = CORR[clen] * jacobsen(spec[idx[i - 1]], spec[k], spec[idx[i + 1]])
    return pos + float(np.clip(d, -0.5, 0.5)), qual, True


HINT_DB = 14.0


def run_hint(captures):
    """Line quality per class and Es/N0, and the offset error of the line that
    sets the hint (first of x^2, x^4, x^8 at or above 14 dB), with and
    without the interpolation."""
    rng = np.random.default_rng(31)
    for cls in ("BPSK", "QPSK", "8PSK", "16QAM", "16APSK", "32APSK"):
        for esn0 in (6.0, 10.0, 15.0):
            qs = {2: [], 4: [], 8: []}
            errs = {2: [], 4: [], 8: []}
            centre = {2: [], 4: [], 8: []}
            held = {2: 0, 4: 0, 8: 0}
            cerr = []
            for _ in range(captures):
                dcode = int(rng.integers(0, 7))
                fo_max = min(0.03, (1 << (dcode + 2)) / 4096.0)
                x, rate, bw, alpha, fo = one_capture(rng, 8192, esn0, cls=cls, fo_max=fo_max)
                angle = centroid_angle(x, 8192)
                cerr.append(abs(angle / 65536.0 - fo) / rate)
                bw_bins = int(round(bw * NFFT))
                specs, k = powers(x, 8192)
                hint = None
                for i, n in ((1, 2), (2, 4), (3, 8)):
                    pos, q, interp = line(np.fft.fft(specs[i]), n, angle, bw_bins)
                    qs[n].append(q)
                    if hint is None and q >= HINT_DB:
                        hint = n
                        errs[n].append(abs(pos / (n * NFFT) - fo) / rate)
                        centre[n].append(abs(round(pos) / (n * NFFT) - fo) / rate)
                        held[n] += interp
            text = []
            for n in (2, 4, 8):
                t = "x^%d Q 5%% %.1f median %.1f max %.1f dB" % (n, np.percentile(qs[n], 5), np.median(qs[n]),
                                                                np.max(qs[n]))
                if errs[n]:
                    t += (", hint %d, interpolated %d, offset error 95%% %.1e (bin centre %.1e)"
                          % (len(errs[n]), held[n], np.percentile(errs[n], 95), np.percentile(centre[n], 95)))
                text.append(t)
            print("%-6s %4.1f dB: centroid error 95%% %.1e of Rs; " % (cls, esn0, np.percentile(cerr, 95))
                  + "; ".join(text), flush=True)


def main():
    what = sys.argv[1] if len(sys.argv) > 1 else "rate"
    captures = int(sys.argv[2]) if len(sys.argv) > 2 else 300
    if what == "corr":
        for clen in (8192, 4096, 2048):
            c, resid, pad = corr_factor(clen)
            print("C %d padding %d: factor %.4f, residual %.4f bin" % (clen, pad, c, resid))
    elif what == "halfband":
        print(" ".join(str(int(v)) for v in HB))
    elif what == "tilt":
        print(" ".join(str(k) for k in tilt_bins()))
    elif what == "hint":
        run_hint(int(sys.argv[2]) if len(sys.argv) > 2 else 100)
    elif what == "rate":
        sys.exit(0 if run_rate(captures) else 1)


if __name__ == "__main__":
    main()
