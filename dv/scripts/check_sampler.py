#!/usr/bin/env python3
"""Accuracy of the integer bilinear sampler against double-precision sampling."""

import argparse
import os
import re
import sys

import numpy as np

# the attention check is imported from beside this file, and no bytecode is left in the source tree
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import check_attention  # noqa: E402

# at least this share within one LSB of the rounded ideal value, and none beyond two
SHARE_WITHIN_ONE = 0.99
LARGEST = 2

CLOSING = re.compile(r"^(?:[\w.-]+: )?(\d+) passed, (\d+) failed")
# an attention test that passed on the RTL must have left reduced values with the monitor
ATTENTION_PASS = re.compile(r"^PASS attn_(?!monitor_self|model_rules)")


def ideal(samples):
    """Bilinear value with real-valued fractions and mask, before rounding."""
    position_y = samples[:, 0].astype(np.float64) / 64.0
    position_x = samples[:, 1].astype(np.float64) / 64.0
    scale = samples[:, 2].astype(np.float64) / 256.0
    values = samples[:, 3:7].astype(np.float64)
    inside = samples[:, 7:11].astype(np.float64)
    fraction_y = position_y - np.floor(position_y)
    fraction_x = position_x - np.floor(position_x)
    weights = np.stack([(1 - fraction_x) * (1 - fraction_y), fraction_x * (1 - fraction_y),
                        (1 - fraction_x) * fraction_y, fraction_x * fraction_y], axis=1)
    return (values * weights * inside).sum(axis=1) * scale


def check_table(path):
    """Prints the accuracy line and returns whether the targets are met."""
    samples = np.load(path)
    if samples.ndim != 2 or len(samples) == 0:
        print("FAIL sampler %s: holds no samples" % os.path.basename(path))
        return False
    exact = ideal(samples)
    rounded = np.clip(np.floor(exact + 0.5), -128.0, 127.0)
    result = samples[:, 11].astype(np.float64)
    error = np.abs(result - rounded)
    within_one = float(np.mean(error <= 1))
    beyond_two = int(np.count_nonzero(error > LARGEST))
    largest = float(np.abs(result - np.clip(exact, -128.0, 127.0)).max())
    outside_nonzero = int(np.count_nonzero((samples[:, 7:11] == 0) & (samples[:, 3:7] != 0)))
    good = within_one >= SHARE_WITHIN_ONE and beyond_two == 0 and outside_nonzero == 0
    print("%s sampler %s: %d channel samples, %.4f%% within 1 LSB of the rounded ideal value, "
          "%d beyond 2 LSB (%.4f%%), largest error %.3f LSB before rounding"
          % ("PASS" if good else "FAIL", os.path.basename(path), len(samples), 100.0 * within_one,
             beyond_two, 100.0 * beyond_two / len(samples), largest))
    return good


def test_counts(path):
    """Passed and failed counts of the last closing line of a test log, and whether an attention
    test passed on the RTL."""
    counts = (0, 1)
    attention = False
    with open(path, errors="replace") as log:
        for line in log:
            attention |= bool(ATTENTION_PASS.match(line))
            match = CLOSING.match(line)
            if match:
                counts = (int(match.group(1)), int(match.group(2)))
    return counts, attention


def attention_path(path):
    """The monitor writes the reduced attention values beside each table."""
    folder, name = os.path.split(path)
    return os.path.join(folder, "attention_" + name)


def check_attention_table(path, required):
    """The reduced values beside a table, which must hold some when an attention test passed; None
    when none is required and none was kept."""
    companion = attention_path(path)
    try:
        rows = np.load(companion)
    except (OSError, ValueError) as error:
        print("FAIL attention %s: %s" % (os.path.basename(companion), error))
        return False
    if len(rows) == 0:
        if not required:
            return None
        print("FAIL attention %s: attention tests passed and no reduced value was kept" % os.path.basename(companion))
        return False
    return check_attention.check_table(companion)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("samples", nargs="+", help=".npy tables of samples, each checked on its own")
    parser.add_argument("--tests", help="log of the run that wrote the table, whose counts are added")
    parser.add_argument("--status", type=int, default=0, help="exit status of that run")
    arguments = parser.parse_args()
    (passed, failed), attention = test_counts(arguments.tests) if arguments.tests else ((0, 0), False)
    if arguments.status != 0 and failed == 0:
        print("FAIL sampler run: exit status %d" % arguments.status)
        failed += 1
    for path in arguments.samples:
        try:
            good = check_table(path)
        except (OSError, ValueError) as error:
            print("FAIL sampler %s: %s" % (os.path.basename(path), error))
            good = False
        passed += int(good)
        failed += int(not good)
        good = check_attention_table(path, attention)
        if good is not None:
            passed += int(good)
            failed += int(not good)
    print("sampler: %d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
