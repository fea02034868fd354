#!/usr/bin/env python3
"""Accuracy of attention sampling against a double-precision model.

The compared value is the reduced value of one query and channel, the sum over every point of
the query's head before requantization, as the interpolator hands it to the array. The accuracy
target applies to the layers that it names (the encoder layer and the same layer with misses).
Every layer is also compared with the double-precision model at the positions that the
specification forms, which checks the integer model's corner weights and its single rounding.
"""

import argparse
import glob
import os
import sys

import numpy as np

# at least this share within one LSB of the rounded ideal value, and none beyond two
SHARE_WITHIN_ONE = 0.99
LARGEST = 2

# monitor tables: point count, then per point fy, fx, a, four corner values and four inside
# flags, then the reduced value
MAX_POINTS = 16
POINT_COLUMNS = 11
TABLE_COLUMNS = 1 + MAX_POINTS * POINT_COLUMNS + 1


def bilinear(level, x, y):
    """Values at real positions of a level held as (height, width, channels), zero outside."""
    height, width, _ = level.shape
    x0 = np.floor(x)
    y0 = np.floor(y)
    fraction_x = (x - x0)[:, None]
    fraction_y = (y - y0)[:, None]
    result = np.zeros((len(x), level.shape[2]))
    for dy, dx, weight in ((0, 0, (1 - fraction_x) * (1 - fraction_y)), (0, 1, fraction_x * (1 - fraction_y)),
                           (1, 0, (1 - fraction_x) * fraction_y), (1, 1, fraction_x * fraction_y)):
        corner_x = x0.astype(np.int64) + dx
        corner_y = y0.astype(np.int64) + dy
        inside = (corner_x >= 0) & (corner_x < width) & (corner_y >= 0) & (corner_y < height)
        values = np.zeros((len(x), level.shape[2]))
        values[inside] = level[corner_y[inside], corner_x[inside]].astype(np.float64)
        result += values * weight
    return result


def sample_layer(shape, levels, references, points, specified_positions=False):
    """Grid sampling with zero padding and pixel centres at integer positions (align_corners
    false), each point weighted by a / 256 and the points of a head summed. With
    specified_positions the reference point is taken in 1/64 pixel as the block forms it."""
    level_count, point_count, head_size, heads = (int(value) for value in shape[:4])
    queries = references.shape[0]
    reference_x = references[:, 0].astype(np.float64) / 65536.0
    reference_y = references[:, 1].astype(np.float64) / 65536.0
    result = np.zeros((queries, heads * head_size))
    for head in range(heads):
        channels = slice(head * head_size, (head + 1) * head_size)
        for level_index in range(level_count):
            level = levels[level_index][:, :, channels]
            height, width = level.shape[:2]
            for point in range(point_count):
                record = points[head, :, level_index * point_count + point].astype(np.float64)
                if specified_positions:
                    base_x = np.floor((references[:, 0].astype(np.float64) * width + 512) / 1024.0) / 64.0 - 0.5
                    base_y = np.floor((references[:, 1].astype(np.float64) * height + 512) / 1024.0) / 64.0 - 0.5
                else:
                    base_x = reference_x * width - 0.5
                    base_y = reference_y * height - 0.5
                x = base_x + record[:, 1] / 64.0
                y = base_y + record[:, 0] / 64.0
                result[:, channels] += bilinear(level, x, y) * (record[:, 2] / 256.0)[:, None]
    return result


def table_ideal(table):
    """Ideal reduced values of monitor rows, from the fractions, weights and corners it saw."""
    result = np.zeros(len(table))
    for point in range(MAX_POINTS):
        columns = table[:, 1 + POINT_COLUMNS * point:1 + POINT_COLUMNS * (point + 1)].astype(np.float64)
        fraction_y = columns[:, 0] / 64.0
        fraction_x = columns[:, 1] / 64.0
        weights = np.stack([(1 - fraction_x) * (1 - fraction_y), fraction_x * (1 - fraction_y),
                            (1 - fraction_x) * fraction_y, fraction_x * fraction_y], axis=1)
        used = (table[:, 0] > point).astype(np.float64)
        result += (columns[:, 3:7] * columns[:, 7:11] * weights).sum(axis=1) * columns[:, 2] / 256.0 * used
    return result


def compare(name, exact, result, targeted=True):
    """Prints the accuracy line and returns whether the targets are met. A layer that the target
    does not name is reported with its figures and always returns True."""
    exact = exact.ravel()
    result = result.ravel().astype(np.float64)
    if len(exact) == 0:
        print("FAIL attention %s: holds no reduced values" % name)
        return False
    rounded = np.clip(np.floor(exact + 0.5), -128.0, 127.0)
    error = np.abs(result - rounded)
    within_one = float(np.mean(error <= 1))
    beyond_two = int(np.count_nonzero(error > LARGEST))
    largest = float(np.abs(result - np.clip(exact, -128.0, 127.0)).max())
    good = within_one >= SHARE_WITHIN_ONE and beyond_two == 0
    verdict = ("PASS" if good else "FAIL") if targeted else "NOTE"
    print("%s attention %s: %d reduced values, %.4f%% within 1 LSB of the rounded ideal value, "
          "%d beyond 2 LSB, largest error %.3f LSB before rounding"
          % (verdict, name, len(exact), 100.0 * within_one, beyond_two, largest))
    return good or not targeted


def check_layer(prefix):
    """One attention layer of the reference model's vectors; the target layers are named
    attention_target_NAME_."""
    shape = np.load(prefix + "shape.npy")
    levels = [np.load("%slevel%d.npy" % (prefix, index)) for index in range(int(shape[0]))]
    references = np.load(prefix + "references.npy")
    points = np.load(prefix + "points.npy")
    reduced = np.load(prefix + "reduced.npy")
    name = os.path.basename(prefix.rstrip("_"))
    good = compare(name + " at specified positions",
                   sample_layer(shape, levels, references, points, specified_positions=True), reduced)
    good &= compare(name, sample_layer(shape, levels, references, points), reduced,
                    targeted=name.startswith("attention_target"))
    return good


def check_folder(folder):
    """Passed and failed counts over the attention layers of a vectors folder."""
    prefixes = sorted(glob.glob(os.path.join(folder, "attention*_shape.npy")))
    if not prefixes:
        print("FAIL attention %s: no attention layers" % folder)
        return 0, 1
    passed = failed = 0
    for path in prefixes:
        try:
            good = check_layer(path[:-len("shape.npy")])
        except (OSError, ValueError, IndexError) as error:
            print("FAIL attention %s: %s" % (os.path.basename(path), error))
            good = False
        passed += int(good)
        failed += int(not good)
    return passed, failed


def check_table(path):
    """Reduced values that the sampler monitor kept from a simulation."""
    table = np.load(path)
    if table.ndim != 2 or table.shape[1] != TABLE_COLUMNS or len(table) == 0:
        print("FAIL attention %s: holds no reduced values of %d columns" % (os.path.basename(path), TABLE_COLUMNS))
        return False
    return compare(os.path.basename(path), table_ideal(table), table[:, -1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("inputs", nargs="+", help="vectors folders or monitor tables (.npy)")
    arguments = parser.parse_args()
    passed = failed = 0
    for path in arguments.inputs:
        if os.path.isdir(path):
            folder_passed, folder_failed = check_folder(path)
        else:
            try:
                good = check_table(path)
            except (OSError, ValueError) as error:
                print("FAIL attention %s: %s" % (os.path.basename(path), error))
                good = False
            folder_passed, folder_failed = int(good), int(not good)
        passed += folder_passed
        failed += folder_failed
    print("attention: %d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
