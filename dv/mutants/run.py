#!/usr/bin/env python3
"""Apply every row of the mutant table to its own copy of the tree and run the row's test."""

import argparse
import concurrent.futures
import csv
import os
import shutil
import signal
import subprocess
import sys
import time

MAX_WAIVERS = 2

# make test's runs of the top-level Verilator model, whose logs hold one PASS line per test
TOP_LEVEL_LOGS = ["test-top", "test-sampler"]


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
    """Run one make target in a copy: passed, failed, build-error or timeout, with the wall and CPU
    seconds of the whole run and the wall seconds until the model's build log was last written."""
    # a fault often leaves a signal unused, and a lint warning is not a test failure
    command = ["make", "--no-print-directory", "-C", copy, test, "BUILD=build",
               "VERILATOR=verilator -Wno-fatal"]
    start = time.time()
    with open(log_path, "w", encoding="utf-8") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.time() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                os.wait4(process.pid, 0)
                return "timeout", time.time() - start, None, None
            time.sleep(0.5)
    returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    wall = time.time() - start
    model = "top-model" if test.startswith("test-top-one-") else test
    build_log = os.path.join(copy, "build", "logs", f"{model}.build.log")
    build = os.stat(build_log).st_mtime - start if os.path.exists(build_log) else None
    if returncode == 0:
        return "passed", wall, cpu, build
    return ("failed" if test_started(copy, test) else "build-error"), wall, cpu, build


def test_started(copy, test):
    # the test's own log exists only once its binary has started
    run_log = os.path.join(copy, "build", "logs", f"{test}.log")
    return os.path.exists(run_log) and os.path.getsize(run_log) > 0


def test_passed(root, log_path):
    if not os.path.exists(log_path) or os.path.getsize(log_path) == 0:
        return False
    result = subprocess.run([sys.executable, "mk/summary.py", "--check", log_path],
                            cwd=root, capture_output=True, check=False)
    return result.returncode == 0


def build_folders(test):
    """Build folders a test may reuse: its own, or the top-level model that test-top-one-NAME runs."""
    return ["top-model"] if test.startswith("test-top-one-") else [test]


def copy_build(source_build, test, copy):
    """Start a copy from the unchanged tree's build folder of the test, when there is one."""
    for folder in build_folders(test):
        source = os.path.join(source_build, folder)
        target = os.path.join(copy, "build", folder)
        if os.path.isdir(source) and not os.path.exists(target):
            shutil.copytree(source, target, symlinks=True)
            return


def newest_source(root, files):
    return max(os.stat(os.path.join(root, path)).st_mtime for path in files)


def fresh_log(path, newer_than):
    return os.path.exists(path) and os.stat(path).st_mtime >= newer_than


def passed_in_logs(root, logs, test, newer_than):
    """Whether a log written after every file of the tree changed shows the test passing: its own
    log, or for a top-level test the PASS line of a run of the Verilator model under make test."""
    own = os.path.join(logs, f"{test}.log")
    if fresh_log(own, newer_than) and test_passed(root, own):
        return True
    if not test.startswith("test-top-one-"):
        return False
    name = test[len("test-top-one-"):]
    for target in TOP_LEVEL_LOGS:
        path = os.path.join(logs, f"{target}.log")
        if fresh_log(path, newer_than):
            with open(path, encoding="utf-8", errors="replace") as log:
                if f"PASS {name}" in log.read().splitlines():
                    return True
    return False


def run_baseline(root, files, tests, work, jobs, timeout, build):
    """Every named test must pass on the unchanged tree. A test that make test has already run
    there is taken from its log, and the others run once in the tree itself."""
    logs = os.path.join(build, "logs")
    newer_than = newest_source(root, files)
    outcome = {test: "passed" for test in tests if passed_in_logs(root, logs, test, newer_than)}
    missing = [test for test in tests if test not in outcome]
    if missing:
        command = ["make", "--no-print-directory", "-k", "-j", str(jobs), "-C", root, *missing,
                   f"BUILD={build}"]
        with open(os.path.join(work, "baseline.log"), "w", encoding="utf-8") as log:
            try:
                subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout, check=False)
            except subprocess.TimeoutExpired:
                outcome.update({test: "timeout" for test in missing})
        for test in missing:
            if test not in outcome:
                log_path = os.path.join(logs, f"{test}.log")
                if test_passed(root, log_path):
                    outcome[test] = "passed"
                else:
                    outcome[test] = "failed" if os.path.exists(log_path) else "build-error"
    return {test: (result, test in missing) for test, result in outcome.items()}


def find_line(lines, text, recorded):
    """The recorded line if it still holds text, else the one line that does. A moved line
    with several candidates is not guessed, because the nearest one may be another copy."""
    if 0 < recorded <= len(lines) and lines[recorded - 1] == text:
        return recorded
    found = [number for number, line in enumerate(lines, 1) if line == text]
    return found[0] if len(found) == 1 else None


def apply_row(root, files, row, work, timeout, keep, build):
    copy = os.path.join(work, row["id"])
    log_path = os.path.join(work, f"{row['id']}.log")
    make_copy(root, files, copy)

    # the unchanged build's objects, so that only what the mutant changes is compiled again
    copy_build(build, row["test"], copy)

    target = os.path.join(copy, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    number = find_line(lines, row["old"], int(row["line"]))
    if number is None:
        shutil.rmtree(copy, ignore_errors=True)
        return ("line-gone" if row["old"] not in lines else "line-ambiguous"), None
    lines[number - 1] = row["new"]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))

    outcome, wall, cpu, build = run_test(copy, row["test"], timeout, log_path)
    status = {"failed": "killed", "passed": "survived"}.get(outcome, outcome)
    if status == "killed" and not keep:
        shutil.rmtree(copy, ignore_errors=True)
    return status, (wall, cpu, build)


def seconds(value):
    return "" if value is None else f"{value:.1f}"


def describe_times(measured):
    """The wall and CPU time of a row's make run, and the wall time of its build."""
    if not measured:
        return ""
    wall, cpu, build = measured
    text = f" ({seconds(wall)} s wall"
    if cpu is not None:
        text += f", {seconds(cpu)} s CPU"
    if build is not None:
        text += f", build {seconds(build)} s wall"
    return text + ")"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.csv")
    parser.add_argument("--work", default="build/mutants", help="folder for the copies and logs")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=float, default=900, help="wall-clock limit of one run, s")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    parser.add_argument("--build", default="build",
                        help="build folder of the unchanged tree, whose objects start each copy and whose "
                             "test logs stand for the baseline")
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
    build = os.path.abspath(args.build)
    tests = sorted({row["test"] for row in rows})
    baseline = run_baseline(root, files, tests, work, args.jobs, args.timeout * len(tests), build)
    for test in tests:
        result, ran = baseline[test]
        print(f"baseline {test}: {result}{' (run now)' if ran else ' (make test)'}", flush=True)

    # rows of top-level tests first, as they take longest, so that none is left to run alone at the end
    runnable = [row for row in rows if baseline[row["test"]][0] == "passed"]
    runnable.sort(key=lambda row: not row["test"].startswith("test-top-one-"))
    status = {row["id"]: f"baseline-{baseline[row['test']][0]}" for row in rows
              if baseline[row["test"]][0] != "passed"}
    times = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {
            pool.submit(apply_row, root, files, row, work, args.timeout, args.keep, build): row
            for row in runnable
        }
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status[row["id"]], times[row["id"]] = future.result()
            print(f"{row['id']} {row['unit']} {row['operator']} {row['test']}: {status[row['id']]}"
                  f"{describe_times(times[row['id']])}", flush=True)

    results = os.path.join(work, "results.csv")
    passed = failed = 0
    with open(results, "w", encoding="utf-8", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "class", "operator", "test", "status", "waiver", "wall_s", "cpu_s",
                         "build_wall_s"])
        for row in rows:
            result = status[row["id"]]
            waived = result == "survived" and row["id"] in waivers
            writer.writerow([row["id"], row["unit"], row["class"], row["operator"], row["test"],
                             result, waivers.get(row["id"], "") if waived else "",
                             *(seconds(value) for value in times.get(row["id"]) or (None, None, None))])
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
