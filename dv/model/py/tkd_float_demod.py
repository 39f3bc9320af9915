#!/usr/bin/env python3
"""Demodulator chain prototype used to pick widths and loop gains.

Generates one lane of samples in floating point (tkd_proto_common.channel),
runs it through an integer rendering of the tkd_tim and tkd_car arithmetic
(rotator, Farrow, RRC bank, Gardner loop, equalizer, phase loop) and compares
the MER of the pre-slicer symbols with the ideal receiver. This is a width and
gain study written from the unit pages, not the bit-true reference model.

    python3 tkd_float_demod.py rrc        truncated-RRC self-interference
    python3 tkd_float_demod.py gardner    detector gain and KP, KI per bank
    python3 tkd_float_demod.py mer        MER loss for 32APSK and 64QAM
    python3 tkd_float_demod.py apsk       APSK fine offset error (symbol level)
    python3 tkd_float_demod.py farrow     cubic against six-point interpolation
"""

import multiprocessing
import sys
import numpy as np
import tkd_proto_common as pc
from tkd_proto_common import rnd, sat

BNT_TIM = 0.002
ZETA = 0.707
DELAY_TIM = 16
DELAY_CAR = 16
LEVEL = 0.25
GAIN_CACHE = {}


def loop_gains(bnt, zeta=ZETA):
    th = bnt / (zeta + 1 / (4 * zeta))
    den = 1 + 2 * zeta * th + th * th
    return 4 * zeta * th / den, 4 * th * th / den


def gardner_detector_gain(bank, sps_in=4.0, nsym=6000, seed=1):
    """Slope of the mean Gardner error (real units) against timing in symbols,
    at the nominal signal level, from the integer filter taps."""
    rng = np.random.default_rng(seed)
    g = pc.rrc_taps_int(bank) / 32768.0
    alpha = 0.05 * (bank + 1)
    slopes = []
    for tau in (-0.02, 0.02):
        x, _ = pc.channel("QPSK", nsym, 4.0, alpha, 200.0, tau=tau, rng=rng, level=LEVEL)
        z = np.convolve(x, g)[64:]
        z = z[::2]
        zs = z[0::2]
        zm = z[1::2]
        n = min(len(zs) - 1, len(zm))
        e = np.real((zs[:n] - zs[1:n + 1]) * np.conj(zm[:n]))
        slopes.append(np.mean(e[200:]))
    return (slopes[1] - slopes[0]) / 0.04


class Tim:
    """Integer rendering of one tkd_tim lane."""

    def __init__(self, rot, rate, bank, kp, ki):
        self.rot = rot & 0xFFFFFFFF
        self.rate = rate
        self.recip = int(round(2 ** 15 * 2 ** 30 / rate))
        self.w16 = rnd(rate, 16)
        self.g = pc.rrc_taps_int(bank)
        self.kp = kp
        self.ki = ki

    def run(self, xin):
        n_in = len(xin)
        ph = (np.arange(n_in, dtype=np.int64) * self.rot) & 0xFFFFFFFF
        c, s = pc.cos_sin(ph)
        xr = np.clip(np.round(xin.real * 32768), -32768, 32767).astype(np.int64)
        xi = np.clip(np.round(xin.imag * 32768), -32768, 32767).astype(np.int64)
        rr = sat(rnd(xr * c + xi * s, 15), 16)
        ri = sat(rnd(xi * c - xr * s, 15), 16)

        hist_r = [0, 0, 0, 0]
        hist_i = [0, 0, 0, 0]
        acc = 0
        corr = 0
        integ = 0
        pend = []
        u_r = []
        u_i = []
        z = []
        g = self.g
        for n in range(n_in):
            hist_r = hist_r[1:] + [int(rr[n])]
            hist_i = hist_i[1:] + [int(ri[n])]
            while pend and pend[0][0] <= len(u_r) - 1:
                corr = pend.pop(0)[1]
            weff = min(max(self.rate + corr, 1 << 29), (1 << 31) - 1)
            t = acc + weff
            k = t >> 30
            acc = t & ((1 << 30) - 1)
            for j in range(1, k + 1):
                r = t - (j << 30)
                m = ((r >> 15) * self.recip) >> 15
                mu = min(max(32768 - m, 0), 32767)
                u_r.append(self.farrow(hist_r, mu))
                u_i.append(self.farrow(hist_i, mu))
                iu = len(u_r) - 1
                if iu % 2 == 0:
                    tz = iu // 2
                    lo = iu - 64
                    if lo >= 0:
                        seg_r = np.array(u_r[lo:iu + 1][::-1], dtype=np.int64)
                        seg_i = np.array(u_i[lo:iu + 1][::-1], dtype=np.int64)
                    else:
                        seg_r = np.array((u_r[:iu + 1][::-1]) + [0] * (-lo), dtype=np.int64)
                        seg_i = np.array((u_i[:iu + 1][::-1]) + [0] * (-lo), dtype=np.int64)
                    zr = sat(rnd(int(np.dot(g, seg_r)), 15), 16)
                    zi = sat(rnd(int(np.dot(g, seg_i)), 15), 16)
                    z.append((zr, zi))
                    if tz % 2 == 0 and tz >= 2:
                        ksym = tz // 2
                        a_r = sat(rnd(z[tz - 2][0] - zr, 1), 16)
                        a_i = sat(rnd(z[tz - 2][1] - zi, 1), 16)
                        e = sat(rnd(a_r * z[tz - 1][0] + a_i * z[tz - 1][1], 15), 16)
                        v = sat(rnd(-e * self.w16, 14), 16)
                        integ = sat(integ + rnd(v * self.ki, 4), 32)
                        cnew = sat(rnd(integ, 4) + v * self.kp, 32)
                        pend.append((4 * (ksym + DELAY_TIM), cnew))
        return np.array(z, dtype=np.int64)

    @staticmethod
    def farrow(h, mu):
        x0, x1, x2, x3 = h
        c1 = sat(rnd(x2 - x0, 3), 16)
        c2 = sat(rnd(2 * x0 - 5 * x1 + 4 * x2 - x3, 3), 16)
        c3 = sat(rnd(x3 - x0 + 3 * (x1 - x2), 3), 16)
        hh = sat(c2 + rnd(c3 * mu, 15), 16)
        hh = sat(c1 + rnd(hh * mu, 15), 16)
        return sat(x1 + rnd(hh * mu, 13), 16)


def slicer_table(cls):
    p = pc.points(cls)
    return (np.round(p.real * 16384).astype(np.int64), np.round(p.imag * 16384).astype(np.int64))


def rot16(xr, xi, theta, sign):
    c, s = pc.cos_sin(theta)
    c = int(c)
    s = int(s) * sign
    return sat(rnd(xr * c + xi * s, 15), 16), sat(rnd(xi * c - xr * s, 15), 16)


class Car:
    """Integer rendering of one tkd_car lane (ACQ, then RUN after commit)."""

    def __init__(self, cls, cma_shift, lms_shift, kpc=556, kic=59):
        self.cls = cls
        self.sr, self.si = slicer_table(cls)
        self.cma_shift = cma_shift
        self.lms_shift = lms_shift
        self.kpc = kpc
        self.kic = kic

    def run(self, z, commit_at, hold_from=None):
        """commit_at: symbol of the class decision (None for none).
        hold_from: first symbol of a block in ACQ; pending updates are
        dropped there and the taps are kept in self.held."""
        zr = z[:, 0]
        zi = z[:, 1]
        fr = np.zeros(12, dtype=np.int64)
        fi = np.zeros(12, dtype=np.int64)
        fr[5] = 4 << 12 << 16
        nsym = (len(z) - 6) // 2
        out = np.zeros((nsym, 2), dtype=np.int64)
        pend = []
        phi = [0]
        omega = 0
        mode = "ACQ"
        self.held = None
        for k in range(nsym):
            if k == hold_from:
                pend = []
                self.held = (fr >> 16, fi >> 16)
            if k == commit_at:
                pw = np.mean((out[k - 1024:k, 0] / 16384.0) ** 2 + (out[k - 1024:k, 1] / 16384.0) ** 2)
                gain = int(round(16384 / np.sqrt(pw)))
                frs = sat(rnd((fr >> 16) * gain, 14), 16)
                fis = sat(rnd((fi >> 16) * gain, 14), 16)
                fr = frs << 16
                fi = fis << 16
                pend = []
                mode = "RUN"
                phi = [0] * (k + 1)
                omega = 0
            while pend and pend[0][0] <= k - DELAY_CAR:
                j, er, ei, sh = pend.pop(0)
                idx = 2 * j + 5 - np.arange(12)
                hr = zr[idx]
                hi = zi[idx]
                pr = er * hr + ei * hi
                pim = ei * hr - er * hi
                fr = sat(fr + rnd(pr, sh + 1), 32)
                fi = sat(fi + rnd(pim, sh + 1), 32)
            idx = 2 * k + 5 - np.arange(12)
            ok = idx >= 0
            hr = np.where(ok, zr[np.clip(idx, 0, None)], 0)
            hi = np.where(ok, zi[np.clip(idx, 0, None)], 0)
            f_r = fr >> 16
            f_i = fi >> 16
            yr = sat(rnd(int(np.sum(f_r * hr - f_i * hi)), 13), 16)
            yi = sat(rnd(int(np.sum(f_r * hi + f_i * hr)), 13), 16)
            if mode == "ACQ":
                theta = 0
                ypr, ypi = yr, yi
                q = rnd(yr * yr + yi * yi, 14)
                w = sat(16384 - q, 16)
                er = sat(rnd(yr * w, 14), 16)
                ei = sat(rnd(yi * w, 14), 16)
                if hold_from is None or k < hold_from:
                    pend.append((k, er, ei, self.cma_shift))
                out[k] = (ypr, ypi)
                continue
            theta = phi[k - 15] if k >= 15 and len(phi) > k - 15 else 0
            ypr, ypi = rot16(yr, yi, theta, 1)
            dist = self.sr * self.sr + self.si * self.si - 2 * (ypr * self.sr + ypi * self.si)
            dec = int(np.argmin(dist))
            dr = int(self.sr[dec])
            di = int(self.si[dec])
            e = sat(rnd(ypi * dr - ypr * di, 14), 16)
            if k == commit_at:
                e = 0
            phi.append((phi[k] + rnd(omega, 4) + self.kpc * e) & 0xFFFFFFFF)
            omega = sat(omega + self.kic * e, 32)
            xr = sat(dr - ypr, 16)
            xi = sat(di - ypi, 16)
            er, ei = rot16(xr, xi, theta, -1)
            pend.append((k, er, ei, self.lms_shift))
            out[k] = (ypr, ypi)
        return out


def noise_gain(taps, bank):
    """Equalizer and filter noise gain of the tkd_car page, as a real number."""
    g = pc.rrc_taps_int(bank)
    a = [int(np.dot(g[:len(g) - 2 * lag], g[2 * lag:])) for lag in range(12)]
    big_a = [rnd(v, 14) for v in a]
    fr, fi = [int(v) for v in taps[0]], [int(v) for v in taps[1]]
    total = 0
    for lag in range(12):
        sl = sum(fr[m] * fr[m + lag] + fi[m] * fi[m + lag] for m in range(12 - lag))
        total += (1 if lag == 0 else 2) * big_a[lag] * sl
    return total * 2.0 ** -40


def align(y, sym, max_lag=300):
    """Lag at which y[i] best matches sym[i + lag]."""
    best = (-1.0, 0)
    for lag in range(0, max_lag):
        n = min(len(y), len(sym) - lag)
        c = abs(np.vdot(sym[lag:lag + n], y[:n])) / n
        if c > best[0]:
            best = (c, lag)
    return best[1]


def mer_da(y, sym, max_lag=300):
    """Data-aided MER after alignment, with a fitted complex gain."""
    lag = align(y, sym, max_lag)
    n = min(len(y), len(sym) - lag)
    s = sym[lag:lag + n]
    yy = y[:n]
    g = np.vdot(s, yy) / np.vdot(s, s)
    err = yy / g - s
    return 10 * np.log10(np.mean(np.abs(s) ** 2) / np.mean(np.abs(err) ** 2))


def run_mer(cls, sps, alpha, tau, fo, esn0=20.0, nsym=12000, seed=0, cma_shift=12, lms_shift=10):
    """MER of the integer chain and of the ideal receiver on the same symbols,
    after 2,500 symbols of CMA and 2,500 of decision-directed settling."""
    rng = np.random.default_rng(seed)
    x, sym = pc.channel(cls, nsym, sps, alpha, esn0, tau=tau, fo=fo, rng=rng, level=LEVEL)
    bank = int(round(alpha / 0.05)) - 1
    rate = int(round(4 / sps * 2 ** 30))
    if bank not in GAIN_CACHE:
        GAIN_CACHE[bank] = gardner_detector_gain(bank)
    kd = GAIN_CACHE[bank]
    kp_r, ki_r = loop_gains(BNT_TIM)
    kp = int(round(kp_r / kd * 2 ** 16))
    ki = int(round(ki_r / kd * 2 ** 24))
    rot = int(round((fo + 1e-5 / sps) * 2 ** 32))
    z = Tim(rot, rate, bank, kp, ki).run(x)
    commit = 2500
    out = Car(cls, cma_shift, lms_shift).run(z, commit)
    first = commit + 2500
    y = (out[first:, 0] + 1j * out[first:, 1]) / 16384.0
    lag = align(y, sym[first - 200:]) + first - 200
    n = min(len(y), len(sym) - 80 - lag)
    y = y[:n]
    ks = np.arange(lag, lag + n)
    s = sym[ks]
    g = np.vdot(s, y) / np.vdot(s, s)
    mer = 10 * np.log10(np.mean(np.abs(s) ** 2) / np.mean(np.abs(y / g - s) ** 2))
    ref = pc.ideal_mer(cls, x, sym, sps, alpha, tau, fo, level=LEVEL, ks=ks)
    return ref, mer



def lagrange(xs, mu, nodes):
    y = 0
    for i, ni in enumerate(nodes):
        w = 1.0
        for nj in nodes:
            if nj != ni:
                w *= (mu - nj) / (ni - nj)
        y = y + w * xs[i]
    return y


def interpolation_sir(sps, alpha, six_point):
    """Signal to interpolation error of a band-limited QPSK signal, in
    floating point, averaged over four fractional intervals."""
    errs = []
    sigs = []
    for mu in (0.2, 0.4, 0.6, 0.8):
        xa, _ = pc.channel("QPSK", 2000, sps, alpha, 300.0, rng=np.random.default_rng(5))
        xb, _ = pc.channel("QPSK", 2000, sps, alpha, 300.0, tau=-mu / sps, rng=np.random.default_rng(5))
        n = len(xa) - 6
        if six_point:
            y = lagrange([xa[k:n + k] for k in range(6)], mu, [-2, -1, 0, 1, 2, 3])
        else:
            x0, x1, x2, x3 = xa[1:n + 1], xa[2:n + 2], xa[3:n + 3], xa[4:n + 4]
            c1 = (x2 - x0) / 2
            c2 = x0 - 2.5 * x1 + 2 * x2 - 0.5 * x3
            c3 = (x3 - x0) / 2 + 1.5 * (x1 - x2)
            y = ((c3 * mu + c2) * mu + c1) * mu + x1
        ref = xb[2:n + 2]
        errs.append(np.mean(np.abs(y - ref) ** 2))
        sigs.append(np.mean(np.abs(ref) ** 2))
    return 10 * np.log10(np.mean(sigs) / np.mean(errs))


def apsk_offset_error(cls, esn0, nsym, rng, max_residual=0.015, lags=(1, 2, 4, 8, 16)):
    """Fine offset estimate of tkd_car on blind-scaled symbols: gate on the
    outer ring from the power of the preceding window, 16-bit angles, lagged
    differences raised to the ring order, each lag resolving the ambiguity of
    the next. Returns the error in cycles per symbol and the gated pairs of
    lag one."""
    pts = pc.points(cls)
    s = pts[rng.integers(0, len(pts), nsym + 256)]
    n0 = 10 ** (-esn0 / 10)
    kappa = np.mean(np.abs(pts) ** 4)
    g = np.sqrt((1 + n0) / (kappa + 4 * n0 + 2 * n0 ** 2))
    df = rng.uniform(-max_residual, max_residual)
    k = np.arange(nsym + 256)
    w = np.sqrt(n0 / 2) * (rng.standard_normal(len(k)) + 1j * rng.standard_normal(len(k)))
    y = g * (s + w) * np.exp(1j * (2 * np.pi * df * k + rng.uniform(0, 2 * np.pi)))
    p = np.mean(np.abs(y[:256]) ** 2)
    r = pc.apsk_radii(cls)
    ra, rb, m = (r[0], r[1], 12) if cls == "16APSK" else (r[1], r[2], 16)
    thr = p * ((ra + rb) / 2) ** 2
    yb = y[256:]
    gate = np.abs(yb) ** 2 >= thr
    ang = np.round(np.angle(yb) / (2 * np.pi) * 65536).astype(np.int64) & 0xFFFF
    est = 0.0
    npair = 0
    for lag in lags:
        both = gate[lag:] & gate[:-lag]
        b = (m * (ang[lag:] - ang[:-lag])) & 0xFFFF
        c, sn = pc.cos_sin(b.astype(np.int64) << 16)
        a = np.angle(np.sum(c[both]) + 1j * np.sum(sn[both])) / (2 * np.pi)
        d = a - m * lag * est
        d -= np.round(d)
        est += d / (m * lag)
        if lag == 1:
            npair = int(np.sum(both))
    return est - df, npair


def main():
    what = sys.argv[1] if len(sys.argv) > 1 else "mer"
    if what == "rrc":
        for alpha in (0.05, 0.1, 0.2, 0.35):
            tx = pc.rrc_pulse(alpha, np.arange(-320, 321) / 4.0)
            bank = int(round(alpha / 0.05)) - 1
            rx = pc.rrc_taps_int(bank).astype(float)
            p = np.convolve(tx, rx)
            c = len(p) // 2
            taps = np.concatenate([p[c::-4][::-1], p[c + 4::4]])
            isi = (np.sum(taps ** 2) - p[c] ** 2) / p[c] ** 2
            print("alpha %.2f SIR %.1f dB" % (alpha, -10 * np.log10(isi)))
    elif what == "gardner":
        kp_r, ki_r = loop_gains(BNT_TIM)
        print("BnT %.4f zeta %.3f: Kp.Kd %.3e Ki.Kd %.3e" % (BNT_TIM, ZETA, kp_r, ki_r))
        for bank in range(7):
            kd = gardner_detector_gain(bank)
            print("bank %d alpha %.2f Kd %.4f KP %d KI %d" % (
                bank, 0.05 * (bank + 1), kd, round(kp_r / kd * 2 ** 16), round(ki_r / kd * 2 ** 24)))
    elif what == "farrow":
        for sps, alpha in ((2.1, 0.05), (2.25, 0.2), (2.4, 0.2), (2.7, 0.35), (3.1, 0.25), (4.0, 0.2)):
            print("sps %.2f alpha %.2f: cubic Keys %.1f dB, six-point Lagrange %.1f dB"
                  % (sps, alpha, interpolation_sir(sps, alpha, False), interpolation_sir(sps, alpha, True)))
    elif what == "apsk":
        rng = np.random.default_rng(11)
        for cls, esn0 in (("16APSK", 13.0), ("16APSK", 16.0), ("32APSK", 16.0), ("32APSK", 14.0)):
            for nsym in (1024, 4096, 8192):
                errs = []
                pairs = []
                for _ in range(200):
                    e, npair = apsk_offset_error(cls, esn0, nsym, rng)
                    errs.append(abs(e))
                    pairs.append(npair)
                print("%-6s Es/N0 %4.1f dB N %5d: |error| 95th percentile %.2e, max %.2e cycles per symbol, "
                      "gated pairs %d" % (cls, esn0, nsym, np.percentile(errs, 95), np.max(errs), np.mean(pairs)))
    elif what == "mer":
        rng = np.random.default_rng(7)
        cases = []
        for cls in ("32APSK", "64QAM"):
            for sps, alpha in MER_CASES:
                cases.append((cls, sps, alpha, rng.uniform(0, 1), rng.uniform(-0.02, 0.02),
                              int(rng.integers(1 << 30))))
        with multiprocessing.Pool(min(5, len(cases))) as pool:
            results = pool.map(mer_case, cases)
        worst_rule = 0.0
        for (cls, sps, alpha, tau, fo, seed), (ref, mer) in zip(cases, results):
            inside = sps >= 2 * (1 + alpha) - 1e-9
            if inside:
                worst_rule = max(worst_rule, ref - mer)
            print("%-6s sps %.2f alpha %.2f tau %.2f fo %+.4f ideal %.2f dB fixed %.2f dB loss %.2f dB%s"
                  % (cls, sps, alpha, tau, fo, ref, mer, ref - mer, "" if inside else "  (below 2(1+alpha), D = 4 only)"))
        print("worst loss inside the decimation rule %.2f dB (target 0.25)" % worst_rule)
        sys.exit(0 if worst_rule <= 0.25 else 1)


MER_CASES = ((2.4, 0.2), (2.7, 0.35), (3.1, 0.25), (4.0, 0.2), (5.3, 0.35), (2.25, 0.2))


def mer_case(case):
    cls, sps, alpha, tau, fo, seed = case
    return run_mer(cls, sps, alpha, tau, fo, seed=seed)


if __name__ == "__main__":
    main()
