#!/usr/bin/env python3
import sys

import numpy as np

SEGMENTS = 32
FINE_ONE = 4096
# Bound on a segment's mean, beyond the one output LSB of the requirements'
# time-difference target: three standard errors of the mean, because a
# segment holds only tens of pairs.
STANDARD_ERRORS = 3.0
MIN_PAIRS = 20


def read(path):
    params = {}
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "params":
                params = {fields[i]: float(fields[i + 1]) for i in range(1, len(fields), 2)}
            elif fields[0] == "pair":
                rows.append([float(value) for value in fields[1:]])
            else:
                raise ValueError(f"unparsed line: {line.strip()}")
    if not params or not rows:
        raise ValueError("no parameters or no pairs")
    return params, np.array(rows)


def main():
    params, rows = read(sys.argv[1])
    period = params["period_ps"]
    lsb = period / FINE_ONE
    base = int(params["base"])
    shift = int(params["shift"])

    def walk(width_lsb):
        width_ps = np.asarray(width_lsb, dtype=float) * lsb
        return params["amplitude_ps"] * params["scale_ps"] / (width_ps + params["scale_ps"]) / lsb

    # Table at the segment ends, as the test programs it, and the correction
    # of the specification
    ends = base + np.arange(SEGMENTS + 1) * (1 << shift)
    at_ends = np.rint(walk(ends)).astype(np.int64)
    offsets = at_ends[:-1]
    slopes = at_ends[1:] - at_ends[:-1]

    def correction(width):
        width = np.asarray(width, dtype=np.int64)
        d = np.maximum(width - base, 0)
        s = d >> shift
        beyond = s >= SEGMENTS
        segment = np.where(beyond, SEGMENTS - 1, s)
        r = (d >> (shift - 8)) & 255
        c = np.where(beyond, offsets[segment] + slopes[segment],
                     offsets[segment] + ((slopes[segment] * r + 128) >> 8))
        return np.clip(c, 0, FINE_ONE - 1)

    phase = rows[:, 0].astype(int)
    width = rows[:, 1].astype(np.int64)
    measured = rows[:, 2]
    true_walk = rows[:, 3] / lsb
    model_c = rows[:, 4].astype(np.int64)
    segment = np.minimum(np.maximum(width - base, 0) >> shift, SEGMENTS)

    failures = []
    if any((phase == index).sum() < MIN_PAIRS for index in range(3)):
        failures.append("a phase has too few pairs")

    # Offset between the two channels' calibrations, from the pairs with no
    # walk, taken off every difference
    no_walk = phase == 0
    offset = (measured[no_walk] - true_walk[no_walk]).mean()
    offset_error = (measured[no_walk] - true_walk[no_walk]).std(ddof=1) / np.sqrt(no_walk.sum())
    measured = measured - offset
    print(f"channel offset {offset:.2f} +- {offset_error:.2f} LSB from {no_walk.sum()} pairs with no walk")

    after = phase == 2
    wrong_c = np.nonzero(model_c[after] != correction(width[after]))[0]
    if wrong_c.size:
        failures.append(f"{wrong_c.size} pairs where the reference model's c differs from NumPy's")

    # Mean and RMS per segment before and after correction. The expected
    # difference is the walk before correction and the fit error (walk
    # minus c) after it; the fit error over the segment comes from a fine
    # grid of widths.
    print("segment  walk_mean  pairs_before  mean_before  rms_before  pairs_after  mean_after  rms_after"
          "  fit_mean  fit_max  status")
    for index in range(SEGMENTS + 1):
        start = ends[min(index, SEGMENTS)]
        grid = np.arange(start, start + (1 << shift), 4)
        fit = walk(grid) - correction(grid)
        before = (phase == 1) & (segment == index)
        later = after & (segment == index)
        if before.sum() < MIN_PAIRS or later.sum() < MIN_PAIRS:
            continue
        status = "ok"
        for selected, expected in ((before, true_walk), (later, true_walk - correction(width))):
            error = measured[selected] - expected[selected]
            bound = 1.0 + STANDARD_ERRORS * np.hypot(error.std(ddof=1) / np.sqrt(selected.sum()),
                                                     offset_error)
            if abs(error.mean()) > bound:
                status = "FAIL"
                failures.append(f"segment {index}: mean error {error.mean():.2f} LSB beyond {bound:.2f}")
        print("%7d  %9.2f  %12d  %11.2f  %10.2f  %11d  %10.2f  %9.2f  %8.2f  %7.2f  %s" % (
            index, true_walk[before].mean(), before.sum(), measured[before].mean(),
            np.sqrt((measured[before] ** 2).mean()), later.sum(), measured[later].mean(),
            np.sqrt((measured[later] ** 2).mean()), fit.mean(), np.abs(fit).max(), status))

    walked = phase == 1
    print(f"all pairs: before correction mean {measured[walked].mean():.2f} LSB rms "
          f"{np.sqrt((measured[walked] ** 2).mean()):.2f}; after correction mean {measured[after].mean():.2f} "
          f"LSB rms {np.sqrt((measured[after] ** 2).mean()):.2f}; error of the measurement itself rms "
          f"{np.sqrt(((measured[walked] - true_walk[walked]) ** 2).mean()):.2f} LSB")
    if failures:
        for failure in failures:
            print("FAIL", failure)
        sys.exit(1)
    print("TB PASS")


if __name__ == "__main__":
    main()
