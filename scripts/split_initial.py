#!/usr/bin/env python3
"""Move the long initial-block functions of a Verilated model into files of their own."""

import re
import sys
from pathlib import Path

LONG_LINES = 5000
INITIAL = re.compile(r"^(VlCoroutine|void) \w*___eval_initial__\w*\(.*\{$")
FUNCTION = re.compile(r"^[A-Za-z].*\)( const)? \{$")


def functions(lines):
    """Index ranges [start, end] of the functions defined at the top level of a file."""
    found = []
    start = None
    for number, text in enumerate(lines):
        if start is None and FUNCTION.match(text):
            start = number
        elif start is not None and text == "}":
            found.append((start, number))
            start = None
    return found


def split(source):
    """Write each long initial function of source to SOURCE__InitialN.cpp, return their stems.

    Every line outside a function (the include, declarations and their preprocessor guards)
    goes to the new file as well, so that it compiles on its own.
    """
    lines = source.read_text().split("\n")
    ranges = functions(lines)
    long_ranges = [(s, e) for s, e in ranges if INITIAL.match(lines[s]) and e - s > LONG_LINES]
    if not long_ranges:
        return []
    inside = set()
    for s, e in ranges:
        inside.update(range(s, e + 1))
    stems = []
    for index, (start, end) in enumerate(long_ranges):
        stem = f"{source.stem}__Initial{index}"
        text = [line for n, line in enumerate(lines) if n not in inside or start <= n <= end]
        (source.parent / f"{stem}.cpp").write_text("\n".join(text))
        stems.append(stem)
    moved = set()
    for s, e in long_ranges:
        moved.update(range(s, e + 1))
    source.write_text("\n".join(line for n, line in enumerate(lines) if n not in moved))
    return stems


def main():
    obj = Path(sys.argv[1])
    prefix = sys.argv[2]
    classes = obj / f"{prefix}_classes.mk"
    listed = {}
    current = None
    for text in classes.read_text().splitlines():
        match = re.match(r"^(VM_CLASSES_(FAST|SLOW)) \+= \\$", text)
        if match:
            current = match.group(1)
        elif current and text.startswith("  "):
            listed[text.strip().rstrip("\\").strip()] = current
        else:
            current = None
    added = []
    for stem, group in listed.items():
        for new in split(obj / f"{stem}.cpp"):
            added.append(f"{group} += {new}")
    if added:
        with classes.open("a") as out:
            out.write("\n".join(added) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
