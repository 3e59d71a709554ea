#!/usr/bin/env python3
"""Apply each deliberate fault of dv/planted.tsv to a copy of the tree and require its test to
stop on the named assertion."""

import argparse
import csv
import glob
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants  # noqa: E402

TABLE = "dv/planted.tsv"
FAILED = re.compile(r"^(\[[^\]]*\])?.*?Assertion failed in (\S+?):", re.MULTILINE)


def read_rows():
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def first_failure(texts):
    """Name of the first assertion to fail, with its time and instance."""
    for text in texts:
        match = FAILED.search(text)
        if match:
            return match.group(2).rsplit(".", 1)[-1], f"{match.group(2)} {match.group(1) or ''}".strip()
    return "", ""


def run_one(number, row, build, timeout, jobs):
    copy = os.path.abspath(os.path.join(build, f"p{number}"))
    mutants.copy_tree(copy)
    if not mutants.apply_row(row, copy):
        return "line-gone", "", ""
    log = os.path.join(build, f"p{number}.log")
    try:
        with open(log, "w") as handle:
            result = subprocess.run(
                ["make", "-C", copy, f"BUILD={copy}/build", f"JOBS={jobs}", row["test"]],
                stdout=handle,
                stderr=subprocess.STDOUT,
                timeout=timeout,
            )
    except subprocess.TimeoutExpired:
        return "timeout", "", ""

    # The top-level targets keep the simulator output in a log of their own
    texts = [open(log, errors="replace").read()]
    for name in sorted(glob.glob(os.path.join(copy, "build", "**", "*.log"), recursive=True)):
        with open(name, errors="replace") as handle:
            texts.append(handle.read())
    first, where = first_failure(texts)
    if result.returncode == 0:
        return "passed", first, where
    if first != row["assertion"]:
        return "other", first, where
    shutil.rmtree(copy, ignore_errors=True)
    return "fired", first, where


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/planted")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--rows", default="", help="row numbers to run, from 1, comma separated")
    args = parser.parse_args()
    wanted = {int(number) for number in args.rows.split(",") if number}

    os.makedirs(args.build, exist_ok=True)
    passed = 0
    failed = 0
    for number, row in enumerate(read_rows(), 1):
        if wanted and number not in wanted:
            continue
        outcome, first, where = run_one(number, row, args.build, args.timeout, args.jobs)
        seen = f", first assertion to fail {where}" if where else ""
        print(f"planted {number} {row['file']}:{row['line']} {row['assertion']} in {row['test']}: "
              f"{outcome}{seen}", flush=True)
        if outcome == "fired":
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
