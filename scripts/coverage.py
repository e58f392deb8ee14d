#!/usr/bin/env python3
"""Line and branch coverage of the RTL by unit and the hits of every cover point, from the coverage
files of instrumented tests."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0
COVER_DIR = "dv/cover/"

# A unit is the file stem without its prefix, up to the first underscore, except the blocks of
# rtl/common, which form one unit.
def unit_of(path):
    if path.startswith("rtl/common/"):
        return "common"
    stem = Path(path).stem.removeprefix("atr_")
    return stem.split("_")[0]


def read_filelist(path, seen=None):
    """RTL files of a Verilator file list, nested lists included."""
    files = []
    seen = seen or set()
    words = Path(path).read_text().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            files += read_filelist(ROOT / words[index + 1], seen)
            index += 2
            continue
        if word.endswith((".sv", ".v")) and word not in seen:
            seen.add(word)
            files.append(word)
        index += 1
    return files


def read_points(path):
    """Points of one Verilator coverage file as (file, line, column, type, kind) -> count."""
    points = {}
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            if text.startswith("#") or not text.strip():
                continue
            raise ValueError(f"{path}: unparsed line: {text[:80]}")
        key, _, count = text[3:].rpartition("' ")
        fields = {}
        for item in key.split("\x01"):
            if "\x02" in item:
                name, value = item.split("\x02", 1)
                fields[name] = value
        try:
            point = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"],
                     fields.get("o", ""))
        except KeyError as error:
            raise ValueError(f"{path}: point without {error}: {text[:80]}") from None
        points[point] = points.get(point, 0) + int(count)
    return points


def read_exclusions(path):
    """Rules of the exclusion file: a text pattern, a function or a line range, with reasons."""
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 4 or not fields[3].strip():
            sys.exit(f"coverage: {path}:{number}: want KIND, WHERE, BUILDS and a reason, "
                     "separated by tabs")
        kind, where, builds, reason = fields
        builds = builds.split(",")
        if kind == "text":
            rules.append(("text", re.compile(where), builds, reason))
        elif kind == "function":
            file, _, name = where.partition(":")
            source = (ROOT / file).read_text().splitlines()
            start = next((i for i, text in enumerate(source, start=1)
                          if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text)), None)
            if start is None:
                sys.exit(f"coverage: {path}:{number}: no function {name} in {file}")
            end = next(i for i, text in enumerate(source, start=1)
                       if i > start and re.match(r"\s*endfunction\b", text))
            rules.append(("lines", (file, start, end), builds, reason))
        elif kind == "lines":
            file, _, span = where.partition(":")
            first, _, last = span.partition("-")
            rules.append(("lines", (file, int(first), int(last or first)), builds, reason))
        else:
            sys.exit(f"coverage: {path}:{number}: unknown kind {kind}")
    return rules


def excluded(rules, build, file, line, source):
    for kind, where, builds, reason in rules:
        if "all" not in builds and build not in builds:
            continue
        if kind == "text" and line <= len(source) and where.search(source[line - 1]):
            return reason
        if kind == "lines" and file == where[0] and where[1] <= line <= where[2]:
            return reason
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="all")
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--dir", required=True, help="build folder of the instrumented tests")
    parser.add_argument("--report", required=True)
    parser.add_argument("--covers", action="store_true",
                        help="judge the cover points over all the tests given, not the lines")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    problems = []
    notes = []
    known = set()
    known_file = ROOT / "dv" / "known_failures.txt"
    if known_file.exists():
        known = {text.split()[0] for text in known_file.read_text().splitlines()
                 if text.strip() and not text.startswith("#")}
    files = [f for f in read_filelist(ROOT / args.filelist) if not f.endswith("_pkg.sv")]
    rules = read_exclusions(ROOT / args.exclusions)

    # counts of a point seen under several hierarchies, images or tests add up
    merged = defaultdict(int)
    for test in args.tests:
        data = Path(args.dir) / test / "coverage.dat"
        status = Path(args.dir) / test / "status"
        state = status.read_text().strip() if status.exists() else "missing"
        # a known failure that ran to its end still counts, as its points were reached
        if state != "pass" and not (test in known and state == "fail"):
            problems.append(f"{test}: test {state}")
        if not data.exists():
            # a known failure that stops on its first error writes no coverage file
            if test in known and state == "fail":
                notes.append(f"{test}: known failure, no coverage file")
            else:
                problems.append(f"{test}: no coverage file {data}")
            continue
        try:
            points = read_points(data)
        except ValueError as error:
            problems.append(str(error))
            continue
        for point, count in points.items():
            merged[point] += count

    # cover properties of the design and of the test plan, merged over instances and tests
    covers = sorted((p for p in merged if p[3] == "user" and
                     (p[0] in files or p[0].startswith(COVER_DIR))), key=lambda p: (p[0], p[1]))
    never = [p for p in covers if merged[p] == 0]
    cover_lines = [f"  {p[4]:<28} {merged[p]:>10}  {p[0]}:{p[1]}" for p in covers]
    cover_lines.append(f"{len(covers)} cover points, {len(never)} never hit")
    if args.covers:
        if not any(p[0].startswith(COVER_DIR) for p in covers):
            problems.append(f"no cover point of {COVER_DIR} in any test")
        lines = [f"cover points over {len(args.tests)} tests"] + notes + cover_lines
        lines += [f"never hit: {p[4]} {p[0]}:{p[1]}" for p in never]
        if problems:
            lines += ["", "problems:"] + [f"  {text}" for text in problems]
        verdict = "fail" if never or problems else "pass"
        lines.append(f"cover points: {verdict} (target: every cover point hit)")
        Path(args.report).write_text("\n".join(lines) + "\n")
        print("\n".join(text for text in lines if not text.startswith("  ")))
        return 0 if verdict == "pass" else 1

    # per file, then per unit
    table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    misses = defaultdict(list)
    for file in files:
        source = (ROOT / file).read_text().splitlines()
        unit = unit_of(file)
        found = [p for p in merged if p[0] == file]
        if not found:
            problems.append(f"{file}: no coverage point in any test")
            continue
        for point in sorted(found, key=lambda p: (p[1], p[2])):
            _, line, _, kind, comment = point
            if kind not in ("line", "branch"):
                continue
            if excluded(rules, args.build, file, line, source):
                table[unit]["excluded"] += 1
                continue
            cell = table[unit][kind]
            cell[1] += 1
            if merged[point] > 0:
                cell[0] += 1
            else:
                misses[unit].append(f"{file}:{line} {kind} {comment}")

    lines = [f"coverage of the {args.build} build over {len(args.tests)} tests"] + notes + [
             f"{'unit':<10} {'lines':>15} {'branches':>15} {'excluded':>9}"]
    failed = False
    for unit in sorted(table):
        row = table[unit]
        cells = []
        for kind in ("line", "branch"):
            hit, total = row[kind]
            share = 100.0 * hit / total if total else 100.0
            if share < TARGET:
                failed = True
            cells.append(f"{hit:>6}/{total:<6}{share:5.1f}%" if total else f"{'none':>15}")
        lines.append(f"{unit:<10} {cells[0]:>15} {cells[1]:>15} {row['excluded']:>9}")
    # the cover points are judged over both builds' tests together (--covers)
    lines += ["", "cover points of this build's tests:"] + cover_lines + [""]
    for unit in sorted(misses):
        lines += [f"missed in {unit}:"] + [f"  {text}" for text in misses[unit]]
    if problems:
        lines += ["", "problems:"] + [f"  {text}" for text in problems]
    verdict = "fail" if failed or problems else "pass"
    lines.append(f"coverage {args.build}: {verdict} (target {TARGET:.0f}% of lines and of "
                 "branches in every unit)")

    Path(args.report).write_text("\n".join(lines) + "\n")
    summary = [text for text in lines if not text.startswith("  ") and
               not text.startswith("missed in")]
    print("\n".join(summary))
    return 0 if verdict == "pass" else 1


if __name__ == "__main__":
    sys.exit(main())
