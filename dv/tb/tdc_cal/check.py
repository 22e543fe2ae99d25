#!/usr/bin/env python3
import sys

import numpy as np

PERIOD_PS = 1739.0
FINE_ONE = 4096
ERROR_FACTOR = 3.0


def main():
    hits_log2 = None
    span = None
    widths = {}
    table = {}
    with open(sys.argv[1]) as results:
        for line in results:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "hits_log2":
                hits_log2 = int(fields[1])
            elif fields[0] == "span":
                span = int(fields[1])
            elif fields[0] == "bin":
                widths[int(fields[1])] = float(fields[2])
            elif fields[0] == "table":
                table[int(fields[1])] = int(fields[2])
    if hits_log2 is None or span is None or not widths:
        print("TB FAIL accuracy: incomplete results file")
        return 1
    missing = [code for code in range(span) if code not in table]
    if missing:
        print(f"TB FAIL accuracy: no measured entry for codes {missing[:10]}")
        return 1

    # Expected table: middle of each bin as a fraction of the period, which
    # the rounded table hits with no offset
    cumulative = np.cumsum([widths[tap] for tap in sorted(widths)])
    lower = np.concatenate(([0.0], cumulative[:-1]))
    middle = (lower + cumulative)[:span] / 2.0 / PERIOD_PS
    expected = FINE_ONE * middle
    sigma = FINE_ONE * np.sqrt(middle * (1.0 - middle) / 2.0**hits_log2)
    measured = np.array([table[code] for code in range(span)], dtype=float)
    inl = measured - expected
    bound = ERROR_FACTOR * sigma.max() + 0.5
    worst = int(np.argmax(np.abs(inl)))
    print(f"RESULT accuracy hits_log2={hits_log2} codes={span} "
          f"inl_max={abs(inl[worst]):.2f} LSB at code {worst} inl_rms={np.sqrt(np.mean(inl**2)):.2f} "
          f"predicted_max={sigma.max():.2f} predicted_rms={np.sqrt(np.mean(sigma**2)):.2f} "
          f"bound={bound:.2f} LSB")
    if abs(inl[worst]) > bound:
        print("TB FAIL accuracy: calibrated INL beyond three times the code-density error")
        return 1
    print("TB PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
