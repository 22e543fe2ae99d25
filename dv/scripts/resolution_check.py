#!/usr/bin/env python3
import sys

import numpy as np

PERIOD_PS = 1739.0
LSB_PS = PERIOD_PS / 4096.0
MEAN_LIMIT_LSB = 1.0
RMS_FACTOR = 1.15
PHASES = 400000


def load_bins(path):
    data = np.loadtxt(path)
    lines = {}
    for channel in np.unique(data[:, 0]).astype(int):
        rows = data[data[:, 0] == channel]
        lines[channel] = np.cumsum(rows[np.argsort(rows[:, 1]), 2])
    return lines


# Error of an ideally calibrated hit: the age at the sampling edge minus the
# middle of the bin it falls in
def quantization_error(cumulative, age):
    code = np.searchsorted(cumulative, age, side="left")
    lower = np.where(code > 0, cumulative[np.maximum(code - 1, 0)], 0.0)
    return age - (lower + cumulative[code]) / 2.0


def limit_lsb(lines, delta_ps):
    phase = (np.arange(PHASES) + 0.5) / PHASES * PERIOD_PS
    first = quantization_error(lines[0], PERIOD_PS - phase)
    second_phase = np.mod(phase + delta_ps, PERIOD_PS)
    second = quantization_error(lines[1], PERIOD_PS - second_phase)
    return np.std(second - first) / LSB_PS


def main():
    folder = sys.argv[1]
    lines = load_bins(folder + "/bins.txt")
    steps = np.atleast_2d(np.loadtxt(folder + "/steps.txt"))
    failed = 0
    worst_mean = 0.0
    worst_ratio = 0.0
    print("delta_ps pairs mean_lsb rms_lsb limit_lsb ratio verdict")
    for delta, pairs, mean, rms in steps:
        limit = limit_lsb(lines, delta)
        ratio = rms / limit
        good = pairs > 0 and abs(mean) <= MEAN_LIMIT_LSB and ratio <= RMS_FACTOR
        failed += not good
        worst_mean = max(worst_mean, abs(mean))
        worst_ratio = max(worst_ratio, ratio)
        print(f"{delta:.1f} {int(pairs)} {mean:+.3f} {rms:.3f} {limit:.3f} {ratio:.3f} "
              f"{'pass' if good else 'FAIL'}")
    if len(steps) == 0 or np.isnan(worst_mean) or np.isnan(worst_ratio):
        failed += 1
    print(f"RESULT worst mean error {worst_mean:.3f} LSB, worst RMS ratio {worst_ratio:.3f}")
    if failed:
        print(f"TB FAIL resolution: {failed} steps out of bound")
        return 1
    print("TB PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
