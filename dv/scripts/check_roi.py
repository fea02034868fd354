#!/usr/bin/env python3
"""Accuracy of ROI alignment against a double-precision model of rotated RoIAlign.

The compared value is the value of one bin and channel before requantization, the average of the
bin's s x s bilinear samples, as the interpolator hands it to the array. Samples follow the border
rule of the common frameworks: a sample more than one pixel outside the map on either axis is 0,
and one within a pixel of an edge is moved onto that edge. The target is checked at the positions
as the specification rounds them to 1/64 pixel. The figure at the exact positions is reported
beside it and is not held to the target.
"""

import argparse
import glob
import os
import re
import sys

import numpy as np

# at least this share within one LSB of the rounded ideal value, and none beyond two
SHARE_WITHIN_ONE = 0.99
LARGEST = 2

# a test whose pass means that it left an ROI layer for this check
DUMPING_PASS = re.compile(r"^PASS (roi_accuracy|perf_roi_align)\b")

# record columns of the model's dump
P0_X, P0_Y, U_X, U_Y, V_X, V_Y, WINDOW_X, WINDOW_Y, WIDTH_BINS, WINDOW_W, WINDOW_H = range(11)


def bilinear(level, x, y):
    """Values at real positions of a map held as (height, width, channels), with the border rule
    of RoIAlign."""
    height, width, channels = level.shape
    x = np.asarray(x, dtype=np.float64).ravel()
    y = np.asarray(y, dtype=np.float64).ravel()
    result = np.zeros((len(x), channels))
    keep = (y >= -1.0) & (y <= height) & (x >= -1.0) & (x <= width)
    x = np.maximum(x[keep], 0.0)
    y = np.maximum(y[keep], 0.0)
    x_low = np.floor(x).astype(np.int64)
    y_low = np.floor(y).astype(np.int64)
    x_edge = x_low >= width - 1
    y_edge = y_low >= height - 1
    x_low[x_edge] = width - 1
    y_low[y_edge] = height - 1
    x[x_edge] = x_low[x_edge]
    y[y_edge] = y_low[y_edge]
    x_high = np.where(x_edge, x_low, x_low + 1)
    y_high = np.where(y_edge, y_low, y_low + 1)
    fraction_x = (x - x_low)[:, None]
    fraction_y = (y - y_low)[:, None]
    values = level.astype(np.float64)
    result[keep] = ((1 - fraction_y) * (1 - fraction_x) * values[y_low, x_low] +
                    (1 - fraction_y) * fraction_x * values[y_low, x_high] +
                    fraction_y * (1 - fraction_x) * values[y_high, x_low] +
                    fraction_y * fraction_x * values[y_high, x_high])
    return result


def exact_positions(record, out_w, out_h, samples):
    """Sample positions of one ROI in Q16.16, shape (out_h, out_w, s, s), exact in 64 bits."""
    row, column, down, along = np.meshgrid(np.arange(out_h), np.arange(out_w), np.arange(samples),
                                           np.arange(samples), indexing="ij")
    step_along = (column * samples + along).astype(np.int64)
    step_down = (row * samples + down).astype(np.int64)
    x = np.int64(record[P0_X]) + step_along * np.int64(record[U_X]) + step_down * np.int64(record[V_X])
    y = np.int64(record[P0_Y]) + step_along * np.int64(record[U_Y]) + step_down * np.int64(record[V_Y])
    return x, y


def align_layer(shape, level, records, specified_positions=True):
    """Bin values (rois, out_h, out_w, channels) in double precision. With specified_positions each
    position is rounded to the nearest 1/64 pixel, ties upward, as the block forms it, otherwise it
    is taken exactly."""
    _, _, channels, out_w, out_h, samples = (int(value) for value in shape[:6])
    result = np.zeros((len(records), out_h, out_w, channels))
    for index, record in enumerate(records):
        x, y = exact_positions(record, out_w, out_h, samples)
        if specified_positions:
            x = ((x + 512) >> 10).astype(np.float64) / 64.0
            y = ((y + 512) >> 10).astype(np.float64) / 64.0
        else:
            x = x.astype(np.float64) / 65536.0
            y = y.astype(np.float64) / 65536.0
        values = bilinear(level, x, y).reshape(out_h, out_w, samples * samples, channels).mean(axis=2)
        values[:, int(record[WIDTH_BINS]):, :] = 0.0
        result[index] = values
    return result


def compare(name, exact, result, targeted=True):
    """Prints the accuracy line and returns whether the targets are met. A figure that the target
    does not cover is reported as a note and always returns True."""
    exact = exact.ravel()
    result = result.ravel().astype(np.float64)
    if len(exact) == 0:
        print("FAIL roi %s: holds no bins" % name)
        return False
    rounded = np.clip(np.floor(exact + 0.5), -128.0, 127.0)
    error = np.abs(result - rounded)
    within_one = float(np.mean(error <= 1))
    beyond_two = int(np.count_nonzero(error > LARGEST))
    largest = float(np.abs(result - np.clip(exact, -128.0, 127.0)).max())
    good = within_one >= SHARE_WITHIN_ONE and beyond_two == 0
    verdict = ("PASS" if good else "FAIL") if targeted else "NOTE"
    print("%s roi %s: %d bin values, %.4f%% within 1 LSB of the rounded ideal value, %d beyond 2 LSB, "
          "largest error %.3f LSB before rounding"
          % (verdict, name, len(exact), 100.0 * within_one, beyond_two, largest))
    return good or not targeted


def check_layer(prefix):
    """One ROI-alignment layer of the model's dump: the target at the specified positions, and the
    figure at the exact positions beside it."""
    shape = np.load(prefix + "shape.npy")
    level = np.load(prefix + "map.npy")
    records = np.load(prefix + "records.npy")
    reduced = np.load(prefix + "reduced.npy")
    name = os.path.basename(prefix.rstrip("_"))
    if len(records) == 0 or reduced.shape[0] != len(records):
        print("FAIL roi %s: %d records and %d ROIs of bins" % (name, len(records), reduced.shape[0]))
        return False
    good = compare(name + " at specified positions", align_layer(shape, level, records), reduced)
    compare(name + " at exact positions", align_layer(shape, level, records, specified_positions=False), reduced,
            targeted=False)
    return good


def dumping_tests(path):
    """Whether the log of a run shows a passed test that dumps ROI layers."""
    with open(path, errors="replace") as log:
        return any(DUMPING_PASS.match(line) for line in log)


def check_folder(folder, required=True):
    """Passed and failed counts over the ROI layers of a folder. A folder without ROI layers fails
    unless none is required, which is reported."""
    prefixes = sorted(glob.glob(os.path.join(folder, "roi*_shape.npy")))
    if not prefixes and not required:
        print("NOTE roi %s: no ROI-alignment layers, and no test of this run that dumps one passed" % folder)
        return 0, 0
    if not prefixes:
        print("FAIL roi %s: no ROI-alignment layers" % folder)
        return 0, 1
    passed = failed = 0
    for path in prefixes:
        try:
            good = check_layer(path[:-len("shape.npy")])
        except (OSError, ValueError, IndexError) as error:
            print("FAIL roi %s: %s" % (os.path.basename(path), error))
            good = False
        passed += int(good)
        failed += int(not good)
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", help="folders of ROI layers dumped by the model or a test")
    parser.add_argument("--tests", help="log of the run that wrote the folders; layers are then required only "
                        "when a test that dumps them passed")
    arguments = parser.parse_args()
    required = True
    if arguments.tests:
        try:
            required = dumping_tests(arguments.tests)
        except OSError as error:
            print("FAIL roi %s: %s" % (arguments.tests, error))
            return 1
    passed = failed = 0
    for folder in arguments.folders:
        folder_passed, folder_failed = check_folder(folder, required)
        passed += folder_passed
        failed += folder_failed
    print("roi: %d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
