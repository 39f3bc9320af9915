#!/usr/bin/env python3
import argparse
import json
import sys

import numpy as np
from scipy import signal

FS = 450e6
ADC_BITS = 12


def _psk(order):
    return np.exp(2j * np.pi * np.arange(order) / order)


def _apsk(rings):
    points = []
    for count, radius, phase in rings:
        points.append(radius * np.exp(1j * (2 * np.pi * np.arange(count) / count + phase)))
    return np.concatenate(points)


def _qam(order):
    side = int(round(np.sqrt(order)))
    levels = np.arange(-(side - 1), side, 2)
    return (levels[None, :] + 1j * levels[:, None]).ravel()


# dvb-s2 rings at rate 3/4 and 4/5
CONSTELLATIONS = {
    "bpsk": lambda: _psk(2),
    "qpsk": lambda: _psk(4) * np.exp(1j * np.pi / 4),
    "8psk": lambda: _psk(8),
    "16apsk": lambda: _apsk([(4, 1.0, np.pi / 4), (12, 2.85, np.pi / 12)]),
    "32apsk": lambda: _apsk([(4, 1.0, np.pi / 4), (12, 2.84, np.pi / 12),
                             (16, 5.27, 0.0)]),
    "16qam": lambda: _qam(16),
    "64qam": lambda: _qam(64),
}


def constellation(name):
    points = CONSTELLATIONS[name.lower()]()
    return points / np.sqrt(np.mean(np.abs(points) ** 2))


# unit energy per symbol, t in symbols
def rrc_pulse(t, rolloff):
    t = np.asarray(t, dtype=float)
    beta = rolloff
    out = np.empty_like(t)
    at_zero = np.abs(t) < 1e-9
    at_pole = np.abs(np.abs(4 * beta * t) - 1.0) < 1e-9 if beta > 0 else np.zeros_like(at_zero)
    regular = ~(at_zero | at_pole)
    tr = t[regular]
    numerator = np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))
    denominator = np.pi * tr * (1 - (4 * beta * tr) ** 2)
    out[regular] = numerator / denominator
    out[at_zero] = 1 - beta + 4 * beta / np.pi
    if beta > 0:
        out[at_pole] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                            + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return out


# mean power 10^(power_db/10) at the adc rate, a power step of null switches the carrier off.
# sent, when given, gets the index of the first symbol and the unit-energy symbols as sent
def carrier(spec, count, fs, rng, sent=None):
    n = np.arange(count)
    power = 10 ** (spec.get("power_db", 0.0) / 10)
    offset = spec.get("offset_hz", 0.0)
    phase = spec.get("phase", 0.0)
    modulation = spec.get("modulation", "qpsk").lower()

    # level steps at given sample indices, a carrier that appears or fades
    level = np.full(count, np.sqrt(power))
    for step in spec.get("power_steps", []):
        step_db = step["power_db"]
        level[int(step["sample"]):] = 0.0 if step_db is None else np.sqrt(10 ** (step_db / 10))
    rotation = np.exp(1j * (2 * np.pi * offset / fs * n + phase))

    if modulation == "tone":
        if sent is not None:
            sent.append((0, np.zeros(0, dtype=complex)))
        return level * rotation

    rate = spec["symbol_rate"]
    rolloff = spec.get("rolloff", 0.25)
    span = int(spec.get("span", 16))
    drift = spec.get("drift_ppm", 0.0) * 1e-6
    timing = spec.get("timing_phase", 0.0)

    # symbol clock with phase and linear drift
    position = n * (rate / fs) * (1 + drift) - timing
    first = int(np.floor(position.min())) - span
    last = int(np.ceil(position.max())) + span
    points = constellation(modulation)
    steps = spec.get("steps")
    labels = rng.integers(0, len(points), last - first + 1)
    symbols = points[labels]

    # modulation changes at given symbol indices
    if steps:
        for step in steps:
            start = max(0, int(step["symbol"]) - first)
            step_points = constellation(step["modulation"])
            symbols[start:] = step_points[rng.integers(0, len(step_points), len(symbols) - start)]

    if sent is not None:
        sent.append((first, symbols.copy()))

    base = np.floor(position).astype(np.int64)
    waveform = np.zeros(count, dtype=complex)
    for j in range(-span, span + 1):
        index = base + j
        waveform += symbols[index - first] * rrc_pulse(position - index, rolloff)

    return waveform * level * rotation


# analog downconverter ahead of the adc
def frontend(x, spec, rng):
    gain = 10 ** (spec.get("gain_db", 0.0) / 20)
    x = x * gain

    # anti-alias low-pass, butterworth on i and q alike
    cutoff = spec.get("anti_alias_hz")
    if cutoff:
        fs = spec.get("fs", FS)
        b, a = signal.butter(int(spec.get("anti_alias_order", 5)), cutoff, fs=fs)
        x = signal.lfilter(b, a, x)

    linewidth = spec.get("lo_linewidth_hz", 0.0)
    if linewidth > 0:
        fs = spec.get("fs", FS)
        walk = np.cumsum(rng.normal(0, np.sqrt(2 * np.pi * linewidth / fs), len(x)))
        x = x * np.exp(1j * walk)

    amplitude = 10 ** (spec.get("iq_gain_db", 0.0) / 20)
    skew = np.deg2rad(spec.get("iq_phase_deg", 0.0))
    i = x.real
    q = amplitude * (x.imag * np.cos(skew) - x.real * np.sin(skew))
    dc = spec.get("dc", [0.0, 0.0])
    return i + dc[0], q + dc[1]


# full scale maps to 2^(bits-1) codes
def adc(i, q, bits=ADC_BITS, full_scale=1.0):
    top = 2 ** (bits - 1)
    scale = top / full_scale
    codes_i = np.clip(np.round(i * scale), -top, top - 1).astype(np.int16)
    codes_q = np.clip(np.round(q * scale), -top, top - 1).astype(np.int16)
    return codes_i, codes_q


def occupied(spec):
    if spec.get("modulation", "qpsk").lower() == "tone":
        return spec.get("offset_hz", 0.0), 0.0
    return spec.get("offset_hz", 0.0), spec["symbol_rate"] * (1 + spec.get("rolloff", 0.25))


def generate(scenario, sent=None):
    rng = np.random.default_rng(scenario.get("seed", 0))
    count = int(scenario["samples"])
    fs = scenario.get("fs", FS)

    x = np.zeros(count, dtype=complex)
    truth = []
    for spec in scenario.get("carriers", []):
        x += carrier(spec, count, fs, rng, sent)
        centre, bandwidth = occupied(spec)
        truth.append({"offset_hz": centre, "bandwidth_hz": bandwidth,
                      "power_db": spec.get("power_db", 0.0)})

    noise_db = scenario.get("noise_db")
    if noise_db is not None:
        sigma = np.sqrt(10 ** (noise_db / 10) / 2)
        x += sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))

    front = dict(scenario.get("frontend", {}))
    front.setdefault("fs", fs)
    i, q = frontend(x, front, rng)
    codes_i, codes_q = adc(i, q, front.get("adc_bits", ADC_BITS), front.get("full_scale", 1.0))
    return codes_i, codes_q, truth


# code^2 per bin, hann window, no overlap, dc in the middle
def ideal_psd(codes_i, codes_q, points=4096):
    x = codes_i.astype(float) + 1j * codes_q.astype(float)
    _, power = signal.welch(x, fs=1.0, window="hann", nperseg=points, noverlap=0,
                            return_onesided=False, scaling="spectrum", detrend=False)
    return np.fft.fftshift(power)


# little-endian int16 pairs (i, q)
def write_stream(path, codes_i, codes_q):
    pairs = np.empty(2 * len(codes_i), dtype="<i2")
    pairs[0::2] = codes_i
    pairs[1::2] = codes_q
    pairs.tofile(path)


# lines "fs", "noise", "carrier offset_hz symbol_rate rolloff power_db modulation" and
# "step carrier symbol sample modulation"
def write_truth_text(path, scenario):
    with open(path, "w") as handle:
        handle.write(f"fs {scenario.get('fs', FS):.6f}\n")
        noise_db = scenario.get("noise_db")
        handle.write(f"noise {noise_db if noise_db is not None else -300.0:.6f}\n")
        for spec in scenario.get("carriers", []):
            rate = spec.get("symbol_rate", 0.0)
            handle.write(f"carrier {spec.get('offset_hz', 0.0):.6f} {rate:.6f} "
                         f"{spec.get('rolloff', 0.25):.6f} {spec.get('power_db', 0.0):.6f} "
                         f"{spec.get('modulation', 'qpsk').lower()}\n")
        # modulation steps with the adc sample at which the pulse of the first new symbol peaks
        for index, spec in enumerate(scenario.get("carriers", [])):
            for step in spec.get("steps", []):
                symbol = int(step["symbol"])
                clock = spec["symbol_rate"] * (1 + spec.get("drift_ppm", 0.0) * 1e-6)
                sample = (symbol + spec.get("timing_phase", 0.0)) * scenario.get("fs", FS) / clock
                handle.write(f"step {index} {symbol} {sample:.3f} {step['modulation'].lower()}\n")


# per carrier: int64 index of the first symbol, uint32 count, then float32 (re, im) pairs, little-endian.
# symbol m peaks at adc sample (m + timing_phase) fs / (rate (1 + drift))
def write_symbols(path, sent):
    with open(path, "wb") as handle:
        np.array([len(sent)], dtype="<u4").tofile(handle)
        for first, symbols in sent:
            np.array([first], dtype="<i8").tofile(handle)
            np.array([len(symbols)], dtype="<u4").tofile(handle)
            pairs = np.empty(2 * len(symbols), dtype="<f4")
            pairs[0::2] = symbols.real
            pairs[1::2] = symbols.imag
            pairs.tofile(handle)


def main(argv=None):
    parser = argparse.ArgumentParser(description="generate a 12-bit i/q adc stream from a scenario")
    parser.add_argument("scenario", help="scenario json")
    parser.add_argument("output", help="int16 i/q stream")
    parser.add_argument("--truth", help="carrier list json")
    parser.add_argument("--truth-text", help="carrier list as plain lines for c++ testbenches")
    parser.add_argument("--symbols", help="sent symbols of every carrier, see write_symbols")
    parser.add_argument("--samples", type=int, help="override the sample count")
    args = parser.parse_args(argv)

    with open(args.scenario) as handle:
        scenario = json.load(handle)
    if args.samples:
        scenario["samples"] = args.samples

    sent = []
    codes_i, codes_q, truth = generate(scenario, sent)
    write_stream(args.output, codes_i, codes_q)
    if args.symbols:
        write_symbols(args.symbols, sent)
    if args.truth:
        with open(args.truth, "w") as handle:
            json.dump({"fs": scenario.get("fs", FS), "samples": len(codes_i), "carriers": truth},
                      handle, indent=1)
    if args.truth_text:
        write_truth_text(args.truth_text, scenario)
    clipped = np.mean((np.abs(codes_i) >= 2047) | (np.abs(codes_q) >= 2047))
    if clipped > 1e-3:
        print(f"warning: {clipped:.2%} of samples at full scale", file=sys.stderr)
    return 0


if __name__ == "__main__":
    sys.exit(main())
