#!/usr/bin/env python3
import subprocess
import sys
import tempfile

import numpy as np

LLR_THRESHOLDS = np.array([4.0, 8.0, 16.0])
QPSK_LEVELS = np.array([64.0, -64.0])           # bit 0, bit 1
QAM_LEVELS = np.array([32.0, 96.0, -32.0, -96.0])  # b0 b1 = 00, 01, 10, 11
# Hard decisions must agree except where the LLR is exactly zero. A magnitude
# may differ only when a floating-point amplitude threshold lies within one
# amplitude step of the sample, because the model truncates its thresholds.
AMPLITUDE_TOLERANCE = 1.0


def max_log_llr(samples, variance, levels, bit_of_level):
    """LLR favouring a one, from the nearest level on each side."""
    distance = (samples[:, None] - levels[None, :]) ** 2
    ones = np.where(bit_of_level[None, :] == 1, distance, np.inf).min(axis=1)
    zeros = np.where(bit_of_level[None, :] == 0, distance, np.inf).min(axis=1)
    return (zeros - ones) / (2.0 * variance)


def quantize(llr):
    return (np.abs(llr)[:, None] >= LLR_THRESHOLDS[None, :]).sum(axis=1)


def amplitude_thresholds(variance, modulation, bit):
    """Sample amplitudes at which |LLR| crosses each threshold."""
    thresholds = []
    for level in LLR_THRESHOLDS:
        if modulation == 0:
            thresholds.append(level * variance / 128.0)
        elif bit == 0:
            inner = level * variance / 64.0
            thresholds.append(np.where(inner <= 64.0, inner, level * variance / 128.0 + 32.0))
        else:
            thresholds.append(level * variance / 64.0)
    return np.array(thresholds).T


def check(rows):
    modulation = rows[:, 0]
    variance = np.maximum(rows[:, 1].astype(float), 1e-9)
    sample = rows[:, 2].astype(float)
    soft = [rows[:, 3], rows[:, 4]]
    failures = 0

    for mod, bit in ((0, 0), (1, 0), (1, 1)):
        pick = modulation == mod
        y = sample[pick]
        s2 = variance[pick]
        model_soft = soft[bit][pick]
        if mod == 0:
            llr = max_log_llr(y, s2, QPSK_LEVELS, np.array([0, 1]))
            amplitude = np.abs(y)
        else:
            bits = np.array([0b00, 0b01, 0b10, 0b11])
            bit_of_level = (bits >> (1 - bit)) & 1
            llr = max_log_llr(y, s2, QAM_LEVELS, bit_of_level)
            amplitude = np.abs(y) if bit == 0 else np.abs(np.abs(y) - 64.0)

        hard = (llr > 0).astype(int)
        magnitude = quantize(llr)
        model_hard = (model_soft >> 2) & 1
        model_magnitude = model_soft & 3

        tie = llr == 0
        hard_bad = (hard != model_hard) & ~tie
        near = (np.abs(amplitude[:, None] - amplitude_thresholds(s2, mod, bit)) <
                AMPLITUDE_TOLERANCE).any(axis=1)
        magnitude_bad = (magnitude != model_magnitude) & ~near & ~tie
        name = ("QPSK", "16QAM b0", "16QAM b1")[mod + bit]
        print(f"{name}: {pick.sum()} values, {hard_bad.sum()} hard mismatches, "
              f"{magnitude_bad.sum()} magnitude mismatches, {(near & (magnitude != model_magnitude)).sum()} "
              "within tolerance")
        for index in np.flatnonzero(hard_bad | magnitude_bad)[:5]:
            print(f"  variance {s2[index]:.0f} sample {y[index]:.0f}: model {model_soft[index]}, "
                  f"float hard {hard[index]} magnitude {magnitude[index]}")
        failures += int(hard_bad.sum() + magnitude_bad.sum())
    return failures


def main():
    if len(sys.argv) != 2:
        print("usage: check_combiner.py CFEC_MODEL", file=sys.stderr)
        return 2
    with tempfile.NamedTemporaryFile(suffix=".txt") as dump:
        subprocess.run([sys.argv[1], "combiner", dump.name], check=True)
        rows = np.loadtxt(dump.name, dtype=np.int64, ndmin=2)
    if rows.shape[0] == 0:
        print("FAIL: no samples")
        return 1
    failures = check(rows)
    print("PASS" if failures == 0 else f"FAIL: {failures} mismatches")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
