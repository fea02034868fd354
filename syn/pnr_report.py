#!/usr/bin/env python3
"""Sign-off summaries of layout runs and proofs; exit non-zero unless every check passes."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
COLUMNS = ("cells", "area", "setup WC", "hold WC", "setup BC", "hold BC", "DRC", "unrouted",
           "proof", "proof s", "layout s")


def read_text(path):
    if not os.path.isfile(path):
        sys.exit("pnr_report: missing %s" % path)
    with open(path) as handle:
        return handle.read()


def read_metric(metrics, path, key):
    if key not in metrics:
        sys.exit("pnr_report: %s has no %s" % (path, key))
    return metrics[key]


def short_verdict(line):
    """'rtl: Verdict: EQUIVALENT (exit 0): ...' becomes 'rtl EQUIVALENT'."""
    match = re.match(r"(\S+): Verdict: (\S+)", line)
    return "%s %s" % match.groups() if match else line[:60]


def block_report(args):
    signoff = read_text(args.signoff)
    slacks = {}
    for corner, delay, value in re.findall(r"^signoff slack (\S+) (max|min) (\S+)$", signoff, re.M):
        slacks[(corner, delay)] = None if value == "none" else float(value)
    unrouted = re.search(r"^signoff unrouted (\d+)$", signoff, re.M)

    route = json.loads(read_text(args.route))
    final = json.loads(read_text(args.final))
    drc_markers = sum(1 for line in read_text(args.drc).splitlines()
                      if line.startswith("violation type"))
    drc_errors = read_metric(route, args.route, "detailedroute__route__drc_errors")
    cells = read_metric(final, args.final, "finish__design__instance__count__stdcell")
    area = read_metric(final, args.final, "finish__design__instance__area__stdcell")
    macros = read_metric(final, args.final, "finish__design__instance__count__macros")

    verdicts = read_text(args.eq).splitlines() if os.path.isfile(args.eq) else []
    verdict = "; ".join(short_verdict(line) for line in verdicts if line.strip()) or "no verdict"
    # the proof writes its time beside its verdict
    proof_seconds = "none"
    seconds_path = os.path.join(os.path.dirname(args.eq), "seconds.txt")
    if os.path.isfile(seconds_path):
        proof_seconds = sum(int(line.split()[1]) for line in read_text(seconds_path).splitlines()
                            if line.strip())
    seconds = read_text(args.seconds).strip()

    checks = []
    checks.append(("every net routed", unrouted is not None and int(unrouted.group(1)) == 0,
                   unrouted.group(1) + " unrouted" if unrouted else "no count in the sign-off log"))
    checks.append(("router DRC", drc_errors == 0 and drc_markers == 0,
                   "%s violations, %d markers" % (drc_errors, drc_markers)))
    for corner in CORNERS:
        for delay, kind in (("max", "setup"), ("min", "hold")):
            value = slacks.get((corner, delay))
            checks.append(("%s slack %s" % (kind, corner), value is not None and value >= 0,
                           "no slack in the sign-off log" if value is None else "%.1f ps" % value))
    checks.append(("routed netlist equals RTL", args.eq_status == "0", verdict))

    def slack_text(corner, delay):
        value = slacks.get((corner, delay))
        return "none" if value is None else "%.1f" % value

    row = [str(cells), "%.1f" % area, slack_text("WC", "max"), slack_text("WC", "min"),
           slack_text("BC", "max"), slack_text("BC", "min"), str(drc_errors),
           unrouted.group(1) if unrouted else "none",
           "pass" if args.eq_status == "0" else "fail", str(proof_seconds), seconds]
    lines = ["block %s" % args.block,
             "macros %s" % macros,
             "core area %s um2" % final.get("finish__design__core__area"),
             "row " + " | ".join(row)]
    for name, passed, detail in checks:
        lines.append("%-4s %-26s %s" % ("PASS" if passed else "FAIL", name, detail))
    failed = sum(1 for _, passed, _ in checks if not passed)
    lines.append("%s: %d passed, %d failed" % (args.block, len(checks) - failed, failed))
    with open(args.out, "w") as report:
        report.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


def layout_summary(args):
    """One line per block from its report; a block without a report failed."""
    lines = ["%-14s %s" % ("block", " | ".join(COLUMNS))]
    failures = []
    for block in args.blocks:
        path = os.path.join(args.dir, block, "pnr.rpt")
        rows = read_text(path).splitlines() if os.path.isfile(path) else []
        row = next((line[4:] for line in rows if line.startswith("row ")), None)
        closing = rows[-1] if rows else ""
        if row is None or not re.search(r"\b0 failed$", closing):
            failed = [line for line in rows if line.startswith("FAIL")]
            failures.append("%s: %s" % (block, failed[0] if failed else "no result"))
        lines.append("%-14s %s" % (block, row or "no result"))
    lines.append("%d passed, %d failed" % (len(args.blocks) - len(failures), len(failures)))
    lines[-1:-1] = ["FAIL " + failure for failure in failures]
    with open(args.out, "w") as report:
        report.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


def proof_summary(args):
    """Both steps of every unit must end with a pass."""
    lines = ["routed netlist against RTL by block"]
    failed = 0
    for block in args.blocks:
        folder = os.path.join(args.dir, block)
        path = os.path.join(folder, "verdict.txt")
        rows = [line for line in read_text(path).splitlines() if line.strip()] \
            if os.path.isfile(path) else []
        steps = [row.split(":", 1)[0] for row in rows]
        passed = steps == ["rtl", "routed"] and all("Verdict: EQUIVALENT" in row for row in rows)
        seconds_path = os.path.join(folder, "seconds.txt")
        detail = "; ".join(short_verdict(row) for row in rows) or "no result"
        if os.path.isfile(seconds_path):
            detail += ", %d s" % sum(int(line.split()[1])
                                     for line in read_text(seconds_path).splitlines() if line.strip())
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
        sys.exit(layout_summary(args))
    sys.exit(proof_summary(args))


if __name__ == "__main__":
    main()
