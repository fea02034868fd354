#!/usr/bin/env python3
"""Accuracy of the integer bilinear sampler against double-precision sampling."""

import argparse
import sys

import numpy as np

# at least this share within one LSB, and nothing beyond two
SHARE_WITHIN_ONE = 0.99
LARGEST = 2.0


def ideal(samples):
    position_y = samples[:, 0].astype(np.float64) / 64.0
    position_x = samples[:, 1].astype(np.float64) / 64.0
    scale = samples[:, 2].astype(np.float64) / 256.0
    values = samples[:, 3:7].astype(np.float64)
    inside = samples[:, 7:11].astype(np.float64)
    fraction_y = position_y - np.floor(position_y)
    fraction_x = position_x - np.floor(position_x)
    weights = np.stack([(1 - fraction_x) * (1 - fraction_y), fraction_x * (1 - fraction_y),
                        (1 - fraction_x) * fraction_y, fraction_x * fraction_y], axis=1)
    blended = (values * weights * inside).sum(axis=1) * scale
    return np.clip(blended, -128.0, 127.0)


def check_table(path):
    """Prints the accuracy line and returns whether the targets are met."""
    samples = np.load(path)
    error = np.abs(samples[:, 11].astype(np.float64) - ideal(samples))
    within_one = float(np.mean(error <= 1.0))
    largest = float(error.max())
    outside_nonzero = int(np.count_nonzero((samples[:, 7:11] == 0) & (samples[:, 3:7] != 0)))
    good = within_one >= SHARE_WITHIN_ONE and largest <= LARGEST and outside_nonzero == 0
    print("%s sampler: %d samples, %.4f%% within 1 LSB, largest error %.3f LSB, mean %.3f LSB"
          % ("PASS" if good else "FAIL", len(samples), 100.0 * within_one, largest, error.mean()))
    return good


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("samples", help=".npy table written by the vector generator")
    arguments = parser.parse_args()
    good = check_table(arguments.samples)
    print("sampler: %d passed, %d failed" % (int(good), int(not good)))
    return 0 if good else 1


if __name__ == "__main__":
    sys.exit(main())
