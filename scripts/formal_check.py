#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys


def task_options(sby_file, task):
    """Options of one task from the [options] section, with task-tagged lines applied."""
    options = {}
    section = None
    for raw in pathlib.Path(sby_file).read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
            continue
        if section not in ("options", "engines"):
            continue
        match = re.match(r"^([\w ]+):\s*(.*)$", line)
        if match:
            if task not in match.group(1).split():
                continue
            line = match.group(2)
        if section == "engines":
            options.setdefault("engine", line)
            continue
        key, _, value = line.partition(" ")
        options[key] = value.strip()
    return options


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("sby_file")
    parser.add_argument("task")
    parser.add_argument("workdir")
    parser.add_argument("name")
    parser.add_argument("--fails", nargs=2, metavar=("ASSERTION", "STEP"),
                        help="the task must fail on this assertion in this step")
    args = parser.parse_args()

    options = task_options(args.sby_file, args.task)
    mode = options.get("mode", "?")
    depth = options.get("depth", "?")
    if mode == "prove" and options.get("engine", "").startswith("abc pdr"):
        kind = "unbounded (pdr)"
    elif mode == "prove":
        kind = f"k-induction, depth {depth}"
    else:
        kind = f"bounded, depth {depth}"
    expect = options.get("expect", "pass").lower()

    workdir = pathlib.Path(args.workdir)
    status_file = workdir / "status"
    log_file = workdir / "logfile.txt"
    problems = []
    status = "NONE"
    log = ""
    if status_file.exists() and status_file.read_text().split():
        status = status_file.read_text().split()[0]
    else:
        problems.append("no status")
    if log_file.exists():
        log = log_file.read_text(errors="replace")
    else:
        problems.append("no log")

    seconds = "?"
    match = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log)
    if match:
        seconds = match.group(1)

    # Failed assertions as the summary lists them, with their steps
    failed = re.findall(r"summary:\s+failed assertion (\S+) at .*? step (\d+)", log)

    if args.fails:
        assertion, step = args.fails
        if expect != "fail":
            problems.append("the task file does not expect it to fail")
        if status != "FAIL":
            seen = "" if status == "NONE" else f"status {status}, "
            problems.append(f"{seen}a failure of {assertion} in step {step} expected")
        elif not failed:
            problems.append("no failed assertion in the summary")
        else:
            for name, seen in failed:
                if name.split(".")[-1] != assertion or seen != step:
                    problems.append(f"{name} failed in step {seen}, "
                                    f"{assertion} in step {step} expected")
        verdict = f"fails as expected, {assertion} in step {step}"
    else:
        if expect != "pass":
            problems.append(f"the task file expects {expect}")
        if status not in ("PASS", "NONE"):
            problems.append(f"status {status}")
            for name, seen in failed:
                problems.append(f"{name} failed in step {seen}")
        verdict = "pass"

    if problems:
        line = f"{args.name:<20} FAILED ({'; '.join(problems)}), {kind}, {seconds} s"
    else:
        line = f"{args.name:<20} {verdict}, {kind}, {seconds} s"
    (workdir.parent / f"{args.name}.result").write_text(line + "\n")
    print(line)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
