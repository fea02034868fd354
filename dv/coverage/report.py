#!/usr/bin/env python3
"""Line, branch and cover-point report of the test runs' coverage data."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0

# Verilator names the arms of a decision in its line points; these count as branches too
ARM_COMMENTS = {"if", "elsif", "else", "case"}

PRAGMA_OFF = re.compile(r"(//|/\*)\s*verilator\s+coverage_off")
PRAGMA_ON = re.compile(r"(//|/\*)\s*verilator\s+coverage_on")
COMMENT = re.compile(r"//\s*(.*?)\s*$")
BIN_LINE = re.compile(r"^(\S+)\s+(\d+)$")


class Failures:
    def __init__(self):
        self.messages = []

    def add(self, message):
        self.messages.append(message)


def expand_list(path):
    """Source files of a file list, nested lists followed."""
    if not os.path.isfile(path):
        raise FileNotFoundError(path)
    files = []
    words = []
    with open(path, encoding="utf-8") as listing:
        for line in listing:
            words.extend(line.split("//", 1)[0].split("#", 1)[0].split())
    take_list = False
    for word in words:
        if take_list:
            files.extend(expand_list(word))
            take_list = False
        elif word in ("-f", "-F"):
            take_list = True
        elif not word.startswith(("-", "+")):
            files.append(os.path.normpath(word))
    return files


def read_units(path, design_files, failures):
    rules = []
    with open(path, encoding="utf-8") as table:
        for line in table:
            words = line.split("#", 1)[0].split()
            if words:
                rules.append((words[0], words[1:]))
    unit_of = {}
    for name in design_files:
        for unit, patterns in rules:
            if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
                unit_of[name] = unit
                break
        else:
            failures.add("%s: no unit in %s" % (name, path))
    order = [unit for unit, _ in rules]
    return unit_of, order


def parse_point(text):
    """Keys of one coverage point, from Verilator's SOH/STX encoding."""
    keys = {}
    for field in text.split("\x01"):
        if not field:
            continue
        key, _, value = field.partition("\x02")
        keys[key] = value
    return keys


def read_coverage(path, failures):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^C '(.*)' (\d+)$", line)
            if not match:
                failures.add("%s:%d: unparsed line" % (path, number))
                continue
            points.append((parse_point(match.group(1)), int(match.group(2))))
    return points


def line_numbers(keys):
    """Source lines that a point stands for: its S ranges, or its own line."""
    numbers = set()
    spans = keys.get("S", "")
    for part in spans.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        try:
            numbers.update(range(int(first), int(last or first) + 1))
        except ValueError:
            return None
    if not numbers and keys.get("l", "").isdigit():
        numbers.add(int(keys["l"]))
    return numbers


def find_exclusions(design_files, failures):
    """Every coverage_off pragma of the design with the reason beside it."""
    exclusions = []
    for name in design_files:
        with open(name, encoding="utf-8") as source:
            lines = source.read().splitlines()
        open_at = None
        for index, text in enumerate(lines):
            if PRAGMA_OFF.search(text):
                if open_at is not None:
                    failures.add("%s:%d: coverage_off inside an excluded region" % (name, index + 1))
                open_at = index
                reason = ""
                before = PRAGMA_OFF.split(text)[0]
                comment = COMMENT.search(before.replace("/*", "//"))
                if comment:
                    reason = comment.group(1)
                elif index > 0 and COMMENT.search(lines[index - 1]) and lines[index - 1].strip().startswith("//"):
                    reason = COMMENT.search(lines[index - 1]).group(1)
                if not reason or PRAGMA_ON.search(lines[index - 1] if index else ""):
                    failures.add("%s:%d: coverage_off without a reason on its line or the line before"
                                 % (name, index + 1))
                exclusions.append([name, index + 1, None, reason])
            elif PRAGMA_ON.search(text):
                if open_at is None:
                    failures.add("%s:%d: coverage_on without coverage_off" % (name, index + 1))
                else:
                    exclusions[-1][2] = index + 1
                    open_at = None
        if open_at is not None:
            failures.add("%s:%d: coverage_off not closed in the file" % (name, open_at + 1))
    return exclusions


def check_runs(build, tests, failures):
    """The coverage files of every test run, each newer than the test's binary."""
    files = []
    for test in tests:
        folder = os.path.join(build, test, "coverage")
        found = sorted(glob.glob(os.path.join(folder, "*.dat")))
        log = os.path.join(build, "logs", test + ".log")
        binary = os.path.join(build, test, "obj", "sim")
        if not os.path.isfile(log):
            failures.add("%s: no run log, run make test first" % test)
            continue
        if not found:
            failures.add("%s: no coverage data in %s, run make test first" % (test, folder))
            continue
        empty = [path for path in found if os.path.getsize(path) == 0]
        if empty:
            failures.add("%s: empty coverage file %s" % (test, empty[0]))
        if os.path.isfile(binary):
            stale = [path for path in found if os.path.getmtime(path) < os.path.getmtime(binary)]
            if stale:
                failures.add("%s: coverage file %s is older than the test's binary" % (test, stale[0]))
        else:
            failures.add("%s: no binary %s" % (test, binary))
        files.extend(found)
    return files


def merge(files, merged, annotate, failures):
    command = ["verilator_coverage", "--write", merged] + files
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0 or not os.path.isfile(merged) or os.path.getsize(merged) == 0:
        failures.add("verilator_coverage merge failed: %s" % (result.stderr.strip()[-400:] or "no output"))
        return False
    if annotate:
        result = subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged],
                                capture_output=True, text=True, check=False)
        if result.returncode != 0:
            failures.add("verilator_coverage annotate failed: %s" % result.stderr.strip()[-400:])
    return True


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_table(points, design_files, unit_of, failures):
    """Covered and total lines and branches by file."""
    design = set(design_files)
    lines = {name: {} for name in design_files}
    branches = {name: {} for name in design_files}
    for keys, count in points:
        name = os.path.normpath(keys.get("f", ""))
        kind = keys.get("t", "")
        if name not in design or kind not in ("line", "branch"):
            continue
        where = (keys.get("l"), keys.get("n"), keys.get("o"))
        if kind == "line":
            numbers = line_numbers(keys)
            if numbers is None:
                failures.add("%s:%s: unparsed line ranges %r" % (name, keys.get("l"), keys.get("S")))
                continue
            for number in numbers:
                lines[name][number] = lines[name].get(number, 0) + count
        if kind == "branch" or keys.get("o") in ARM_COMMENTS:
            branches[name][where] = branches[name].get(where, 0) + count
    files = {}
    for name in design_files:
        files[name] = (sum(1 for c in lines[name].values() if c), len(lines[name]),
                       sum(1 for c in branches[name].values() if c), len(branches[name]))
    units = {}
    for name, figures in files.items():
        unit = unit_of.get(name)
        if unit is None:
            continue
        total = units.setdefault(unit, [0, 0, 0, 0])
        for index in range(4):
            total[index] += figures[index]
    return files, units, lines, branches


def read_bins(path, failures):
    counts = {}
    if not os.path.isfile(path):
        failures.add("%s: missing" % path)
        return counts
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = BIN_LINE.match(text)
            if not match:
                failures.add("%s:%d: unparsed line %r" % (path, number, text))
                continue
            counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
    if not counts:
        failures.add("%s: no bins" % path)
    return counts


def read_named_list(path, failures, what):
    entries = {}
    if not os.path.isfile(path):
        failures.add("%s: missing" % path)
        return entries
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            name, _, rest = text.partition(" ")
            if name in entries:
                failures.add("%s:%d: %s %s listed twice" % (path, number, what, name))
            entries[name] = rest.strip()
    return entries


def cover_bins(points, build, cover_tests, failures):
    """Bins of the checkers' cover properties and of the testbench's counters."""
    checker = {}
    for keys, count in points:
        if keys.get("t") != "user":
            continue
        # a parameterized checker's page carries its parameters after a double underscore
        module = keys.get("page", "").partition("/")[2].split("__", 1)[0]
        name = "%s.%s" % (module, keys.get("o", ""))
        checker[name] = checker.get(name, 0) + count
    if not checker:
        failures.add("no cover property in the coverage data")
    testbench = {}
    for test in cover_tests:
        path = os.path.join(build, test, "cover_points.txt")
        binary = os.path.join(build, test, "obj", "sim")
        if os.path.isfile(path) and os.path.isfile(binary) and os.path.getmtime(path) < os.path.getmtime(binary):
            failures.add("%s is older than the test's binary" % path)
        for name, count in read_bins(path, failures).items():
            testbench[name] = testbench.get(name, 0) + count
    both = sorted(set(checker) & set(testbench))
    for name in both:
        failures.add("bin %s is defined by a checker and by the testbench" % name)
    return checker, testbench


def format_table(header, rows):
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    out = []
    for index, row in enumerate([header] + rows):
        cells = []
        for column, cell in enumerate(row):
            text = str(cell)
            cells.append(text.ljust(widths[column]) if column == 0 else text.rjust(widths[column]))
        out.append("  ".join(cells).rstrip())
        if index == 0:
            out.append("  ".join("-" * width for width in widths))
    return out


def issues_rows(path):
    """List-table rows of the known-issues document, one string each."""
    if not os.path.isfile(path):
        return []
    rows = []
    current = None
    with open(path, encoding="utf-8") as document:
        for line in document:
            if re.match(r"^\s*\* - ", line):
                if current is not None:
                    rows.append(current)
                current = line
            elif current is not None:
                if line.strip() and not line.startswith(" "):
                    rows.append(current)
                    current = None
                else:
                    current += line
    if current is not None:
        rows.append(current)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--tests", nargs="+", required=True, help="Verilator test targets whose runs are merged")
    parser.add_argument("--cover-tests", nargs="+", required=True, help="top-level targets with cover_points.txt")
    parser.add_argument("--design", required=True, help="file list of the shipped design")
    parser.add_argument("--units", required=True)
    parser.add_argument("--plan", required=True, help="bins the test plan requires")
    parser.add_argument("--gaps", required=True)
    parser.add_argument("--issues", required=True, help="known-issues document")
    parser.add_argument("--out", required=True)
    parser.add_argument("--annotate", action="store_true", help="also write annotated sources")
    args = parser.parse_args()

    failures = Failures()
    os.makedirs(args.out, exist_ok=True)
    report = []

    try:
        design_files = [name for name in expand_list(args.design) if name.endswith(".sv")]
    except FileNotFoundError as error:
        print("coverage: missing file list %s" % error)
        return 1
    unit_of, unit_order = read_units(args.units, design_files, failures)

    files = check_runs(args.build, args.tests, failures)
    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    points = []
    if files and merge(files, merged, os.path.join(args.out, "annotated") if args.annotate else None, failures):
        points = read_coverage(merged, failures)
    if not points:
        failures.add("no coverage points")

    # lines and branches
    per_file, per_unit, line_counts, branch_counts = code_table(points, design_files, unit_of, failures)
    exclusions = find_exclusions(design_files, failures)
    report.append("Line and branch coverage of the design, merged over %d runs of %d tests"
                  % (len(files), len(args.tests)))
    report.append("")
    rows = []
    totals = [0, 0, 0, 0]
    below = []
    for unit in unit_order:
        if unit not in per_unit:
            continue
        figures = per_unit[unit]
        if figures[1] == 0 and figures[3] == 0:
            rows.append([unit, "-", "-", "-", "-", "-", "-"])
            continue
        for index in range(4):
            totals[index] += figures[index]
        line_share = percent(figures[0], figures[1])
        branch_share = percent(figures[2], figures[3])
        if line_share < TARGET or branch_share < TARGET:
            below.append(unit)
        rows.append([unit, figures[0], figures[1], "%.1f" % line_share, figures[2], figures[3],
                     "%.1f" % branch_share])
    rows.append(["total", totals[0], totals[1], "%.1f" % percent(totals[0], totals[1]), totals[2], totals[3],
                 "%.1f" % percent(totals[2], totals[3])])
    report += format_table(["unit", "lines hit", "lines", "%", "branches hit", "branches", "%"], rows)
    report.append("")
    rows = []
    for name in design_files:
        figures = per_file[name]
        if figures[1] == 0 and figures[3] == 0:
            continue
        rows.append([name, figures[0], figures[1], "%.1f" % percent(figures[0], figures[1]), figures[2],
                     figures[3], "%.1f" % percent(figures[2], figures[3])])
    report += format_table(["file", "lines hit", "lines", "%", "branches hit", "branches", "%"], rows)
    report.append("")

    if totals[1] == 0 or totals[3] == 0:
        failures.add("no line or branch point of the design in the coverage data")
    if percent(totals[0], totals[1]) < TARGET:
        failures.add("design line coverage %.1f%% is below %.0f%%" % (percent(totals[0], totals[1]), TARGET))
    if percent(totals[2], totals[3]) < TARGET:
        failures.add("design branch coverage %.1f%% is below %.0f%%" % (percent(totals[2], totals[3]), TARGET))
    rows_of_issues = issues_rows(args.issues)
    for unit in below:
        named = any(("``%s``" % unit) in row and "coverage" in row.lower() for row in rows_of_issues)
        if named:
            report.append("unit %s is below %.0f%% and named in the known issues" % (unit, TARGET))
        else:
            failures.add("unit %s is below %.0f%% and not named in %s" % (unit, TARGET, args.issues))

    report.append("Excluded from coverage: %d regions" % len(exclusions))
    for name, first, last, reason in exclusions:
        report.append("  %s:%d-%s  %s" % (name, first, last if last else "?", reason))
    report.append("")

    # uncovered lines and branches, for the reader
    with open(os.path.join(args.out, "uncovered.txt"), "w", encoding="utf-8") as listing:
        for name in design_files:
            missed_lines = sorted(number for number, count in line_counts[name].items() if count == 0)
            missed_branches = sorted((int(l or 0), o) for (l, n, o), count in branch_counts[name].items()
                                     if count == 0)
            if missed_lines or missed_branches:
                listing.write("%s\n" % name)
                if missed_lines:
                    listing.write("  lines %s\n" % " ".join(str(number) for number in missed_lines))
                for number, comment in missed_branches:
                    listing.write("  branch %d %s\n" % (number, comment))

    # cover points
    checker, testbench = cover_bins(points, args.build, args.cover_tests, failures)
    plan = read_named_list(args.plan, failures, "bin")
    gaps = read_named_list(args.gaps, failures, "gap")
    defined = dict(checker)
    defined.update(testbench)
    for name, reason in gaps.items():
        if not reason:
            failures.add("gap %s has no reason" % name)
        if name not in defined:
            failures.add("gap %s: no checker or testbench defines this bin" % name)
    for name in plan:
        if name not in defined:
            failures.add("plan bin %s: no checker or testbench defines it" % name)
    unhit = sorted(name for name, count in defined.items() if count == 0 and name not in gaps)
    for name in unhit:
        failures.add("bin %s is not hit and not listed as a gap" % name)
    hit_gaps = sorted(name for name in gaps if defined.get(name, 0) > 0)

    hit = sum(1 for count in defined.values() if count)
    report.append("Cover points: %d bins defined (%d by checkers, %d by the testbench), %d hit, %d gaps listed"
                  % (len(defined), len(checker), len(testbench), hit, len(gaps)))
    report.append("")
    rows = []
    for name in sorted(defined):
        source = "checker" if name in checker else "testbench"
        state = "hit" if defined[name] else ("gap" if name in gaps else "NOT HIT")
        rows.append([name, source, "plan" if name in plan else "", defined[name], state])
    report += format_table(["bin", "source", "plan", "count", ""], rows)
    for name in hit_gaps:
        report.append("note: %s is listed as a gap but was hit" % name)
    report.append("")

    if failures.messages:
        report.append("FAILED")
        report += ["  " + message for message in failures.messages]
    else:
        report.append("PASSED")
    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as output:
        output.write(text)
    sys.stdout.write(text)
    return 1 if failures.messages else 0


if __name__ == "__main__":
    sys.exit(main())
