#!/usr/bin/env python3
"""Fails a synthesis run whose timing report is incomplete or whose worst setup slack is negative."""

import re
import sys

WORST_ENDPOINTS = 20
LAYOUT_CELL_LIMIT = 40000


def fail(message):
    print("timing_check: %s" % message)
    sys.exit(1)


def figure(text, name, pattern):
    match = re.search(r"^%s (%s)$" % (name, pattern), text, re.M)
    if not match:
        fail("the timing report has no %s line" % name)
    return match.group(1)


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: timing_check.py TIMING_REPORT")
    try:
        text = open(sys.argv[1]).read()
    except OSError as error:
        fail("cannot read the timing report: %s" % error)

    number = r"-?\d+(?:\.\d+)?(?:e[+-]?\d+)?"
    slack = float(figure(text, "worst_setup_slack_ps", number))
    standard_cells = int(figure(text, "standard_cells", r"\d+"))

    table = re.search(r"^worst endpoints\n[^\n]*\n((?:[^\n]+\n)+)", text, re.M)
    if not table:
        fail("the timing report has no worst endpoints")
    rows = []
    for line in table.group(1).splitlines():
        fields = line.split()
        if len(fields) != 4 or not re.fullmatch(r"\d+", fields[0]) \
                or not re.fullmatch(number, fields[1]):
            fail("unparsed worst endpoint line: %s" % line)
        rows.append((float(fields[1]), fields[2], fields[3]))
    if len(rows) != WORST_ENDPOINTS:
        fail("%d worst endpoints in the report, %d expected" % (len(rows), WORST_ENDPOINTS))

    print("worst %d endpoints:" % WORST_ENDPOINTS)
    for path_slack, endpoint, startpoint in rows:
        print("  %9.1f ps  %s  from %s" % (path_slack, endpoint, startpoint))
    if standard_cells > LAYOUT_CELL_LIMIT:
        layout = "above %d, so the layout takes reduced sizes or single units" % LAYOUT_CELL_LIMIT
    else:
        layout = "at most %d, so the layout can take the whole block" % LAYOUT_CELL_LIMIT
    print("standard cells: %d, %s" % (standard_cells, layout))

    if slack < 0:
        fail("worst setup slack %.1f ps is negative" % slack)
    print("worst setup slack %.1f ps" % slack)


if __name__ == "__main__":
    main()
