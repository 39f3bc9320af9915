#!/usr/bin/env python3
"""Symbol-level prototype of the APSK start check sector (tkd_car page, APSK start check)."""

import sys

import numpy as np

from tkd_proto_common import apsk_radii, points


def constellation(order):
    name = f"{order}APSK"
    return apsk_radii(name), points(name)


def sector(order, x, y, wide):
    angle = np.rad2deg(np.arctan2(y, x))
    if order == 16:
        limit = 90.0 if wide else 60.0
        return np.where(np.abs(angle) < limit, 0, np.where(angle >= 0, 1, -1))
    limit = 68.2 if wide else 45.0
    steps = np.round(angle / 90.0).astype(int)
    steps = np.where(steps == -2, 2, steps)
    return np.where(np.abs(angle) < limit, 0, np.where(steps == 0, np.sign(angle).astype(int), steps))


def sector_errors(rng, order, length, esn0_db, steps, delta, wide, windows):
    radii, points = constellation(order)
    spacing = 22.5 if order == 32 else 30.0
    sigma = np.sqrt(10.0 ** (-esn0_db / 10.0) / 2.0)
    symbols = points[rng.integers(0, len(points), (windows, length))]
    turn = np.exp(1j * np.deg2rad(steps * spacing + delta))
    noise = sigma * (rng.standard_normal((windows, length)) + 1j * rng.standard_normal((windows, length)))
    y = symbols * turn + noise
    q = np.abs(y) ** 2
    a = np.angle(y)
    inner = q < ((radii[0] + radii[1]) / 2.0) ** 2
    if order == 16:
        outer = ~inner
        fine = np.angle(-np.sum(np.where(outer, np.exp(12j * a), 0), 1))
        vector = np.sum(np.where(inner, np.exp(4j * a), 0), 1) * np.exp(-1j * (np.pi + fine / 3.0))
    else:
        middle = ~inner & (q < ((radii[1] + radii[2]) / 2.0) ** 2)
        outer = ~(inner | middle)
        fine = np.angle(np.sum(np.where(outer, np.exp(16j * a), 0), 1))
        vector = np.sum(np.where(inner, np.exp(4j * a), 0), 1) * np.exp(-1j * (np.pi + fine / 4.0))
        vector += np.conj(np.sum(np.where(middle, np.exp(12j * a), 0), 1) * np.exp(-1j * (np.pi + 0.75 * fine)))
    found = sector(order, vector.real, vector.imag, wide)
    modulus = 3 if order == 16 else 4
    return np.mean((found - steps) % modulus != 0)


def main():
    windows = int(sys.argv[1]) if len(sys.argv) > 1 else 4000
    rng = np.random.default_rng(1)
    cases = [(0, 0.0), (0, 2.0), (1, 3.5), (1, -1.0), (-1, 3.5), (2, 0.0)]
    print("class  Es/N0  window  sector  wrong sector, locked lane (s = 0) and off lane (s = +-1, 2), "
          "delta up to 3.5 degrees")
    for order in (32, 16):
        for esn0_db in (16.0, 17.0, 20.0):
            for length, wide in ((152, False), (440, False), (952, True)):
                locked = [sector_errors(rng, order, length, esn0_db, steps, delta, wide, windows)
                          for steps, delta in cases if steps == 0]
                off = [sector_errors(rng, order, length, esn0_db, steps, delta, wide, windows)
                       for steps, delta in cases if steps != 0 and (order == 32 or steps != 2)]
                print(f"{order}APSK {esn0_db:4.0f} dB {length:6d}  {'wide' if wide else 'narrow':6s}  "
                      f"{max(locked):.4f}  {max(off):.4f}")


if __name__ == "__main__":
    main()
