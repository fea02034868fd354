#!/usr/bin/env python3
"""Give files that a generator rewrote with unchanged content their earlier modification time.

Verilator writes every output file on each run, so a one-line change in the RTL would
recompile the whole model. Run "save DIR" before the generator and "restore DIR" after it.
"""

import hashlib
import json
import os
import sys

SUFFIXES = (".cpp", ".h", ".mk")
RECORD = ".keep_times.json"


def digest(path):
    with open(path, "rb") as handle:
        return hashlib.sha1(handle.read()).hexdigest()


def generated(folder):
    return [name for name in os.listdir(folder) if name.endswith(SUFFIXES)]


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("save", "restore"):
        print("usage: keep_times.py save|restore DIR")
        return 2
    action, folder = sys.argv[1:]
    record = os.path.join(folder, RECORD)
    if action == "save":
        if not os.path.isdir(folder):
            return 0
        state = {name: [digest(os.path.join(folder, name)), os.stat(os.path.join(folder, name)).st_mtime_ns]
                 for name in generated(folder)}
        with open(record, "w", encoding="utf-8") as handle:
            json.dump(state, handle)
        return 0
    if not os.path.exists(record):
        return 0
    with open(record, encoding="utf-8") as handle:
        state = json.load(handle)
    for name in generated(folder):
        path = os.path.join(folder, name)
        if name in state and digest(path) == state[name][0]:
            os.utime(path, ns=(state[name][1], state[name][1]))
    os.remove(record)
    return 0


if __name__ == "__main__":
    sys.exit(main())
