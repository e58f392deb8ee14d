#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "sva" / "faults.tsv"
WORK = ROOT / "build" / "sva_faults"


def rows():
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def run_row(row):
    tree = WORK / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns(".git", "build"), symlinks=True)

    # The fault goes on the named line only while that line still holds the old text.
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))

    subprocess.run(["make", "-s", "-C", str(tree), row["test"]], capture_output=True, text=True,
                   check=False)
    status_file = tree / "build" / row["test"] / "status"
    status = status_file.read_text().strip() if status_file.exists() else "no status"
    log_file = tree / "build" / row["test"] / "run.log"
    log = log_file.read_text(errors="replace") if log_file.exists() else ""
    for obj in (tree / "build").glob("*/obj"):
        shutil.rmtree(obj, ignore_errors=True)

    pattern = re.compile(r"Assertion failed in \S*" + re.escape(row["assertion"]) + r"\b")
    if status == "pass":
        return "not caught, the test passed"
    if pattern.search(log):
        return "caught"
    fired = re.findall(r"Assertion failed in (\S+)", log)
    return f"not caught, test {status}" + (f", first {fired[0]}" if fired else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="rows to run, all when none is given")
    args = parser.parse_args()
    WORK.mkdir(parents=True, exist_ok=True)
    failed = 0
    for row in rows():
        if args.ids and row["id"] not in args.ids:
            continue
        verdict = run_row(row)
        (WORK / f"{row['id']}.verdict").write_text(verdict + "\n")
        print(f"{row['id']} {row['file']}:{row['line']} -> {row['test']} "
              f"{row['assertion']}: {verdict}")
        failed += verdict != "caught"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
