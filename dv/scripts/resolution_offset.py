#!/usr/bin/env python3
import sys

import numpy as np

PERIOD_PS = 1739.0
LSB_PS = PERIOD_PS / 4096.0
HITS_LOG2 = 25
SEEDS = 2000
MEASURED_LSB = 0.535  # smallest step mean of the resolution run


def load_bins(path):
    data = np.loadtxt(path)
    lines = {}
    for channel in np.unique(data[:, 0]).astype(int):
        rows = data[data[:, 0] == channel]
        lines[channel] = np.cumsum(rows[np.argsort(rows[:, 1]), 2])
    return lines


# Middle of each code's share of one period and the chance of a hit in it
def code_shares(cumulative):
    lower = np.clip(np.concatenate(([0.0], cumulative[:-1])), 0.0, PERIOD_PS)
    upper = np.clip(cumulative, 0.0, PERIOD_PS)
    return (lower + upper) / 2.0 / LSB_PS, (upper - lower) / PERIOD_PS


# The engine's table: F(k) = clamp((2 C_k + h_k + 2^(N - 12)) >> (N - 11), 1, 4095),
# or without the 2^(N - 12) of the rounding
def engine_table(counts, hits_log2, rounded):
    below = np.concatenate(([0], np.cumsum(counts)[:-1]))
    half = (1 << (hits_log2 - 12)) if rounded else 0
    return np.clip((2 * below + counts + half) >> (hits_log2 - 11), 1, 4095)


# Mean error of a calibrated hit at a uniform phase, in LSB (reported time
# minus true time, which is the age the table under-estimates)
def channel_bias(middle, share, table):
    return float(np.sum(share * (middle - table)))


def main():
    lines = load_bins(sys.argv[1] + "/bins.txt")
    shares = [code_shares(lines[channel]) for channel in (0, 1)]
    hits = 1 << HITS_LOG2

    for name, rounded in (("truncated", False), ("rounded", True)):
        half = 0.5 if rounded else 0.0
        exact = [channel_bias(m, s, np.clip(np.floor((2 * np.concatenate(([0.0], np.cumsum(s * hits)[:-1])) +
                                                       s * hits) / 2.0 ** (HITS_LOG2 - 11) + half), 1, 4095))
                 for m, s in shares]
        print(f"{name}, expected counts: bias {exact[0]:+.3f} and {exact[1]:+.3f} LSB, "
              f"difference {exact[1] - exact[0]:+.3f} LSB")

        rng = np.random.default_rng(1)
        biases = np.array([[channel_bias(m, s, engine_table(rng.multinomial(hits, s), HITS_LOG2, rounded))
                            for m, s in shares] for _ in range(SEEDS)])
        difference = biases[:, 1] - biases[:, 0]
        print(f"{name}, {SEEDS} tables of 2^{HITS_LOG2} codes a channel: bias {biases.mean():+.3f} LSB a channel "
              f"(spread {biases.std():.3f}), difference {difference.mean():+.3f} LSB, spread "
              f"{difference.std():.3f} LSB (T / sqrt(6 N) = {4096.0 / np.sqrt(6.0 * hits):.3f})")
        print(f"{name}, share of table pairs with a difference of at least {MEASURED_LSB} LSB: "
              f"{np.mean(np.abs(difference) >= MEASURED_LSB):.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
