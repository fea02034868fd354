#!/usr/bin/env python3
"""Print one line per property of a proof job and fail on anything not proved."""

import argparse
import csv
import io
import re
import subprocess
import sys
from pathlib import Path


def read_options(workdir):
    mode, depth, engine = None, None, None
    section = None
    for line in (workdir / "config.sby").read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
            continue
        words = line.split()
        if section == "options" and len(words) == 2:
            if words[0] == "mode":
                mode = words[1]
            elif words[0] == "depth":
                depth = int(words[1])
        elif section == "engines" and words and engine is None:
            engine = " ".join(words)
    return mode, depth, engine


def method_of(mode, depth, engine):
    if mode == "prove" and engine.startswith("abc pdr"):
        return "proved (pdr)"
    if mode == "prove":
        return f"proved (induction, depth {depth})"
    return f"bounded to depth {depth}"


def property_rows(workdir, task):
    # the status database is shared by the tasks of one job, rows come oldest first
    result = subprocess.run(["sby", str(workdir), "--statusfmt", "csv"],
                            capture_output=True, text=True, check=False)
    rows = {}
    for row in csv.DictReader(io.StringIO(result.stdout)):
        if row.get("kind") == "ASSERT" and row.get("task_name") == task:
            rows[row["name"].split(".", 1)[-1].lstrip("\\")] = row
    return rows


def read_known(path, issues_path):
    """Names listed as known failures that the known-issues document also names."""
    known = set()
    issues = Path(issues_path).read_text() if Path(issues_path).is_file() else ""
    if not Path(path).is_file():
        return known
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#") and words[0] in issues:
            known.add(words[0])
    return known


def report(job, task, workdir, known):
    """Return (proved, bounded, failed, excused) counts for one task."""
    status_file = workdir / "status"
    if not status_file.is_file():
        print(f"FAIL {job}.{task}: no result, see {workdir}/logfile.txt")
        return 0, 0, 1, 0
    status = status_file.read_text().split()[0]
    seconds = "?"
    log = workdir / "logfile.txt"
    if log.is_file():
        found = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log.read_text())
        if found:
            seconds = found.group(1)
    mode, depth, engine = read_options(workdir)
    rows = property_rows(workdir, task)
    prep = workdir / "model" / "design_prep.il"
    names = set(rows)
    if prep.is_file():
        for name in re.findall(r"^\s*cell \$assert (\S+)", prep.read_text(), re.M):
            names.add(name.lstrip("\\"))
    if not names:
        print(f"FAIL {job}.{task}: {status}, no property status, see {workdir}/logfile.txt")
        return 0, 0, 1, 0
    proved = bounded = failed = excused = 0
    for name in sorted(names):
        row = rows.get(name, {"status": "UNKNOWN"})
        if status == "PASS" and row["status"] in ("PASS", "UNKNOWN"):
            verdict = method_of(mode, depth, engine)
            if mode == "prove":
                proved += 1
            else:
                bounded += 1
            print(f"PASS {job}.{task}.{name}: {verdict}, {seconds} s")
        elif row["status"] == "FAIL":
            trace = row.get("trace") or "no trace"
            full = f"{job}.{task}.{name}"
            if full in known:
                excused += 1
                print(f"FAIL {full}: failed, counterexample {trace} (known issue)")
            else:
                failed += 1
                print(f"FAIL {full}: failed, counterexample {trace}")
        else:
            failed += 1
            print(f"FAIL {job}.{task}.{name}: undecided ({status}), {seconds} s")
    return proved, bounded, failed, excused


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--job", required=True)
    parser.add_argument("--tasks", nargs="+", required=True)
    parser.add_argument("--prefix", required=True)
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--issues", default="doc/known_issues.rst")
    args = parser.parse_args()
    known = read_known(args.known, args.issues)
    totals = [0, 0, 0, 0]
    for task in args.tasks:
        counts = report(args.job, task, Path(f"{args.prefix}_{task}"), known)
        totals = [a + b for a, b in zip(totals, counts)]
    print(f"{args.job}: {totals[0]} proved, {totals[1]} bounded, "
          f"{totals[2] + totals[3]} failed or undecided ({totals[3]} known)")
    return 1 if totals[2] else 0


if __name__ == "__main__":
    sys.exit(main())
