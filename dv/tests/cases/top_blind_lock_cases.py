#!/usr/bin/env python3
import json
import os
import random

CLASSES = ["bpsk", "qpsk", "8psk", "16apsk", "32apsk", "16qam", "64qam"]

# symbol rates kept where one run of tkd_top stays within about a million ADC beats, the low-rate
# cases reach D = 32 and 64
RATE_RANGE = (10e6, 40e6)
LOW_RATE_RANGE = (2e6, 8e6)
LOW_RATE_CLASSES = ["qpsk", "8psk"]


def scenario(rng, modulation, seed, rates):
    rate = round(rng.uniform(*rates), -3)
    rolloff = round(rng.uniform(0.2, 0.35), 3)
    span = rate * (1 + rolloff) / 2
    limit = 200e6 - span
    return {
        "seed": seed,
        "samples": 1 << 20,
        "carriers": [{
            "symbol_rate": rate,
            "rolloff": rolloff,
            "offset_hz": round(rng.uniform(-limit, limit), -3),
            "power_db": round(rng.uniform(-14, -10), 1),
            "modulation": modulation,
            "timing_phase": round(rng.uniform(0, 1), 3),
            "drift_ppm": round(rng.uniform(-20, 20), 1),
        }],
        "noise_db": round(rng.uniform(-42, -38), 1),
    }


def main():
    rng = random.Random(2026)
    folder = os.path.dirname(os.path.abspath(__file__))
    cases = [(f"top_blind_lock_{name}", name, RATE_RANGE) for name in CLASSES]
    cases += [(f"top_blind_lock_low_{name}", name, LOW_RATE_RANGE) for name in LOW_RATE_CLASSES]
    for index, (case, modulation, rates) in enumerate(cases):
        with open(os.path.join(folder, case + ".json"), "w") as handle:
            json.dump(scenario(rng, modulation, 100 + index, rates), handle, indent=1)
            handle.write("\n")


if __name__ == "__main__":
    main()
