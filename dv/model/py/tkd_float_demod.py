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

FloatLane below is the same chain in floating point (no rounding, saturation
or table), the reference of the MER sweep in dv/unit/mer.
"""

import cmath
import math
import multiprocessing
import sys
from collections import deque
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
        integ = 0
        pend = []
        u_r = []
        u_i = []
        z = []
        g = self.g
        for n in range(n_in):
            hist_r = hist_r[1:] + [int(rr[n])]
            hist_i = hist_i[1:] + [int(ri[n])]
            corr = 0
            while pend and pend[0][0] <= len(u_r) - 1:
                corr += 4 * pend.pop(0)[1]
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
                        v = sat(-e, 16)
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



# gardner gains of the tkd_tim table, per roll-off bank
KP_TABLE = (41387, 18614, 12103, 9020, 7214, 6050, 5239)
KI_TABLE = (28259, 12710, 8264, 6159, 4926, 4131, 3578)
CLASS_CODES = {"BPSK": 1, "QPSK": 2, "8PSK": 3, "16APSK": 4, "32APSK": 5, "16QAM": 6, "64QAM": 7}
APSK_LAGS = (1, 2, 4, 8, 16)


def rrc_taps_float(bank):
    alpha = 0.05 * (bank + 1)
    g0 = pc.rrc_pulse(alpha, (np.arange(65) - 32) / 4.0)
    return g0 / np.sum(g0)


def apsk_offset_estimate(acc, order):
    """Offset in cycles per symbol from the lagged-difference sums of the
    block, each lag resolving the ambiguity of the next."""
    estimate = 0.0
    for lag, value in zip(APSK_LAGS, acc):
        angle = cmath.phase(value) / (2 * math.pi) if value != 0 else 0.0
        step = angle - order * lag * estimate
        step -= math.floor(step + 0.5)
        estimate += step / (order * lag)
    return estimate


class FloatLane:
    """One lane of tkd_tim and tkd_car in floating point.

    Values keep the scale of the integer chain divided by 2^15, so the
    constellation unit of the slicer is 0.5. The block start and block end
    lane samples, the class and the gardner and loop settings are those of
    the bit-true run; the tap gain at the decision is one over the square
    root of the block power less the chain noise, from the true lane noise.
    """

    def __init__(self, cls, rate_word, rot_word, bank, n0, block_start, block_end,
                 cma_shift=12, lms_shift=10, kpc=556, kic=59):
        self.cls = cls
        self.w = rate_word / 2.0 ** 30
        self.rot = rot_word / 2.0 ** 32
        self.g = rrc_taps_float(bank)
        self.kp = KP_TABLE[bank] / 2.0 ** 15
        self.ki = KI_TABLE[bank] / 2.0 ** 23
        self.n0 = n0
        self.block_start = block_start
        self.block_end = block_end
        self.cma_step = 2.0 ** -cma_shift
        self.lms_step = 2.0 ** -lms_shift
        self.phase_step = kpc / 2.0 ** 16
        self.freq_step = kic / 2.0 ** 20
        self.points = 0.5 * pc.points(cls)
        autocorrelation = [float(np.dot(self.g[:65 - 2 * lag], self.g[2 * lag:])) for lag in range(12)]
        self.autocorrelation = np.array(autocorrelation)

    def noise_gain(self, taps):
        total = 0.0
        for lag in range(12):
            s = float(np.real(np.sum(taps[:12 - lag] * np.conj(taps[lag:]))))
            total += (1 if lag == 0 else 2) * self.autocorrelation[lag] * s
        return total

    def block_phase(self, sums):
        if self.cls == "BPSK":
            return (cmath.phase(sums[0]) / (2 * math.pi) % 1.0) / 2
        if self.cls in ("QPSK", "16QAM", "64QAM"):
            return ((cmath.phase(sums[1]) / (2 * math.pi) - 0.5) % 1.0) / 4
        if self.cls == "8PSK":
            return (cmath.phase(sums[2]) / (2 * math.pi) % 1.0) / 8
        return 0.0

    def run(self, x, first_seq):
        """x: lane samples from first_seq on (complex, full scale 1). Returns
        the symbols as (seq, value, acq) in token order."""
        # tkd_tim state
        w = self.w
        farrow_out = np.zeros(2 * len(x) + 200, dtype=complex)
        outputs = 0
        h0 = h1 = h2 = h3 = 0j
        phase = 0.0
        acc = 0.0
        corr = 0.0
        integ = 0.0
        pending_timing = deque()
        filtered = 0
        z_last = 0j
        z_before = 0j
        g = self.g[::-1].copy()

        # tkd_car state
        history = np.zeros(2 * len(x) // 2 + 64, dtype=complex)
        halves = 0
        taps = np.zeros(12, dtype=complex)
        taps[5] = 2.0
        mode = "acq"
        acq = True
        pending = deque()
        phase_errors = {}
        symbols = 0
        loop_index = loop_base = 0
        phi = phi_start = 0.0
        omega = 0.0
        first_after = False
        latch_next = decision_next = False
        window_sum = 0.0
        last_window = 0.0
        held_noise = 0.0
        block_power = 0.0
        block_count = 0
        power_sums = [0j, 0j, 0j]
        gate = 0.0
        angles = deque(maxlen=16)
        apsk_acc = [0j] * 5
        order = 12 if self.cls == "16APSK" else 16
        apsk = self.cls in ("16APSK", "32APSK")
        if apsk:
            r = pc.apsk_radii(self.cls)
            ring_a, ring_b = (r[0], r[1]) if self.cls == "16APSK" else (r[1], r[2])
            gate_ratio = ((ring_a + ring_b) / 2) ** 2
        points = self.points
        out = []
        two_pi = 2 * math.pi

        for n in range(len(x)):
            seq = first_seq + n
            block_flag = seq == self.block_start
            boundary_flag = seq + 1 == self.block_end

            # front rotator
            sample = x[n] * cmath.exp(-1j * two_pi * phase)
            phase = (phase + self.rot) % 1.0
            h0, h1, h2, h3 = h1, h2, h3, sample

            # a gardner correction whose farrow output has been produced moves this sample alone
            corr = 0.0
            while pending_timing and pending_timing[0][0] < outputs:
                corr += 4 * pending_timing.popleft()[1]

            # timing nco and cubic farrow
            weff = min(max(w + corr, 0.5), 2.0)
            t = acc + weff
            count = int(t)
            acc = t - count
            have = False
            z = 0j
            for j in range(1, count + 1):
                mu = min(max(1.0 - (t - j) / w, 0.0), 1.0)
                c1 = (h2 - h0) / 2
                c2 = h0 - 2.5 * h1 + 2 * h2 - 0.5 * h3
                c3 = (h3 - h0) / 2 + 1.5 * (h1 - h2)
                farrow_out[outputs + 64] = ((c3 * mu + c2) * mu + c1) * mu + h1
                index = outputs
                outputs += 1
                if index % 2:
                    continue

                # matched filter at T/2 and the gardner detector at the strobes
                z = complex(np.dot(g, farrow_out[index: index + 65]))
                have = True
                tz = filtered
                filtered += 1
                if tz % 2 == 0 and tz >= 2:
                    k = tz // 2
                    a = (z_before - z) / 2
                    e = a.real * z_last.real + a.imag * z_last.imag
                    v = -e
                    integ += v * self.ki
                    pending_timing.append((4 * (k + 16), integ + v * self.kp))
                z_before = z_last
                z_last = z

            # tkd_car, one token per lane sample with data or a flag
            if not (have or block_flag or boundary_flag):
                continue
            if latch_next:
                if decision_next:
                    signal = block_power / block_count - self.n0 * w * held_noise
                    gain = 1.0 / math.sqrt(4 * signal) if signal > 0 else 0.0
                    taps *= gain
                    pending.clear()
                    phase_errors.clear()
                    phi_start = self.block_phase(power_sums)
                    phi = phi_start
                    loop_index = loop_base = symbols
                    omega = apsk_offset_estimate(apsk_acc, order) if apsk else 0.0
                    mode = "run"
                    acq = False
                    first_after = True
                latch_next = decision_next = False
            if block_flag and mode != "hold":
                mode = "hold"
                pending.clear()
                phase_errors.clear()
                held_noise = self.noise_gain(taps)
                gate = last_window / 256 * gate_ratio if apsk else 0.0
                angles.clear()
                apsk_acc = [0j] * 5
                power_sums = [0j, 0j, 0j]
                block_power = 0.0
                block_count = 0
            if have:
                history[halves + 12] = z
                tz = halves
                halves += 1
                if tz >= 5 and (tz - 5) % 2 == 0:
                    k = symbols
                    symbols += 1

                    # equalizer updates 16 symbols late
                    while pending and pending[0][0] + 16 <= k:
                        j, error, step = pending.popleft()
                        segment = history[2 * j + 6: 2 * j + 18][::-1]
                        taps += step * error * np.conj(segment)
                    segment = history[2 * k + 6: 2 * k + 18][::-1]
                    y = complex(np.dot(taps, segment))
                    power = y.real * y.real + y.imag * y.imag

                    # phase loop, theta(k) = phi(k - 15)
                    theta = 0.0
                    if not acq:
                        if k >= loop_base + 15:
                            while loop_index < k - 15:
                                e = phase_errors.pop(loop_index, 0.0)
                                phi += omega + self.phase_step * e
                                omega += self.freq_step * e
                                loop_index += 1
                        theta = phi if k >= loop_base + 15 else phi_start
                    d = y * cmath.exp(-1j * two_pi * theta) if theta else y

                    if mode == "acq":
                        pending.append((k, y * (1 - 4 * power), self.cma_step))
                    elif mode == "run":
                        label = int(np.argmin(np.abs(points - d)))
                        s = points[label]
                        error = (s - d) * cmath.exp(1j * two_pi * theta)
                        pending.append((k, error, self.lms_step))
                        phase_errors[k] = 0.0 if first_after else d.imag * s.real - d.real * s.imag
                    first_after = False

                    if mode == "hold":
                        p2 = y * y
                        p4 = p2 * p2
                        power_sums[0] += p2
                        power_sums[1] += p4
                        power_sums[2] += p4 * p4
                        block_power += power
                        block_count += 1
                        if apsk:
                            angle = cmath.phase(y) / two_pi
                            gated = power >= gate
                            if gated:
                                for slot, lag in enumerate(APSK_LAGS):
                                    if lag > len(angles):
                                        continue
                                    earlier, earlier_gated = angles[len(angles) - lag]
                                    if earlier_gated:
                                        apsk_acc[slot] += cmath.exp(1j * two_pi * order * (angle - earlier))
                            angles.append((angle, gated))
                    window_sum += power
                    if k % 256 == 255:
                        last_window = window_sum
                        window_sum = 0.0
                    out.append((seq, d, acq))
            if boundary_flag:
                latch_next = True
                decision_next = mode == "hold"
        return out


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
