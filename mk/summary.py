#!/usr/bin/env python3
"""Sums the closing lines of test logs into one line, and checks single logs."""

import argparse
import os
import re
import sys

CLOSING = re.compile(r"^(?:[\w.-]+: )?(\d+) passed, (\d+) failed(?:, \d+ skipped)?\s*$")
FAILED_TEST = re.compile(r"^FAIL (\S+)")


def closing_line(path):
    """Counts of the last closing line, or None."""
    counts = None
    failed_names = []
    with open(path, errors="replace") as log:
        for line in log:
            match = CLOSING.match(line)
            if match:
                counts = (int(match.group(1)), int(match.group(2)))
            failed = FAILED_TEST.match(line)
            if failed:
                failed_names.append(failed.group(1))
    return counts, failed_names


def read_known(path, issues_path):
    """Known failures that the known-issues document also lists."""
    known = {}
    if not os.path.exists(path):
        return known
    issues = open(issues_path).read() if os.path.exists(issues_path) else ""
    with open(path) as listing:
        for line in listing:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            name, _, reason = line.partition(" ")
            if name in issues:
                known[name] = reason.strip()
            else:
                print("%s is listed as a known failure but not in %s" % (name, issues_path))
    return known


def check(path):
    if not os.path.exists(path):
        print("%s: no log" % path)
        return 1
    counts, _ = closing_line(path)
    if counts is None:
        print("%s: no closing line" % path)
        return 1
    return 0 if counts[1] == 0 and counts[0] > 0 else 1


def summarize(args):
    known = read_known(args.known, args.issues)
    passed = failed = unexpected = 0
    lines = []
    for target in args.targets:
        path = os.path.join(args.logs, target + ".log")
        counts, failed_names = (None, [])
        if os.path.exists(path):
            counts, failed_names = closing_line(path)
        if counts is None:
            target_passed, target_failed = 0, 1
            failed_names = [target]
            note = "no log" if not os.path.exists(path) else "no closing line"
        else:
            target_passed, target_failed = counts
            note = ""
        excused = target_failed if target in known else \
            min(target_failed, sum(1 for name in failed_names if name in known))
        passed += target_passed
        failed += target_failed
        unexpected += target_failed - excused
        if excused:
            note = (note + ", " if note else "") + "%d known" % excused
        lines.append("%-32s %6d passed %6d failed  %s" % (target, target_passed, target_failed, note))

    summary = "\n".join(lines)
    if not args.targets:
        summary += "no test targets are declared"
        unexpected += 1
    if failed - unexpected > 0:
        summary += "\n%d failures are listed as known" % (failed - unexpected)
    summary += "\n%d passed, %d failed\n" % (passed, failed)
    print(summary, end="")
    if args.out:
        with open(args.out, "w") as out:
            out.write(summary)
    return 1 if unexpected or passed == 0 else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", metavar="LOG")
    parser.add_argument("--logs", default="build/logs")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--issues", default="doc/known_issues.rst")
    parser.add_argument("--out")
    parser.add_argument("targets", nargs="*")
    args = parser.parse_args()
    if args.check:
        sys.exit(check(args.check))
    sys.exit(summarize(args))


if __name__ == "__main__":
    main()
