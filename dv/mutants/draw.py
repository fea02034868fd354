#!/usr/bin/env python3
"""Draw one-line RTL faults for the named units and append them to the mutant table."""

import argparse
import csv
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

SEED = "kobe-npu-mutants-1"

TABLE_HEADER = [
    "# Mutant table. Every row is a deliberate one-line bug, applied only to a copy of the tree",
    "# by dv/mutants/run.py and run against the named test, which must fail. Rows are appended",
    "# by dv/mutants/draw.py and never rewritten. A row is removed only when it does not build",
    "# or its line is gone.",
]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

OPERATORS = [
    "invert-condition",
    "swap-eq-ne",
    "swap-lt-le",
    "off-by-one",
    "swap-and-or",
    "drop-and-term",
    "stuck-0",
    "stuck-1",
    "swap-sub-operands",
]

FAMILIES = [
    "invert-condition",
    "swap-eq-ne",
    "swap-lt-le",
    "off-by-one",
    "swap-and-or",
    "drop-and-term",
    "stuck",
    "swap-sub-operands",
]

CONTROL_WORDS = {
    "state", "valid", "vld", "ready", "rdy", "en", "enable", "req", "ack",
    "busy", "done", "stall", "push", "pop", "clr", "clear", "grant", "start",
}

IDENT = r"[A-Za-z_][A-Za-z0-9_$]*"
LITERAL = r"\d+'[sS]?[dDhHbB][0-9a-fA-F_]+|\d+"
OPERAND = IDENT + r"(?:\.[A-Za-z_]\w*)*(?:\[[^\[\]]*\])*|" + LITERAL


def family(operator):
    return "stuck" if operator.startswith("stuck-") else operator


def is_control_name(name):
    base = re.sub(r"\[.*", "", name).split(".")[-1]
    return any(part in CONTROL_WORDS for part in base.lower().split("_"))


def mentions_control(text):
    return any(is_control_name(word) for word in re.findall(IDENT, text))


def split_comment(line):
    index = line.find("//")
    if index < 0:
        return line, ""
    return line[:index], line[index:]


def depth_map(text):
    """Nesting depth of parentheses and brackets before each character."""
    depth, levels = 0, []
    for char in text:
        if char in ")]}":
            depth -= 1
        levels.append(depth)
        if char in "([{":
            depth += 1
    return levels


def find_assignment(code):
    """Index and length of the assignment operator at nesting depth 0, or None."""
    levels = depth_map(code)
    for index, char in enumerate(code):
        if levels[index] != 0 or char != "=":
            continue
        before = code[index - 1] if index > 0 else ""
        after = code[index + 1] if index + 1 < len(code) else ""
        if after == "=" or before in "=!>":
            continue
        if before == "<":
            return index - 1, 2
        return index, 1
    return None


def condition_span(code):
    """Span of the condition of an if on this line, up to its closing parenthesis."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end()
    depth = 1
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return start, index
    return start, len(code)


def literal_plus_one(text):
    match = re.fullmatch(r"(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)", text)
    if match:
        width, signed, base, digits = match.groups()
        radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        limit = 1 << int(width)
        value = value + 1 if value + 1 < limit else value - 1
        if value < 0:
            return None
        digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[radix]
        return f"{width}'{signed}{base}{digits}"
    if re.fullmatch(r"\d+", text):
        return str(int(text) + 1)
    return None


def mutate_region(code, start, end, operator, is_assignment):
    region = code[start:end]
    levels = depth_map(region)
    inside_brackets = []
    depth = 0
    for char in region:
        if char == "]":
            depth -= 1
        inside_brackets.append(depth > 0)
        if char == "[":
            depth += 1

    def replace(match_start, match_end, text):
        return code[: start + match_start] + text + code[start + match_end:]

    if operator == "invert-condition":
        if not is_assignment:
            closed = end < len(code) and code[end] == ")"
            return replace(0, len(region), "!(" + region + ")") if closed and region.strip() else None
        question = [i for i, c in enumerate(region) if c == "?" and levels[i] == 0]
        if question:
            condition = region[: question[0]]
            stripped = condition.strip()
            lead = condition[: len(condition) - len(condition.lstrip())]
            return replace(0, question[0], lead + "!(" + stripped + ") ")
        return None

    if operator == "swap-eq-ne":
        for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", region):
            new = "!=" if match.group(1) == "==" else "=="
            return replace(match.start(), match.end(), new)
        return None

    if operator == "swap-lt-le":
        for match in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", region):
            if inside_brackets[match.start()]:
                continue
            new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
            return replace(match.start(), match.end(), new)
        return None

    if operator == "off-by-one":
        pattern = r"(?<![\w'$.])(\d+'[sS]?[dDhHbB][0-9a-fA-F_]+|\d+)(?![\w'])"
        for match in re.finditer(pattern, region):
            if inside_brackets[match.start()]:
                continue
            new = literal_plus_one(match.group(1))
            if new is not None and new != match.group(1):
                return replace(match.start(), match.end(), new)
        return None

    if operator == "swap-and-or":
        for match in re.finditer(r"&&|\|\||(?<![&|^~])[&|](?![&|=>])", region):
            new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group(0)]
            return replace(match.start(), match.end(), new)
        return None

    if operator == "drop-and-term":
        for match in re.finditer(r"\s*&&", region):
            term_depth = levels[match.start()]
            index = match.end()
            while index < len(region):
                if levels[index] < term_depth:
                    break
                if levels[index] == term_depth:
                    rest = region[index:]
                    if rest.startswith(("&&", "||")) or region[index] in "?:;,":
                        break
                index += 1
            dropped = region[match.end():index]
            balanced = dropped.count("(") == dropped.count(")") and dropped.count("[") == dropped.count("]")
            if dropped.strip() and balanced:
                return replace(match.start(), index, "")
        return None

    if operator in ("stuck-0", "stuck-1"):
        if not is_assignment or not region.rstrip().endswith(";"):
            return None
        body = region.rstrip()[:-1]
        value = "'0" if operator == "stuck-0" else "'1"
        # a named constant may already be all zeros or ones
        if body.strip() in (value, "1'b" + value[1]) or re.fullmatch(r"[A-Z]\w*", body.strip()):
            return None
        lead = body[: len(body) - len(body.lstrip())] or " "
        return replace(0, len(body), lead + value)

    if operator == "swap-sub-operands":
        pattern = rf"(?<![\w\]).])({OPERAND})(\s*-\s*)({OPERAND})(?![\w\[(])"
        for match in re.finditer(pattern, region):
            if inside_brackets[match.start()]:
                continue
            if region[: match.start()].rstrip().endswith(("*", "/", "-")):
                continue
            new = match.group(3) + match.group(2) + match.group(1)
            return replace(match.start(), match.end(), new)
        return None

    raise ValueError(operator)


def classify_file(path):
    """Yield (line number, text, class, [(operator, new text)]) for every mutable line."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")

    in_always = False
    always_depth = 0
    always_opened = False
    in_assign = False
    reset_depth = None
    fsm_case_depth = 0
    case_depth = 0

    in_function = False
    function_header = False

    for number, line in enumerate(lines, start=1):
        code, comment = split_comment(line)

        # a function body is drawn like a procedural block, from the line after its header
        if re.match(r"\s*function\b", code):
            in_function, function_header = True, ";" not in code
            continue
        if in_function:
            if function_header:
                function_header = ";" not in code
                continue
            if re.match(r"\s*endfunction\b", code):
                in_function = False
                continue
            candidate = None
            if not re.match(r"\s*(for|while|repeat)\b", code):
                span = condition_span(code)
                assignment = find_assignment(code)
                if span is not None:
                    control = mentions_control(code[span[0]:span[1]])
                    candidate = (span[0], span[1], "control" if control else "data", False)
                elif assignment is not None:
                    target = re.findall(IDENT + r"(?:\[[^\]]*\])*", code[: assignment[0]])
                    if target:
                        candidate = (assignment[0] + assignment[1], len(code.rstrip()),
                                     "control" if is_control_name(target[-1]) else "data", True)
            if candidate is not None:
                start, end, kind, is_assignment = candidate
                faults = []
                for operator in OPERATORS:
                    new_code = mutate_region(code, start, end, operator, is_assignment)
                    if new_code is not None and new_code != code:
                        faults.append((operator, new_code + comment))
                if faults:
                    yield number, line, kind, faults
            continue

        starts_always = bool(re.match(r"\s*always_(ff|comb)\b", code))
        starts_assign = bool(re.match(r"\s*assign\b", code))
        candidate = None

        if starts_always:
            in_always, always_depth, always_opened = True, 0, False
            reset_depth = None

        if in_always:
            case_match = re.search(r"\bcase[zx]?\s*\((.*)\)", code)
            if case_match:
                case_depth += 1
                if fsm_case_depth == 0 and any(
                    "state" in word.lower().split("_") for word in re.findall(IDENT, case_match.group(1))
                ):
                    fsm_case_depth = case_depth
            in_fsm = fsm_case_depth > 0

            # reset values are skipped, because most faults on them are equivalent
            if reset_depth is not None and re.match(r"\s*end\b", code) and always_depth == reset_depth:
                reset_depth = None
            if "rst_ni" in code and re.search(r"\bif\b", code):
                reset_depth = always_depth + 1
            skip = (reset_depth is not None or "rst_ni" in code or starts_always
                    or re.match(r"\s*(for|while|repeat)\b", code))
            if not skip:
                span = condition_span(code)
                assignment = find_assignment(code)
                if span is not None:
                    control = in_fsm or mentions_control(code[span[0]:span[1]])
                    candidate = (span[0], span[1], "control" if control else "data", False)
                elif assignment is not None:
                    target = re.findall(IDENT + r"(?:\[[^\]]*\])*", code[: assignment[0]])
                    if target:
                        control = in_fsm or is_control_name(target[-1])
                        end = len(code.rstrip())
                        candidate = (assignment[0] + assignment[1], end,
                                     "control" if control else "data", True)

            if re.search(r"\bendcase\b", code):
                if fsm_case_depth == case_depth:
                    fsm_case_depth = 0
                case_depth = max(case_depth - 1, 0)

            opened = len(re.findall(r"\bbegin\b", code))
            closed = len(re.findall(r"\bend\b", code))
            always_depth += opened - closed
            always_opened = always_opened or opened > 0
            if (always_opened and always_depth <= 0) or (not always_opened and ";" in code):
                in_always = False
                fsm_case_depth = case_depth = 0

        elif starts_assign or in_assign:
            if starts_assign:
                assignment = find_assignment(code)
                if assignment is not None:
                    target = re.findall(IDENT + r"(?:\[[^\]]*\])*", code[: assignment[0]])
                    control = bool(target) and is_control_name(target[-1])
                    candidate = (assignment[0] + assignment[1], len(code.rstrip()),
                                 "control" if control else "data", True)
            in_assign = ";" not in code

        if candidate is None:
            continue
        start, end, kind, is_assignment = candidate
        faults = []
        for operator in OPERATORS:
            new_code = mutate_region(code, start, end, operator, is_assignment)
            if new_code is not None and new_code != code:
                faults.append((operator, new_code + comment))
        if faults:
            yield number, line, kind, faults


def changed_lines(path, revision):
    """Line numbers of path that were added or changed since revision."""
    result = subprocess.run(["git", "diff", "-U0", revision, "--", path],
                            capture_output=True, text=True, check=True)
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


def function_lines(path, name):
    """Line numbers of the body of the function called name in path."""
    lines, inside = set(), False
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            code = split_comment(line)[0]
            if re.match(r"\s*function\b.*\b" + re.escape(name) + r"\s*\(", code):
                inside = True
            elif inside and re.match(r"\s*endfunction\b", code):
                inside = False
            elif inside:
                lines.add(number)
    return lines


def line_ranges(text):
    """Line numbers of 'A-B,C-D'."""
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def random_source(label, directory):
    path = os.path.join(directory, hashlib.sha256(label.encode()).hexdigest()[:16])
    with open(path, "wb") as handle:
        for counter in range(2048):
            handle.write(hashlib.sha256(f"{label}/{counter}".encode()).digest())
    return path


def shuffle(items, label, directory):
    if not items:
        return []
    source = random_source(label, directory)
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="".join(f"{index}\n" for index in range(len(items))),
        capture_output=True, text=True, check=True,
    )
    return [items[int(value)] for value in result.stdout.split()]


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, encoding="utf-8", newline="") as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", metavar="UNIT:COUNT:TEST",
                        help="unit name (file prefix after kb_), rows to draw, make target of its test")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--sources", default="rtl/kb_{unit}*.sv",
                        help="file pattern of a unit's RTL, {unit} is replaced")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--since", metavar="REVISION",
                        help="draw only lines added or changed since this revision")
    parser.add_argument("--function", metavar="NAME", help="draw only lines of the function NAME")
    parser.add_argument("--lines", metavar="A-B,C-D", help="draw only lines in these ranges")
    parser.add_argument("--class", dest="kind", choices=("control", "data"),
                        help="draw every row from this class instead of half from each")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, append nothing")
    args = parser.parse_args()

    rows = read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    control_rows = sum(row["class"] == "control" for row in rows)
    data_rows = len(rows) - control_rows
    new_rows = []

    with tempfile.TemporaryDirectory() as scratch:
        for spec in args.units:
            try:
                unit, count, test = spec.split(":")
                count = int(count)
            except ValueError:
                sys.exit(f"draw: expected UNIT:COUNT:TEST, got {spec}")

            files = sorted(
                path for path in glob.glob(args.sources.format(unit=unit))
                if not os.path.basename(path).endswith("_pkg.sv")
            )
            if not files:
                sys.exit(f"draw: no RTL for unit {unit}")

            pools = {"control": [], "data": []}
            for path in files:
                fresh = changed_lines(path, args.since) if args.since else None
                inside = function_lines(path, args.function) if args.function else None
                chosen_lines = line_ranges(args.lines) if args.lines else None
                for number, text, kind, faults in classify_file(path):
                    if fresh is not None and number not in fresh:
                        continue
                    if inside is not None and number not in inside:
                        continue
                    if chosen_lines is not None and number not in chosen_lines:
                        continue
                    if (path, number) not in taken:
                        pools[kind].append((path, number, text, faults))

            # an odd count gives its extra row to the class that has fewer rows so far
            wanted = {"control": count // 2, "data": count // 2}
            if count % 2:
                wanted["control" if control_rows <= data_rows else "data"] += 1
            if args.kind:
                wanted = {"control": 0, "data": 0}
                wanted[args.kind] = count
            for kind in ("control", "data"):
                if len(pools[kind]) < wanted[kind]:
                    sys.exit(f"draw: unit {unit} has {len(pools[kind])} {kind} lines, "
                             f"{wanted[kind]} wanted")

            for kind in ("control", "data"):
                drawn = shuffle(pools[kind], f"{args.seed}/{unit}/{kind}", scratch)
                for path, number, text, faults in drawn[: wanted[kind]]:
                    row_id = f"M{next_id:03d}"
                    # stuck-at counts once among the operators, then picks its value
                    families = sorted({family(operator) for operator, _ in faults},
                                      key=FAMILIES.index)
                    chosen = shuffle(families, f"{args.seed}/{row_id}", scratch)[0]
                    variants = [fault for fault in faults if family(fault[0]) == chosen]
                    operator, new_text = shuffle(variants, f"{args.seed}/{row_id}/value", scratch)[0]
                    new_rows.append({
                        "id": row_id, "unit": unit, "file": path, "line": number,
                        "class": kind, "operator": operator,
                        "old": text, "new": new_text, "test": test,
                    })
                    next_id += 1
                    taken.add((path, number))
                if kind == "control":
                    control_rows += wanted[kind]
                else:
                    data_rows += wanted[kind]

    if args.dry_run:
        writer = csv.DictWriter(sys.stdout, fieldnames=COLUMNS)
        writer.writerows(new_rows)
        return

    exists = os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8", newline="") as handle:
        if not exists:
            handle.write("\n".join(TABLE_HEADER) + "\n")
            csv.writer(handle, lineterminator="\n").writerow(COLUMNS)
        csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n").writerows(new_rows)
    for row in new_rows:
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['class']} {row['operator']}")


if __name__ == "__main__":
    main()
