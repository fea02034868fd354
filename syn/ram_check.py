#!/usr/bin/env python3
"""Checks the RAM-wrapper instances of a synthesis run against the specification's table of
unprotected memories and the protected scratchpad arrays."""

import argparse
import re
import sys

SECTION = "Unprotected memories"
WRAPPERS = ("kb_ram_sp", "kb_ram_1r1w")

# every RAM below these modules holds ECC-protected scratchpad data or check bits
PROTECTED = ("kb_act_spad", "kb_wgt_spad")

COUNT_WORDS = {"a": 1, "an": 1, "one": 1, "two": 2, "three": 3, "four": 4}


def fail(message):
    print("ram_check: %s" % message)
    sys.exit(1)


def read_report(path):
    """RAM instances as (path, macros) and the RTL module of every instance path."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail("cannot read the RAM report: %s" % error)
    if not lines or lines[0].split()[:2] != ["instance", "wrapper"]:
        fail("the RAM report has no header line")
    rams = []
    modules = {}
    index = 1
    count = None
    while index < len(lines):
        fields = lines[index].split()
        index += 1
        if len(fields) == 2 and fields[0] == "ram_instances" and fields[1].isdigit():
            count = int(fields[1])
            break
        if len(fields) != 5 or fields[1] not in WRAPPERS or not re.fullmatch(r"\d+", fields[3]) \
                or not re.fullmatch(r"[\d.]+", fields[4]):
            fail("unparsed line in the RAM report: %s" % lines[index - 1])
        macros = {}
        if fields[2] != "-":
            for item in fields[2].split(","):
                match = re.fullmatch(r"(\w+)\*(\d+)", item)
                if not match:
                    fail("unparsed macro list in the RAM report: %s" % fields[2])
                macros[match.group(1)] = int(match.group(2))
        rams.append((fields[0], macros))
    if count is None or count != len(rams) or count == 0:
        fail("the RAM report lists %d instances and counts %s" % (len(rams), count))

    while index < len(lines) and not lines[index].strip():
        index += 1
    if index >= len(lines) or lines[index].strip() != "hierarchy":
        fail("the RAM report has no hierarchy")
    index += 1
    total = None
    while index < len(lines):
        fields = lines[index].split()
        index += 1
        if len(fields) == 2 and fields[0] == "module_instances" and fields[1].isdigit():
            total = int(fields[1])
            break
        if len(fields) != 2:
            fail("unparsed line in the hierarchy of the RAM report: %s" % lines[index - 1])
        modules[fields[0]] = fields[1]
    if total is None or total != len(modules):
        fail("the hierarchy of the RAM report lists %d instances and counts %s" % (len(modules), total))
    for path, _ in rams:
        if modules.get(path) not in WRAPPERS:
            fail("RAM instance %s is not in the hierarchy" % path)
    return rams, modules


def chain(path, modules):
    """(module, instance name) of every level of a path, outermost first. The instance name is
    the last part of the level, after its generate blocks."""
    parts = path.split("/")
    levels = []
    for depth in range(1, len(parts) + 1):
        prefix = "/".join(parts[:depth])
        if prefix not in modules:
            fail("%s is not in the hierarchy of the RAM report" % prefix)
        levels.append((modules[prefix], parts[depth - 1].split(".")[-1]))
    return levels


def list_table(lines, start):
    """Rows of the list-table that begins at lines[start], each a list of cell texts."""
    rows = []
    index = start + 1
    while index < len(lines) and (not lines[index].strip() or lines[index].startswith("   :")):
        index += 1
    while index < len(lines):
        line = lines[index]
        if line.startswith("   * - "):
            rows.append([line[len("   * - "):].strip()])
        elif line.startswith("     - "):
            if not rows:
                fail("table cell outside a row: %s" % line)
            rows[-1].append(line[len("     - "):].strip())
        elif line.startswith("       ") and line.strip():
            if not rows:
                fail("table text outside a row: %s" % line)
            rows[-1][-1] += " " + line.strip()
        elif line.strip():
            break
        index += 1
    return rows


def is_underline(line, title):
    return bool(line) and len(set(line)) == 1 and line[0] in "=-~^\"'" and len(line) >= len(title)


def read_table(path):
    """(memory, build text) of every row of the first list-table of the section."""
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail("cannot read the specification: %s" % error)
    heading = None
    for index in range(len(lines) - 1):
        if lines[index].strip() == SECTION and is_underline(lines[index + 1], SECTION):
            heading = index
            break
    if heading is None:
        fail("the specification has no section %r" % SECTION)
    table = None
    for index in range(heading + 2, len(lines) - 1):
        if lines[index].startswith(".. list-table::"):
            table = index
            break
        if lines[index].strip() and is_underline(lines[index + 1], lines[index].strip()):
            break
    if table is None:
        fail("the section %r has no list-table" % SECTION)
    rows = list_table(lines, table)
    if len(rows) < 2:
        fail("the table of section %r has no rows" % SECTION)
    header = [cell.lower() for cell in rows[0]]
    build = [column for column, cell in enumerate(header) if "instance" in cell]
    if len(build) != 1:
        fail("the table of section %r has no single column of instances" % SECTION)
    table_rows = []
    for row in rows[1:]:
        if len(row) != len(header):
            fail("a row of the table has %d cells, the header %d: %s" % (len(row), len(header), row[0]))
        table_rows.append((row[0], row[build[0]]))
    return table_rows


def parse_build(memory, text):
    """Names in the build text: (module, [instances]) pairs, each instance name following its
    module, whether the row is RAM or flops, and the RAM and macro counts of a RAM row."""
    names = []
    for token in re.findall(r"``([^`]+)``", text):
        if token.startswith("kb_"):
            names.append((token, []))
        elif token.startswith("u_") and names:
            names[-1][1].append(token)
        else:
            fail("row %r: unparsed name %r in the build" % (memory, token))
    if not names:
        fail("row %r names no module" % memory)
    rest = re.sub(r"``[^`]+``", " ", text)
    has_ram = re.search(r"\bRAMs?\b", rest) is not None
    has_flops = re.search(r"\bflops?\b", rest) is not None
    if has_ram == has_flops and not has_ram:
        fail("row %r says neither RAM nor flops" % memory)
    rams = macros = None
    if has_ram:
        count = re.search(r"(?:^|[\s,])(\d+|an?|one|two|three|four)\s+(?:RAMs?\b|[\d,]+ x [\d,]+-bit RAM\b)", rest)
        total = re.search(r"\((\d+) macros?\)", rest)
        if not count or not total:
            fail("row %r: unparsed RAM or macro count in %r" % (memory, text))
        word = count.group(1)
        rams = int(word) if word.isdigit() else COUNT_WORDS[word]
        macros = int(total.group(1))
    return names, has_ram, rams, macros


def matches(levels, module, instances):
    """A path matches a module and instance names when the module is one of its levels and,
    with names given, one of the levels below it bears one of them."""
    for depth, (level_module, _) in enumerate(levels):
        if level_module == module:
            if not instances:
                return True
            if any(name in instances for _, name in levels[depth + 1:]):
                return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rams", required=True, help="RAM report of the synthesis run")
    parser.add_argument("--spec", required=True, help="the interface specification")
    args = parser.parse_args()

    rams, modules = read_report(args.rams)
    table = read_table(args.spec)
    levels = {path: chain(path, modules) for path, _ in rams}
    all_levels = {path: chain(path, modules) for path in modules}
    errors = []
    owner = {}

    # protected arrays
    for module in PROTECTED:
        held = [path for path, _ in rams if matches(levels[path], module, [])]
        if not held:
            errors.append("no RAM instance below %s" % module)
        for path in held:
            owner[path] = module + " (protected)"

    # rows of the specification
    ram_rows = 0
    for memory, text in table:
        names, has_ram, ram_count, macro_count = parse_build(memory, text)
        for module, instances in names:
            found = [path for path in modules if matches(all_levels[path], module, instances)]
            if not found:
                errors.append("row %r: no instance of %s%s in the design" % (
                    memory, module, " named " + " or ".join(instances) if instances else ""))
        if not has_ram:
            continue
        ram_rows += 1
        held = [path for path, _ in rams
                if any(instances and matches(levels[path], module, instances) for module, instances in names)]
        if not held:
            errors.append("row %r: a RAM that no RAM-wrapper instance holds" % memory)
        for path in held:
            if path in owner:
                errors.append("%s is claimed by %s and by row %r" % (path, owner[path], memory))
            owner[path] = "row %r" % memory
        macros = sum(sum(listed.values()) for path, listed in rams if path in held)
        if held and len(held) != ram_count:
            errors.append("row %r: %d RAMs in the specification, %d RAM-wrapper instances"
                          % (memory, ram_count, len(held)))
        if held and macros != macro_count:
            errors.append("row %r: %d macros in the specification, %d below its instances"
                          % (memory, macro_count, macros))

    for path, listed in rams:
        macros = ",".join("%s*%d" % item for item in sorted(listed.items())) or "flops"
        print("  %-52s %-24s %s" % (path, macros, owner.get(path, "not accounted for")))
        if path not in owner:
            errors.append("RAM instance %s is neither protected nor in the specification's table" % path)

    if errors:
        for error in errors:
            print("ram_check: %s" % error)
        sys.exit(1)
    protected = sum(1 for path in owner.values() if path.endswith("(protected)"))
    print("RAM instances: %d of the scratchpads, %d in %d RAM rows of the %d rows of the "
          "specification's table of unprotected memories" % (protected, len(rams) - protected,
                                                              ram_rows, len(table)))


if __name__ == "__main__":
    main()
