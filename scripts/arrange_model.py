#!/usr/bin/env python3
"""Arrange the C++ of a Verilated model for a parallel build of few long files."""

import re
import sys
from pathlib import Path

LONG_LINES = 5000
INITIAL = re.compile(r"^(VlCoroutine|void) \w*___eval_initial__\w*\(.*\{$")
FUNCTION = re.compile(r"^[A-Za-z].*\)( const)? \{$")
CLASS_LIST = re.compile(r"^(VM_CLASSES_(FAST|SLOW)) \+= \\$")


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
    text = classes.read_text().splitlines()

    # class lists, with the lines they take
    lists = {}
    current = None
    for number, line in enumerate(text):
        match = CLASS_LIST.match(line)
        if match:
            current = match.group(1)
            lists.setdefault(current, []).append((number, None))
        elif current and line.startswith("  "):
            lists[current].append((number, line.strip().rstrip("\\").strip()))
        else:
            current = None

    # Long initial functions move out first. Then each list is sorted by file size, largest
    # first, so that make starts the longest compiles while the short ones fill the other jobs.
    rewritten = {}
    for group, entries in lists.items():
        stems = [stem for _, stem in entries if stem]
        for stem in list(stems):
            if "__Initial" not in stem:
                stems += split(obj / f"{stem}.cpp")
        stems.sort(key=lambda s: -(obj / f"{s}.cpp").stat().st_size)
        for number, _ in entries:
            rewritten[number] = []
        rewritten[entries[0][0]] = [f"{group} += \\"] + [f"  {s} \\" for s in stems] + [""]
    out = []
    for number, line in enumerate(text):
        out += rewritten.get(number, [line])
    classes.write_text("\n".join(out) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
