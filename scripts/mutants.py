#!/usr/bin/env python3
"""Draw and run the mutant table, dv/mutants/table.tsv."""

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "waiver"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that run applies to a copy of the tree;",
    "# the named test must fail on it. Rows are only appended, by draw. A row whose waiver starts",
    "# with 'no fault:' changes no design logic; it is kept, not run and not counted.",
    "# enabled: ",
]
# A waiver that starts with this marks a row whose drawn fault changes no design logic. It
# stays in the table, is not run and does not count towards the faults.
NO_FAULT = "no fault:"
MIN_FAULTS = 30
MAX_WAIVED = 2
CONTROL_WORDS = {"valid", "ready", "count", "ptr", "prio", "grant", "req", "rst", "sync", "push",
                 "pop", "load", "found", "en", "we", "re", "any"}
SKIP_LINE = re.compile(
    r"^\s*(//|`|module|endmodule|input|output|import|localparam|parameter|logic|for |end|begin"
    r"|always|initial|case|default|\)|\.|atr_)")

# Fixed operator list, tried in this order on every drawn line
OPERATORS = [
    ("invert_condition", re.compile(r"\bif \((.*)\) begin"), lambda m: f"if (!({m.group(1)})) begin"),
    ("and_to_or", re.compile(r"&&"), lambda m: "||"),
    ("or_to_and", re.compile(r"\|\|"), lambda m: "&&"),
    ("eq_to_ne", re.compile(r"=="), lambda m: "!="),
    ("ne_to_eq", re.compile(r"!="), lambda m: "=="),
    ("lt_to_le", re.compile(r" < "), lambda m: " <= "),
    ("gt_to_ge", re.compile(r" > "), lambda m: " >= "),
    ("off_by_one", re.compile(r"(?<!['\w])(\d+)(?![\w'])"), lambda m: str(int(m.group(1)) + 1)),
    ("drop_term", re.compile(r"\+ ([\w'.\[\]]+)(?![\w(])"), lambda m: ""),
    # a bare constant on the right is an enum or parameter, which '0 cannot replace
    ("stuck_at_0", re.compile(r"(<?= )(?![A-Z]\w*;$)(.+);$"), lambda m: f"{m.group(1)}'0;"),
    ("stuck_at_1", re.compile(r"(<?= )(?![A-Z]\w*;$)(.+);$"), lambda m: f"{m.group(1)}'1;"),
]


ZERO = re.compile(r"^(\d*'[bdh]0+|'0|0)$")
ONES = re.compile(r"^'1$")


def changes_logic(name, text):
    """A stuck-at fault on a line that already assigns that constant changes nothing."""
    match = re.search(r"<?= (.+);$", text)
    value = match.group(1).strip() if match else ""
    if name == "stuck_at_0":
        return not ZERO.match(value)
    if name == "stuck_at_1":
        return not ONES.match(value)
    return True


def classify(text):
    """A condition, or an assignment to a control signal, is control logic.

    The signal is the last field of the target, and a control word must be a whole word of its
    name, so that cmd_push_data.gen is data and pf_we_o is control.
    """
    if re.search(r"\bif \(", text):
        return "control"
    target = re.split(r"<?=", text, maxsplit=1)[0]
    name = re.sub(r"\[[^\]]*\]", "", target).replace("assign ", "").strip().split(".")[-1]
    return "control" if CONTROL_WORDS & set(name.split("_")) else "datapath"


def dropped_lines():
    """Lines whose rows left the table because they did not build, never drawn again."""
    if not TABLE.exists():
        return set()
    return {tuple(text.split(":", 1)[1].strip().rsplit(":", 1))
            for text in TABLE.read_text().splitlines() if text.startswith("# dropped:")}


def read_table():
    enabled = []
    rows = []
    if not TABLE.exists():
        return enabled, rows
    for text in TABLE.read_text().splitlines():
        if text.startswith("# enabled:"):
            enabled = text.split(":", 1)[1].split()
        elif text.startswith("#") or not text.strip():
            continue
        elif text.startswith("id\t"):
            continue
        else:
            fields = text.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants: bad row in table: {text}")
            rows.append(dict(zip(COLUMNS, fields)))
    return enabled, rows


def shuf(items, count):
    """Pick count items with shuf and its fixed random source."""
    result = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes)"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(args):
    enabled, rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows} | dropped_lines()
    tests = dict(item.split("=") for item in args.test_map.split(",") if item)
    if len(args.unit) != len(args.glob):
        sys.exit("mutants: give one --glob for every --unit")
    units = {}
    for unit, glob in zip(args.unit, args.glob):
        for path in ROOT.glob(glob):
            units.setdefault(path.relative_to(ROOT).as_posix(), unit)
    candidates = []
    for rel in sorted(units):
        path = ROOT / rel
        if path.read_text().startswith("// Generated"):
            continue
        depth = 0  # open parentheses of an assertion macro, whose lines are no RTL
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "`ATR_" in text or depth > 0:
                depth = max(0, depth + text.count("(") - text.count(")"))
                continue
            if SKIP_LINE.match(text) or not text.strip():
                continue
            if (rel, str(number)) in taken:
                continue
            if not any(op[1].search(text) and op[1].sub(op[2], text, count=1) != text
                       and changes_logic(op[0], text) for op in OPERATORS):
                continue
            kind = classify(text)
            if args.cls and kind != args.cls:
                continue
            candidates.append(f"{rel}:{number}")
    picked = shuf(candidates, args.rows)

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    new_rows = []
    for item in picked:
        rel, number = item.rsplit(":", 1)
        text = (ROOT / rel).read_text().splitlines()[int(number) - 1]
        names = [op[0] for op in OPERATORS
                 if op[1].search(text) and op[1].sub(op[2], text, count=1) != text
                 and changes_logic(op[0], text)]
        name = shuf(names, 1)[0]
        _, pattern, replace = next(op for op in OPERATORS if op[0] == name)
        mutated = pattern.sub(replace, text, count=1)
        stem = Path(rel).stem.removeprefix("atr_")
        unit = units[rel]
        new_rows.append({
            "id": f"M{next_id:03d}", "unit": unit, "file": rel, "line": number,
            "old": text.strip(), "new": mutated.strip(), "operator": name,
            "class": classify(text),
            "test": tests.get(stem, f"{unit}_{stem}"), "waiver": "-"})
        next_id += 1

    if not TABLE.exists():
        TABLE.parent.mkdir(parents=True, exist_ok=True)
        TABLE.write_text("\n".join(HEADER) + "\n" + "\t".join(COLUMNS) + "\n")
    with TABLE.open("a") as table:
        for row in new_rows:
            table.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
            print(f"{row['id']} {row['file']}:{row['line']} {row['operator']}: {row['new']}")
    return 0


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(ROOT, dest, ignore=shutil.ignore_patterns(".git", "build"), symlinks=True)


def is_fault(row):
    return not row["waiver"].startswith(NO_FAULT)


def enabled_rows():
    enabled, rows = read_table()
    return rows, [row for row in rows if row["unit"] in enabled]


def status_of(tree, test):
    status = tree / "build" / test / "status"
    return status.read_text().strip() if status.exists() else "missing"


def list_rows(args):
    """One ID:TEST word for every enabled fault, for the Makefile."""
    _, active = enabled_rows()
    print(" ".join(f"{row['id']}:{row['test']}" for row in active if is_fault(row)))
    return 0


def apply_row(args):
    """Run one row's test on a copy of the tree with the fault applied.

    The Makefile runs the row's test in this tree first, which is the baseline: a kill means
    nothing on a test that fails anyway. The copy's make joins the caller's job server.
    """
    _, active = enabled_rows()
    row = next((row for row in active if row["id"] == args.id), None)
    if row is None:
        sys.exit(f"mutants: no enabled row {args.id}")
    WORK.mkdir(parents=True, exist_ok=True)
    verdict_file = WORK / f"{row['id']}.verdict"
    verdict_file.unlink(missing_ok=True)
    baseline = status_of(ROOT, row["test"])
    start = time.monotonic()
    if baseline != "pass":
        verdict = f"baseline {baseline}"
    else:
        verdict = run_row(row)
    verdict_file.write_text(verdict + "\n")
    print(f"mutant {row['id']} -> {row['test']}: {verdict} ({time.monotonic() - start:.0f} s)")
    return 0


def run_row(row):
    tree = WORK / row["id"]
    copy_tree(tree)
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved since the draw; take it only where its text is unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    # built plain even when the caller's make instruments its own tests for coverage
    subprocess.run(["make", "-s", "-C", str(tree), "COVERAGE=0", row["test"]],
                   capture_output=True, text=True, check=False)
    status = status_of(tree, row["test"])

    # keep the logs, drop the binaries
    for obj in (tree / "build").glob("*/obj"):
        shutil.rmtree(obj, ignore_errors=True)
    return {"fail": "killed", "noline": "killed", "pass": "survived", "build": "build error",
            "timeout": "time-out", "crash": "crashed"}.get(status, status)


def report(args):
    rows, active = enabled_rows()
    faults = [row for row in active if is_fault(row)]
    if not faults:
        print("mutants: no enabled rows")
        return 1

    killed = waived = equivalent = missed = 0
    for row in active:
        note = ""
        if not is_fault(row):
            print(f"{row['id']} {row['file']}:{row['line']}: not run ({row['waiver']})")
            continue
        # a verdict older than this run's baseline is left from an earlier run
        verdict_file = WORK / f"{row['id']}.verdict"
        baseline = ROOT / "build" / row["test"] / "status"
        verdict = "not run"
        if verdict_file.exists() and baseline.exists() and \
                verdict_file.stat().st_mtime >= baseline.stat().st_mtime:
            verdict = verdict_file.read_text().strip()
        if verdict == "killed":
            killed += 1
        elif row["waiver"].startswith("equivalent"):
            equivalent += 1
            note = f" ({row['waiver']})"
        elif row["waiver"] != "-":
            waived += 1
            note = f" (waived: {row['waiver']})"
        else:
            missed += 1
        print(f"{row['id']} {row['file']}:{row['line']} {row['operator']} -> {row['test']}: "
              f"{verdict}{note}")
    control = sum(row["class"] == "control" for row in faults)
    skipped = len(rows) - len(active)
    print(f"mutants: {len(faults)} faults ({control} in control logic), {killed} killed, "
          f"{missed} not killed, {equivalent} equivalent, {waived} waived, "
          f"{len(active) - len(faults)} rows that are no fault, "
          f"{skipped} rows of units not enabled")
    if len(faults) < MIN_FAULTS or 2 * control < MIN_FAULTS:
        print(f"mutants: fewer than {MIN_FAULTS} faults, or fewer than half of them in control "
              "logic")
        return 1
    return 1 if missed or waived > MAX_WAIVED else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--unit", required=True, action="append",
                   help="unit name, repeated with its --glob to draw over several units")
    d.add_argument("--glob", required=True, action="append",
                   help="RTL files of the unit, relative to the root")
    d.add_argument("--rows", type=int, required=True)
    d.add_argument("--class", dest="cls", choices=["control", "datapath"])
    d.add_argument("--test-map", default="", help="file stem=test, comma separated")
    sub.add_parser("list")
    a = sub.add_parser("apply")
    a.add_argument("id")
    sub.add_parser("report")
    args = parser.parse_args()
    return {"draw": draw, "list": list_rows, "apply": apply_row, "report": report}[args.command](
        args)


if __name__ == "__main__":
    sys.exit(main())
