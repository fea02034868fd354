#!/usr/bin/env python3
"""Runs one test binary as several shards, a few at a time, and joins their logs and cover points."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

CLOSING = re.compile(r"^(\w+): (\d+) passed, (\d+) failed\s*$")
SHARD = re.compile(r"^shard \d+ of \d+: (\d+) of (\d+) tests\s*$")
TEST = re.compile(r"^test (\S+) seed")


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


def argument(command, name, fallback):
    prefix = "+%s=" % name
    values = [word[len(prefix):] for word in command if word.startswith(prefix)]
    return values[-1] if values else fallback


def selected(test, items):
    name, groups = test
    return any(item == "all" or item == name or (item.startswith("@") and item[1:] in groups)
               for item in items)


def selected_tests(command):
    """Number of tests that the binary's +test= and +skip= select, from its --list output. A count
    that is off only leaves shards empty or gives one shard two tests, and the run still checks
    that each test of the selection ran once."""
    result = subprocess.run([command[0], "--list"], capture_output=True, text=True, check=False)
    tests = [(line.split()[0], line.split()[1:]) for line in result.stdout.splitlines() if line.strip()]
    if result.returncode != 0 or not tests:
        raise RuntimeError("%s --list ended with status %d and %d tests"
                           % (command[0], result.returncode, len(tests)))
    chosen = [item for item in argument(command, "test", "@ci").split(",") if item]
    skipped = [item for item in argument(command, "skip", "").split(",") if item]
    return max(1, sum(1 for test in tests if selected(test, chosen) and not selected(test, skipped)))


def run_shard(command, shard, shards, log_path):
    """Exit status, wall seconds and CPU seconds (user and system) of one shard."""
    arguments = [word.replace("{shard}", str(shard)) for word in command]
    arguments.append("+shard=%d/%d" % (shard, shards))
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(arguments, stdout=log, stderr=subprocess.STDOUT)
        _, wait_status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(wait_status)
    return process.returncode, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--shards", required=True,
                        help="number of shards, or 'each' for one shard per selected test")
    parser.add_argument("--jobs", type=int, help="shards that run at once, by default all")
    parser.add_argument("--logs", required=True, help="folder for the shard logs")
    parser.add_argument("--cover", help="cover-point file that sums the shards' files")
    parser.add_argument("--times", help="file for the wall and CPU time of each shard, longest first")
    parser.add_argument("command", nargs=argparse.REMAINDER,
                        help="-- then the binary and its arguments; {shard} stands for the index")
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("needs a command")
    if args.shards == "each":
        try:
            shards = selected_tests(command)
        except (OSError, RuntimeError) as error:
            print("FAIL shards: %s" % error)
            print("top: 0 passed, 1 failed")
            return 1
    elif args.shards.isdigit() and int(args.shards) > 0:
        shards = int(args.shards)
    else:
        parser.error("--shards takes a count of 1 or more, or 'each'")
    jobs = min(args.jobs or shards, shards)

    # every shard runs every n-th test of the selection, and the pool starts them in order
    os.makedirs(args.logs, exist_ok=True)
    log_paths = [os.path.join(args.logs, "shard%d.log" % shard) for shard in range(shards)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(jobs, 1)) as pool:
        results = list(pool.map(lambda shard: run_shard(command, shard, shards, log_paths[shard]),
                                range(shards)))

    passed = failed = 0
    prefix = "top"
    ran = 0
    selections = set()
    times = []
    for shard, (log_path, (status, wall, cpu)) in enumerate(zip(log_paths, results)):
        counts = None
        empty = False
        lines = []
        names = []
        with open(log_path, errors="replace") as text:
            for line in text:
                match = CLOSING.match(line)
                if match:
                    prefix, counts = match.group(1), (int(match.group(2)), int(match.group(3)))
                    continue
                match = SHARD.match(line)
                if match:
                    ran += int(match.group(1))
                    selections.add(int(match.group(2)))
                    empty = match.group(1) == "0"
                match = TEST.match(line)
                if match:
                    names.append(match.group(1))
                lines.append(line)

        # a shard left without a test of the selection stays out of the log
        if not (empty and counts == (0, 0) and status == 0):
            sys.stdout.write("".join(lines))
            print("time of shard %d: %.1f s wall, %.1f s cpu (%s)" % (shard, wall, cpu, " ".join(names)))
            times.append((" ".join(names) or "shard%d" % shard, wall, cpu))
        if counts is None:
            print("FAIL shard %d: ended with status %d and no closing line" % (shard, status))
            failed += 1
        else:
            passed += counts[0]
            failed += counts[1]
            if status != 0 and counts[1] == 0:
                print("FAIL shard %d: ended with status %d" % (shard, status))
                failed += 1

    # the shards together ran each test of the selection once
    if len(selections) != 1 or ran != min(selections):
        print("FAIL shards: %d tests ran, the selection holds %s" % (
            ran, " or ".join(str(size) for size in sorted(selections)) or "none"))
        failed += 1

    # cover points summed over the shards, in the first shard's order
    if args.cover:
        totals = {}
        order = []
        try:
            for shard in range(shards):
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

    if args.times:
        with open(args.times, "w") as output:
            output.write("# tests, wall seconds, cpu seconds (user and system)\n")
            for names, wall, cpu in sorted(times, key=lambda item: -item[2]):
                output.write("%s,%.1f,%.1f\n" % (names, wall, cpu))

    print("%s: %d passed, %d failed" % (prefix, passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
