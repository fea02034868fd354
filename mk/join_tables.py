#!/usr/bin/env python3
"""Joins the .npy tables that the shards of one run wrote into one table, rows in shard order."""

import argparse
import sys

import numpy as np


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", help="joined table")
    parser.add_argument("tables", nargs="+", help="tables of the shards, all with the same columns")
    args = parser.parse_args()
    parts = []
    for path in args.tables:
        try:
            table = np.load(path)
        except (OSError, ValueError) as error:
            print("FAIL join %s: %s" % (path, error))
            return 1
        if table.ndim != 2 or (parts and table.shape[1] != parts[0].shape[1]):
            print("FAIL join %s: shape %s does not match the other tables" % (path, table.shape))
            return 1
        parts.append(table)
    np.save(args.output, np.concatenate(parts, axis=0))
    return 0


if __name__ == "__main__":
    sys.exit(main())
