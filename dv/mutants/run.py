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
    return "failed" if test_started(copy, test) else "build-error"


def test_started(copy, test):
    # the test's own log exists only once its binary has started
    run_log = os.path.join(copy, "build", "logs", f"{test}.log")
    return os.path.exists(run_log) and os.path.getsize(run_log) > 0


def test_passed(copy, test):
    if not test_started(copy, test):
        return False
    result = subprocess.run([sys.executable, "mk/summary.py", "--check", f"build/logs/{test}.log"],
                            cwd=copy, capture_output=True, check=False)
    return result.returncode == 0


def build_folders(test):
    """Build folders a test may reuse: its own, or the top-level model that test-top-one-NAME runs."""
    return ["top-model"] if test.startswith("test-top-one-") else [test]


def copy_build(source_build, test, copy):
    """Start a copy from another tree's build folder of the test, when there is one."""
    for folder in build_folders(test):
        source = os.path.join(source_build, folder)
        target = os.path.join(copy, "build", folder)
        if os.path.isdir(source) and not os.path.exists(target):
            shutil.copytree(source, target, symlinks=True)
            return


def run_baseline(root, files, tests, work, jobs, timeout, prebuilt):
    """Every named test on one unchanged copy, which is kept as the source of prebuilt objects."""
    copy = os.path.join(work, "baseline")
    make_copy(root, files, copy)
    if prebuilt:
        for test in tests:
            copy_build(prebuilt, test, copy)
    command = ["make", "--no-print-directory", "-k", "-j", str(jobs), "-C", copy, *tests, "BUILD=build",
               "VERILATOR=verilator -Wno-fatal"]
    outcome = {}
    with open(os.path.join(work, "baseline.log"), "w", encoding="utf-8") as log:
        try:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            outcome = {test: "timeout" for test in tests}
    for test in tests:
        if test not in outcome:
            if test_passed(copy, test):
                outcome[test] = "passed"
            else:
                outcome[test] = "failed" if test_started(copy, test) else "build-error"
    return copy, outcome


def find_line(lines, text, recorded):
    """The recorded line if it still holds text, else the one line that does. A moved line
    with several candidates is not guessed, because the nearest one may be another copy."""
    if 0 < recorded <= len(lines) and lines[recorded - 1] == text:
        return recorded
    found = [number for number, line in enumerate(lines, 1) if line == text]
    return found[0] if len(found) == 1 else None


def apply_row(root, files, row, work, timeout, keep, baseline):
    copy = os.path.join(work, row["id"])
    log_path = os.path.join(work, f"{row['id']}.log")
    make_copy(root, files, copy)

    # the unchanged build's objects, so that only what the mutant changes is compiled again
    copy_build(os.path.join(baseline, "build"), row["test"], copy)

    target = os.path.join(copy, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number = find_line(lines, row["old"], int(row["line"]))
    if number is None:
        shutil.rmtree(copy, ignore_errors=True)
        return "line-gone" if row["old"] not in lines else "line-ambiguous"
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
    parser.add_argument("--prebuilt", help="build folder of the unchanged tree, to start the baseline from")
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
    baseline_copy, baseline = run_baseline(root, files, tests, work, args.jobs, args.timeout * len(tests),
                                             args.prebuilt and os.path.abspath(args.prebuilt))
    for test in tests:
        print(f"baseline {test}: {baseline[test]}", flush=True)

    # rows of top-level tests first, as they take longest, so that none is left to run alone at the end
    runnable = [row for row in rows if baseline[row["test"]] == "passed"]
    runnable.sort(key=lambda row: not row["test"].startswith("test-top-one-"))
    status = {row["id"]: f"baseline-{baseline[row['test']]}" for row in rows
              if baseline[row["test"]] != "passed"}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(apply_row, root, files, row, work, args.timeout, args.keep, baseline_copy): row
            for row in runnable
        }
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status[row["id"]] = future.result()
            print(f"{row['id']} {row['unit']} {row['operator']} {row['test']}: {status[row['id']]}",
                  flush=True)
    if not args.keep:
        shutil.rmtree(baseline_copy, ignore_errors=True)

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
