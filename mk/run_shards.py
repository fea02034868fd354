#!/usr/bin/env python3
"""Runs one test binary as several shards in parallel and joins their logs and cover points."""

import argparse
import os
import re
import subprocess
import sys

CLOSING = re.compile(r"^(\w+): (\d+) passed, (\d+) failed\s*$")


def read_points(path):
    """Bin counts of one cover-point file, in file order."""
    points = []
    with open(path) as listing:
        for line in listing:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if len(fields) != 2 or not fields[1].isdigit():
                raise ValueError("%s: cannot parse %r" % (path, line.rstrip()))
            points.append((fields[0], int(fields[1])))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--shards", type=int, required=True)
    parser.add_argument("--logs", required=True, help="folder for the shard logs")
    parser.add_argument("--cover", help="cover-point file that sums the shards' files")
    parser.add_argument("command", nargs=argparse.REMAINDER,
                        help="-- then the binary and its arguments; {shard} stands for the index")
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if args.shards < 1 or not command:
        parser.error("needs --shards of 1 or more and a command")

    # every shard runs every n-th test of the selection
    os.makedirs(args.logs, exist_ok=True)
    processes = []
    for shard in range(args.shards):
        log_path = os.path.join(args.logs, "shard%d.log" % shard)
        arguments = [word.replace("{shard}", str(shard)) for word in command]
        arguments.append("+shard=%d/%d" % (shard, args.shards))
        log = open(log_path, "w")
        processes.append((shard, log_path, log, subprocess.Popen(arguments, stdout=log,
                                                                 stderr=subprocess.STDOUT)))

    passed = failed = 0
    prefix = "top"
    for shard, log_path, log, process in processes:
        status = process.wait()
        log.close()
        counts = None
        with open(log_path, errors="replace") as text:
            for line in text:
                match = CLOSING.match(line)
                if match:
                    prefix, counts = match.group(1), (int(match.group(2)), int(match.group(3)))
                    continue
                sys.stdout.write(line)
        if counts is None:
            print("FAIL shard %d: ended with status %d and no closing line" % (shard, status))
            failed += 1
        else:
            passed += counts[0]
            failed += counts[1]
            if status != 0 and counts[1] == 0:
                print("FAIL shard %d: ended with status %d" % (shard, status))
                failed += 1

    # cover points summed over the shards, in the first shard's order
    if args.cover:
        totals = {}
        order = []
        try:
            for shard in range(args.shards):
                stem, extension = os.path.splitext(args.cover)
                for name, count in read_points("%s.%d%s" % (stem, shard, extension)):
                    if name not in totals:
                        order.append(name)
                        totals[name] = 0
                    totals[name] += count
        except (OSError, ValueError) as error:
            print("FAIL cover points: %s" % error)
            failed += 1
        else:
            with open(args.cover, "w") as output:
                for name in order:
                    output.write("%s %d\n" % (name, totals[name]))

    print("%s: %d passed, %d failed" % (prefix, passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
