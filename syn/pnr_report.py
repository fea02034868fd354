#!/usr/bin/env python3
"""Sign-off summaries of layout runs and proofs; exit non-zero unless every check passes."""

import argparse
import json
import os
import re
import sys


def load_json(path):
    if not os.path.isfile(path):
        sys.exit("pnr_report: missing %s" % path)
    with open(path) as handle:
        return json.load(handle)


def short_verdict(line):
    """'rtl: Verdict: EQUIVALENT (exit 0): ...' becomes 'rtl EQUIVALENT'."""
    match = re.match(r"(\S+): Verdict: (\S+)", line)
    return "%s %s" % match.groups() if match else line[:60]


def block_report(args):
    with open(args.signoff) as handle:
        signoff = handle.read()
    slacks = {}
    for corner, delay, value in re.findall(r"^signoff slack (\S+) (max|min) (\S+)$", signoff, re.M):
        slacks[(corner, delay)] = None if value == "none" else float(value)
    unrouted = re.search(r"^signoff unrouted (\d+)$", signoff, re.M)

    route = load_json(args.route)
    final = load_json(args.final)
    drc_markers = 0
    if os.path.isfile(args.drc):
        with open(args.drc) as handle:
            drc_markers = sum(1 for line in handle if line.startswith("violation type"))
    else:
        sys.exit("pnr_report: missing %s" % args.drc)
    verdicts = open(args.eq).read().split("\n") if os.path.isfile(args.eq) else []
    verdict = "; ".join(short_verdict(line) for line in verdicts if line.strip()) or "no verdict"
    seconds = open(args.seconds).read().strip() if os.path.isfile(args.seconds) else "?"

    checks = []
    checks.append(("every net routed", unrouted is not None and int(unrouted.group(1)) == 0,
                   unrouted.group(1) + " unrouted" if unrouted else "no count"))
    drc_errors = route.get("detailedroute__route__drc_errors")
    checks.append(("router DRC", drc_errors == 0 and drc_markers == 0,
                   "%s violations, %d markers" % (drc_errors, drc_markers)))
    for corner in ("WC", "BC"):
        for delay, kind in (("max", "setup"), ("min", "hold")):
            value = slacks.get((corner, delay))
            checks.append(("%s slack %s" % (kind, corner), value is not None and value >= 0,
                           "none" if value is None else "%.1f ps" % value))
    checks.append(("routed netlist equals RTL", args.eq_status == "0", verdict))

    lines = ["block %s" % args.block,
             "standard cells %s" % final.get("finish__design__instance__count__stdcell"),
             "macros %s" % final.get("finish__design__instance__count__macros"),
             "core area %s um2" % final.get("finish__design__core__area"),
             "utilization %s" % final.get("finish__design__instance__utilization"),
             "layout time %s s" % seconds]
    for name, passed, detail in checks:
        lines.append("%-4s %-26s %s" % ("PASS" if passed else "FAIL", name, detail))
    failed = sum(1 for _, passed, _ in checks if not passed)
    lines.append("%s: %d passed, %d failed" % (args.block, len(checks) - failed, failed))
    with open(args.out, "w") as report:
        report.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


def summary(args, report_path, title):
    """One line per block from its report; a block without a report failed."""
    lines = [title]
    failed = 0
    for block in args.blocks:
        path = report_path(args.dir, block)
        text = open(path).read() if os.path.isfile(path) else ""
        rows = [line for line in text.splitlines() if line.strip()]
        if title.startswith("layout"):
            passed = bool(rows) and bool(re.search(r"\b0 failed$", rows[-1]))
            failures = [row for row in rows if row.startswith("FAIL")]
            detail = (failures[0] if failures else rows[-1]) if rows else "no result"
        else:
            passed = bool(rows) and all("Verdict: EQUIVALENT" in row for row in rows)
            detail = "; ".join(short_verdict(row) for row in rows) or "no result"
        failed += 0 if passed else 1
        lines.append("%-4s %-14s %s" % ("PASS" if passed else "FAIL", block, detail[:110]))
    lines.append("%d passed, %d failed" % (len(args.blocks) - failed, failed))
    with open(args.out, "w") as report:
        report.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    block = commands.add_parser("block")
    for name in ("block", "signoff", "route", "final", "drc", "eq", "eq-status", "seconds", "out"):
        block.add_argument("--" + name, required=True)
    for name in ("summary", "eq-summary"):
        command = commands.add_parser(name)
        command.add_argument("--dir", required=True)
        command.add_argument("--out", required=True)
        command.add_argument("blocks", nargs="+")
    args = parser.parse_args()

    if args.command == "block":
        sys.exit(block_report(args))
    if args.command == "summary":
        sys.exit(summary(args, lambda folder, name: os.path.join(folder, name, "pnr.rpt"),
                         "layout by block"))
    sys.exit(summary(args, lambda folder, name: os.path.join(folder, name, "proof", "verdict.txt"),
                     "synthesis netlist against RTL by block"))


if __name__ == "__main__":
    main()
