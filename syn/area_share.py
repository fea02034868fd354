#!/usr/bin/env python3
"""Share of the sampler units in the standard-cell area of the block."""

import sys

SAMPLER_MODULES = ("kb_agen", "kb_gather", "kb_interp")
LIMIT = 0.15

# a share over the target exits with its own status, apart from a report that can't be read
EXIT_OVER = 3


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: area_share.py AREA_REPORT")
    sampler = 0.0
    total = None
    found = set()
    with open(sys.argv[1]) as report:
        next(report)
        for line in report:
            fields = line.split()
            if len(fields) < 4:
                continue
            # the glue row has a space in its instance name, so fields count from the right
            instance, module, standard = " ".join(fields[:-3]), fields[-3], float(fields[-2])
            if instance == "total":
                total = standard
            elif module in SAMPLER_MODULES:
                sampler += standard
                found.add(module)
    if total is None or total <= 0:
        sys.exit("area_share: the report has no total")
    missing = [module for module in SAMPLER_MODULES if module not in found]
    if missing:
        sys.exit("area_share: no instance of %s in the report" % ", ".join(missing))
    share = sampler / total
    over = share > LIMIT
    print("sampler units: %.1f of %.1f um2 standard-cell area, %.1f%%, %s the %.0f%% target"
          % (sampler, total, 100 * share, "over" if over else "within", 100 * LIMIT))
    if over:
        sys.exit(EXIT_OVER)


if __name__ == "__main__":
    main()
