#!/usr/bin/env python3
import json
import os
import random

CLASSES = ["bpsk", "qpsk", "8psk", "16apsk", "32apsk", "16qam", "64qam"]

# symbol rates kept where one run of tkd_top stays within about 500,000 ADC beats
RATE_MIN = 10e6
RATE_MAX = 40e6


def scenario(rng, modulation, seed):
    rate = round(rng.uniform(RATE_MIN, RATE_MAX), -3)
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
    for index, modulation in enumerate(CLASSES):
        path = os.path.join(folder, f"top_blind_lock_{modulation}.json")
        with open(path, "w") as handle:
            json.dump(scenario(rng, modulation, 100 + index), handle, indent=1)
            handle.write("\n")


if __name__ == "__main__":
    main()
