#!/usr/bin/env python3
"""Turns the synthesis log and netlist into area.rpt and timing.rpt."""

import argparse
import re
import sys
from collections import defaultdict

WORST_ENDPOINTS = 20

# the RAM wrappers of rtl/lib, whatever macro or flops each instance maps to
RAM_WRAPPERS = ("kb_ram_sp", "kb_ram_1r1w")

# the progress note that gatesyn prints while a long command runs can land inside a section
PROGRESS_NOTE = re.compile(r"^Note: \[BASE-010\] ")


def section(log, name):
    match = re.search(r"KB-REPORT-BEGIN %s\n(.*?)KB-REPORT-END %s" % (name, name), log, re.S)
    if not match:
        sys.exit("synth_report: the log has no %s report" % name)
    return match.group(1)


def parse_cell_usage(text):
    """Own cells (count and area by cell type), submodule counts and own register area of
    each module."""
    modules = {}
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name, _, body = block.partition(" ===")
        if name == "design hierarchy":
            continue
        cells = {}
        submodules = {}
        sequential = None
        in_submodules = False
        for line in body.splitlines():
            registers = re.search(r"used for sequential elements: ([\d.]+)", line)
            if registers:
                sequential = float(registers.group(1))
                continue
            fields = line.split()
            if len(fields) >= 3 and fields[1] == "-" and fields[2] == "submodules":
                in_submodules = True
                continue
            if in_submodules and len(fields) == 3 and fields[1] == "-":
                submodules[fields[2]] = int(fields[0])
                continue
            if len(fields) == 3 and re.fullmatch(r"\d+", fields[0]) and re.fullmatch(r"[\d.]+", fields[1]):
                if fields[2] != "cells":
                    cells[fields[2]] = (int(fields[0]), float(fields[1]))
                in_submodules = False
        if sequential is None:
            sys.exit("synth_report: the cell usage of %s gives no register area" % name)
        modules[name] = (cells, submodules, sequential)
    if not modules:
        sys.exit("synth_report: no modules in the cell usage report")
    return modules


def is_macro(cell):
    return cell.startswith("fakeram") or cell.startswith("fakeregfile")


def totals(modules, name, cache):
    """Standard-cell area, macro area, standard-cell count and macro count below a module."""
    if name in cache:
        return cache[name]
    cells, submodules, _ = modules[name]
    standard = sum(area for cell, (_, area) in cells.items() if not is_macro(cell))
    macro = sum(area for cell, (_, area) in cells.items() if is_macro(cell))
    standard_count = sum(count for cell, (count, _) in cells.items() if not is_macro(cell))
    macro_count = sum(count for cell, (count, _) in cells.items() if is_macro(cell))
    for child, instances in submodules.items():
        if child not in modules:
            sys.exit("synth_report: submodule %s of %s has no cell usage" % (child, name))
        child_totals = totals(modules, child, cache)
        standard += instances * child_totals[0]
        macro += instances * child_totals[1]
        standard_count += instances * child_totals[2]
        macro_count += instances * child_totals[3]
    cache[name] = (standard, macro, standard_count, macro_count)
    return cache[name]


def clocked(modules, name, cache):
    """True where a module or one below it holds registers or macros, which have endpoints."""
    if name not in cache:
        cells, submodules, sequential = modules[name]
        cache[name] = (sequential > 0 or any(is_macro(cell) for cell in cells)
                       or any(clocked(modules, child, cache) for child in submodules))
    return cache[name]


def top_instances(netlist, top, modules):
    text = open(netlist).read()
    match = re.search(r"^module %s\b.*?^endmodule" % re.escape(top), text, re.S | re.M)
    if not match:
        sys.exit("synth_report: %s is not in the netlist" % top)
    instances = []
    for found in re.finditer(r"^\s*(\S+)\s+(\\\S+|\w+)\s*\(", match.group(0), re.M):
        module, instance = found.groups()
        if module in modules:
            instances.append((instance.lstrip("\\"), module))
    return instances


def rtl_module(module):
    """The RTL name of a module that synthesis uniquified by its parameters or its copies."""
    return re.sub(r"(__[0-9a-f]{8})?(\$\d+)?$", "", module)


def module_instances(netlist, modules):
    """The instances of every module of the netlist that are modules themselves, as
    (module, instance) pairs."""
    text = open(netlist).read()
    instances = {}
    for found in re.finditer(r"^module (\S+?)\s*\(.*?^endmodule", text, re.S | re.M):
        children = []
        for child in re.finditer(r"^\s*(\S+)\s+(\\\S+|\w+)\s*\(", found.group(0), re.M):
            module, instance = child.groups()
            if module in modules:
                children.append((module, instance.lstrip("\\")))
        instances[found.group(1)] = children
    return instances


def hierarchy(instances, top):
    """Every module instance below the top, as (path, module) in depth-first order."""
    found = []

    def walk(module, path):
        if module not in instances:
            sys.exit("synth_report: module %s is not in the netlist" % module)
        for child, instance in instances[module]:
            child_path = path + [instance]
            found.append(("/".join(child_path), child))
            walk(child, child_path)

    walk(top, [])
    return found


def ram_cells(modules, name, cache):
    """Macros by type, flop count and standard-cell area below a module."""
    if name in cache:
        return cache[name]
    cells, submodules, _ = modules[name]
    macros = defaultdict(int)
    flops = 0
    standard = 0.0
    for cell, (count, area) in cells.items():
        if is_macro(cell):
            macros[cell] += count
        else:
            standard += area
            if cell.startswith("DFF") or cell.startswith("ASYNC_DFF"):
                flops += count
    for child, count in submodules.items():
        child_macros, child_flops, child_standard = ram_cells(modules, child, cache)
        for cell, macro_count in child_macros.items():
            macros[cell] += count * macro_count
        flops += count * child_flops
        standard += count * child_standard
    cache[name] = (dict(macros), flops, standard)
    return cache[name]


def write_rams(path, tree, modules):
    """The RAM-wrapper instances, then the module of every instance of the design."""
    cache = {}
    rams = [(instance, module) for instance, module in tree if rtl_module(module) in RAM_WRAPPERS]
    with open(path, "w") as report:
        report.write("%-56s %-12s %-28s %8s %14s\n"
                     % ("instance", "wrapper", "macros", "flops", "std_cell_um2"))
        for instance, module in sorted(rams):
            macros, flops, standard = ram_cells(modules, module, cache)
            listed = ",".join("%s*%d" % item for item in sorted(macros.items())) or "-"
            report.write("%-56s %-12s %-28s %8d %14.1f\n"
                         % (instance, rtl_module(module), listed, flops, standard))
        report.write("ram_instances %d\n\n" % len(rams))
        report.write("hierarchy\n")
        for instance, module in sorted(tree):
            report.write("%-72s %s\n" % (instance, rtl_module(module)))
        report.write("module_instances %d\n" % len(tree))


def layout_estimate(log):
    """Slack of the synthesis note that estimates wires, clock tree and port buffers."""
    note = re.search(r"\[FLOW-040\][^\n]*", log)
    if not note:
        sys.exit("synth_report: the log has no layout estimate")
    met = re.search(r"met with (-?[\d.]+) ps", note.group(0))
    missed = re.search(r"missed by (-?[\d.]+) ps", note.group(0))
    if met:
        return met.group(1)
    if missed:
        return "-" + missed.group(1)
    sys.exit("synth_report: unparsed layout estimate: %s" % note.group(0))


def cell_count(log):
    note = re.search(r"\[FLOW-040\] (\d+) cells", log)
    if not note:
        sys.exit("synth_report: the log has no cell count")
    return int(note.group(1))


def unit_endpoints(text):
    """The endpoints under each instance header, as (instance, slack, endpoint, startpoint).
    An instance of logic alone has no endpoint, and its header is followed by the line that
    no path was found."""
    sections = {}
    instance = None
    for line in text.splitlines():
        if not line.strip() or PROGRESS_NOTE.match(line):
            continue
        header = re.match(r"^== (\S+)$", line)
        if header:
            instance = header.group(1)
            if instance in sections:
                sys.exit("synth_report: instance %s is reported twice" % instance)
            sections[instance] = []
            continue
        if instance is None:
            sys.exit("synth_report: endpoint line before any instance: %s" % line)
        if line.strip() == "no path is found":
            continue
        path = re.match(r"^Endpoint (\S+), slack (-?[\d.]+(?:e[+-]?\d+)?), from (\S+)$", line)
        if not path:
            sys.exit("synth_report: unparsed line in the endpoints by unit: %s" % line)
        sections[instance].append((instance, float(path.group(2)), path.group(1), path.group(3)))
    return sections


def worst_endpoints(text, count):
    """Every line of the section must be an endpoint line, and there must be count of them."""
    rows = []
    for line in text.splitlines():
        if not line.strip() or PROGRESS_NOTE.match(line):
            continue
        path = re.match(r"^Endpoint (\S+), slack (-?[\d.]+(?:e[+-]?\d+)?), from (\S+)$", line)
        if not path:
            sys.exit("synth_report: unparsed line in the worst endpoints: %s" % line)
        rows.append((float(path.group(2)), path.group(1), path.group(3)))
    if len(rows) != count:
        sys.exit("synth_report: %d worst endpoints in the log, %d expected" % (len(rows), count))
    return rows


def endpoint_table(rows):
    lines = ["%-16s %12s  %-60s %s" % ("instance", "slack_ps", "endpoint", "startpoint")]
    for unit, slack, endpoint, startpoint in rows:
        lines.append("%-16s %12.1f  %-60s %s" % (unit, slack, endpoint, startpoint))
    return "\n".join(lines) + "\n"


def unit_summary(rows):
    """Worst slack of each instance, failing instances first."""
    worst = {}
    for unit, slack, endpoint, startpoint in rows:
        if unit not in worst or slack < worst[unit][0]:
            worst[unit] = (slack, endpoint, startpoint)
    lines = ["%-16s %12s  %s" % ("instance", "worst_ps", "endpoint")]
    for unit, (slack, endpoint, _) in sorted(worst.items(), key=lambda item: item[1][0]):
        lines.append("%-16s %12.1f  %s" % (unit, slack, endpoint))
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--area", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--rams", help="RAM-wrapper instances and what each maps to")
    args = parser.parse_args()

    log = open(args.log).read()
    modules = parse_cell_usage(section(log, "cell-usage"))
    if args.top not in modules:
        sys.exit("synth_report: %s has no cell usage" % args.top)

    cache = {}
    own_cells, _, _ = modules[args.top]
    rows = []
    instances = top_instances(args.netlist, args.top, modules)
    for instance, module in instances:
        standard, macro, _, _ = totals(modules, module, cache)
        rows.append((instance, rtl_module(module), standard, macro))
    grouped = defaultdict(lambda: [0.0, 0.0])
    for instance, module, standard, macro in rows:
        grouped[(instance, module)][0] += standard
        grouped[(instance, module)][1] += macro
    top_standard = sum(a for c, (_, a) in own_cells.items() if not is_macro(c))
    top_macro = sum(a for c, (_, a) in own_cells.items() if is_macro(c))
    total_standard, total_macro, standard_count, macro_count = totals(modules, args.top, cache)
    cells = cell_count(log)
    if standard_count + macro_count != cells:
        sys.exit("synth_report: the cell usage counts %d cells, the result note %d"
                 % (standard_count + macro_count, cells))

    with open(args.area, "w") as report:
        report.write("%-32s %-24s %14s %14s\n" % ("instance", "module", "std_cell_um2", "macro_um2"))
        for (instance, module), (standard, macro) in sorted(grouped.items()):
            report.write("%-32s %-24s %14.1f %14.1f\n" % (instance, module, standard, macro))
        report.write("%-32s %-24s %14.1f %14.1f\n" % ("(top glue)", args.top, top_standard, top_macro))
        report.write("%-32s %-24s %14.1f %14.1f\n" % ("total", args.top, total_standard, total_macro))

    slack = re.fullmatch(r"\s*worst slack (-?[\d.]+(?:e[+-]?\d+)?)\s*", section(log, "worst-slack"))
    if not slack:
        sys.exit("synth_report: no worst slack in the log")
    estimate = layout_estimate(log)
    worst = worst_endpoints(section(log, "worst-endpoints"), WORST_ENDPOINTS)
    if abs(worst[0][0] - float(slack.group(1))) > 0.01:
        sys.exit("synth_report: the worst endpoint (%.4f ps) is not the worst slack (%s ps)"
                 % (worst[0][0], slack.group(1)))
    # A top without instances, such as a leaf unit laid out alone, has an empty section. Every
    # instance needs its header, and one with registers or macros needs endpoints.
    sections = unit_endpoints(section(log, "unit-paths"))
    clocked_cache = {}
    unit_rows = []
    for instance, module in sorted(set(instances)):
        if instance not in sections:
            sys.exit("synth_report: no endpoints by unit for %s in the log" % instance)
        if clocked(modules, module, clocked_cache) and not sections[instance]:
            sys.exit("synth_report: %s holds registers or macros but has no endpoints in the log"
                     % instance)
        unit_rows.extend(sections[instance])
    extra = set(sections) - {name for name, _ in instances}
    if extra:
        sys.exit("synth_report: endpoints by unit for %s, which is no instance of %s"
                 % (", ".join(sorted(extra)), args.top))
    summary = unit_summary(unit_rows)
    with open(args.timing, "w") as report:
        report.write("worst_setup_slack_ps %s\n" % slack.group(1))
        report.write("estimate_slack_ps %s\n" % estimate)
        report.write("cells %d\n" % cells)
        report.write("standard_cells %d\n" % standard_count)
        report.write("macros %d\n\n" % macro_count)
        report.write("worst endpoints\n")
        report.write("%4s %12s  %-60s %s\n" % ("rank", "slack_ps", "endpoint", "startpoint"))
        for rank, (path_slack, endpoint, startpoint) in enumerate(worst, 1):
            report.write("%4d %12.1f  %-60s %s\n" % (rank, path_slack, endpoint, startpoint))
        report.write("\nworst endpoint by unit\n")
        report.write(summary)
        report.write("\n")
        report.write(endpoint_table(unit_rows))
        report.write("\n")
        report.write(section(log, "checks"))

    if args.rams:
        write_rams(args.rams, hierarchy(module_instances(args.netlist, modules), args.top), modules)

    print(open(args.area).read(), end="")
    print("standard cells: %d, macros: %d" % (standard_count, macro_count))
    print("worst setup slack: %s ps, %s ps by the layout estimate" % (slack.group(1), estimate))
    if "[FLOW-042]" in log:
        # past a 15% miss the build aims at the period in reach, for every unit alike
        print("the clock is out of reach by the layout estimate, so every unit was built for a "
              "longer period and the figures of unchanged units are not comparable to other runs")
    print(summary, end="")


if __name__ == "__main__":
    main()
