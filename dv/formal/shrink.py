#!/usr/bin/env python3
"""Write a copy of a package with some constants made smaller for a proof."""

import sys
from pathlib import Path


def main():
    source, target, *changes = sys.argv[1:]
    text = Path(source).read_text()
    for change in changes:
        old, new = change.split("=>")
        if text.count(old) != 1:
            print(f"FAIL formal: '{old}' found {text.count(old)} times in {source}, expected once")
            return 1
        text = text.replace(old, new)
    Path(target).parent.mkdir(parents=True, exist_ok=True)
    Path(target).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
