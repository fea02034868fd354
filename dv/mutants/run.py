#!/usr/bin/env python3
"""Apply every row of the mutant table to its own copy of the tree and run the row's test."""

import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

MAX_WAIVERS = 2


def read_csv(path):
    with open(path, encoding="utf-8", newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def tree_files(root):
    result = subprocess.run(
        ["git", "ls-files", "--cached", "--others", "--exclude-standard", "-z"],
        cwd=root, capture_output=True, text=True, check=True,
    )
    return [path for path in result.stdout.split("\0") if path and os.path.isfile(os.path.join(root, path))]


def make_copy(root, files, destination):
    shutil.rmtree(destination, ignore_errors=True)
    for path in files:
        target = os.path.join(destination, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(root, path), target)


def run_test(copy, test, timeout, log_path):
    """Run one make target in a copy: passed, failed, build-error or timeout."""
    # a fault often leaves a signal unused, and a lint warning is not a test failure
    command = ["make", "--no-print-directory", "-C", copy, test, "BUILD=build",
               "VERILATOR=verilator -Wno-fatal"]
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "timeout"
    if result.returncode == 0:
        return "passed"
    # the test's own log exists only once its binary has started
    run_log = os.path.join(copy, "build", "logs", f"{test}.log")
    if os.path.exists(run_log) and os.path.getsize(run_log) > 0:
        return "failed"
    return "build-error"


def apply_row(root, files, row, work, timeout, keep):
    copy = os.path.join(work, row["id"])
    log_path = os.path.join(work, f"{row['id']}.log")
    make_copy(root, files, copy)

    target = os.path.join(copy, row["file"])
    number = int(row["line"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    if number > len(lines) or lines[number - 1] != row["old"]:
        shutil.rmtree(copy, ignore_errors=True)
        return "line-gone"
    lines[number - 1] = row["new"]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))

    outcome = run_test(copy, row["test"], timeout, log_path)
    status = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    if status == "killed" and not keep:
        shutil.rmtree(copy, ignore_errors=True)
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.csv")
    parser.add_argument("--work", default="build/mutants", help="folder for the copies and logs")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=900, help="wall-clock limit of one run, s")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    args = parser.parse_args()

    root = os.getcwd()
    rows = read_csv(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants: the table has no rows to run")
        print("mutants: 0 passed, 1 failed")
        return 1

    waivers = {}
    if os.path.exists(args.waivers):
        for waiver in read_csv(args.waivers):
            if not waiver.get("reason", "").strip():
                print(f"mutants: waiver {waiver['id']} has no reason")
                return 1
            waivers[waiver["id"]] = waiver["reason"].strip()
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        return 1

    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    files = [path for path in tree_files(root)
             if not os.path.abspath(os.path.join(root, path)).startswith(work + os.sep)]

    # every test must pass on the unchanged tree, or its kills mean nothing
    tests = sorted({row["test"] for row in rows})
    baseline = {}

    def run_baseline(test):
        copy = os.path.join(work, f"baseline-{test}")
        make_copy(root, files, copy)
        outcome = run_test(copy, test, args.timeout, os.path.join(work, f"baseline-{test}.log"))
        shutil.rmtree(copy, ignore_errors=True)
        return outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, outcome in zip(tests, pool.map(run_baseline, tests)):
            baseline[test] = outcome
            print(f"baseline {test}: {outcome}", flush=True)

        runnable = [row for row in rows if baseline[row["test"]] == "passed"]
        futures = {
            pool.submit(apply_row, root, files, row, work, args.timeout, args.keep): row
            for row in runnable
        }
        status = {row["id"]: f"baseline-{baseline[row['test']]}" for row in rows
                  if baseline[row["test"]] != "passed"}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status[row["id"]] = future.result()
            print(f"{row['id']} {row['unit']} {row['operator']} {row['test']}: {status[row['id']]}",
                  flush=True)

    results = os.path.join(work, "results.csv")
    passed = failed = 0
    with open(results, "w", encoding="utf-8", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "class", "operator", "test", "status", "waiver"])
        for row in rows:
            result = status[row["id"]]
            waived = result == "survived" and row["id"] in waivers
            writer.writerow([row["id"], row["unit"], row["class"], row["operator"], row["test"],
                             result, waivers.get(row["id"], "") if waived else ""])
            if result == "killed" or waived:
                passed += 1
            else:
                failed += 1
                print(f"FAIL {row['id']}: {result} ({row['file']}:{row['line']})")

    counts = {}
    for result in status.values():
        counts[result] = counts.get(result, 0) + 1
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
