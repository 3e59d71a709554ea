#!/usr/bin/env python3
"""Per-unit line and branch coverage and covergroup bins from a Verilator coverage data file."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

LINE_MIN = 90.0
BRANCH_MIN = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
KNOWN_TYPES = {"line", "branch", "toggle", "expr", "user", "covergroup"}


def fail(message):
    print(f"coverage: {message}", file=sys.stderr)
    sys.exit(1)


def in_scope(path):
    name = Path(path).name
    return (path.startswith("rtl/") and path.endswith(".sv")
            and not name.endswith(("_chk.sv", "_chk_pkg.sv", "_bind.sv"))
            and path != "rtl/pkg/atl_tables_pkg.sv")


def line_set(text, first):
    if not text:
        return {first}
    lines = set()
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path, root):
    points = []
    with open(path, encoding="latin-1") as data:
        header = data.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            fail(f"{path}: unknown header {header!r}")
        for number, raw in enumerate(data, start=2):
            match = POINT.match(raw.rstrip("\n"))
            if not match:
                fail(f"{path}:{number}: unparsed line {raw.strip()!r}")
            fields = {}
            for field in match.group(1).split("\x01"):
                if not field:
                    continue
                name, sep, value = field.partition("\x02")
                if not sep:
                    fail(f"{path}:{number}: unparsed field {field!r}")
                fields[name] = value
            kind = fields.get("t")
            if kind not in KNOWN_TYPES or "f" not in fields or "l" not in fields:
                fail(f"{path}:{number}: point without a known type, file or line")
            source = fields["f"]
            if source.startswith(root + "/"):
                source = source[len(root) + 1:]
            fields["f"] = source
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, raw in enumerate(table, start=1):
            text = raw.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            cells = text.split("\t")
            if cells == ["file", "lines", "reason"]:
                continue
            if len(cells) != 3 or not cells[2].strip():
                fail(f"{path}:{number}: expected file, line or range, and a reason")
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", cells[1].strip())
            if not match:
                fail(f"{path}:{number}: unparsed line range {cells[1]!r}")
            low = int(match.group(1))
            high = int(match.group(2) or low)
            rows.append({"file": cells[0].strip(), "low": low, "high": high, "used": 0,
                         "where": f"{path}:{number}"})
    return rows


def excluded(rows, source, line):
    for row in rows:
        if row["file"] == source and row["low"] <= line <= row["high"]:
            row["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True, help="report with every missed line and bin")
    args = parser.parse_args()

    for path in (args.data, args.exclusions):
        if not Path(path).is_file():
            fail(f"missing file {path}")
    root = str(Path.cwd())
    points = read_points(args.data, root)
    rows = read_exclusions(args.exclusions)

    # LINES AND BRANCHES
    # A line is hit when any block over it is hit in any instance, a branch when its arm is.
    line_count = defaultdict(int)
    branch_count = defaultdict(int)
    bins = defaultdict(int)
    bin_files = {}
    for fields, count in points:
        source = fields["f"]
        kind = fields["t"]
        if kind == "covergroup":
            key = (source, fields.get("h", ""))
            bins[key] += count
            bin_files[key] = source
            continue
        if not in_scope(source):
            continue
        first = int(fields["l"])
        if kind == "line":
            for line in line_set(fields.get("S", ""), first):
                line_count[(source, line)] = max(line_count[(source, line)], count)
        elif kind == "branch":
            key = (source, first, fields.get("n", ""), fields.get("o", ""))
            branch_count[key] += count

    units = defaultdict(lambda: {"lines": [0, 0], "branches": [0, 0], "excluded": 0,
                                 "missed": []})
    for (source, line), count in sorted(line_count.items()):
        unit = units[source.split("/")[1]]
        if excluded(rows, source, line):
            unit["excluded"] += 1
            continue
        unit["lines"][1] += 1
        if count:
            unit["lines"][0] += 1
        else:
            unit["missed"].append(f"{source}:{line} line")
    for (source, line, column, arm), count in sorted(branch_count.items()):
        unit = units[source.split("/")[1]]
        if excluded(rows, source, line):
            unit["excluded"] += 1
            continue
        unit["branches"][1] += 1
        if count:
            unit["branches"][0] += 1
        else:
            unit["missed"].append(f"{source}:{line}.{column} {arm} branch")

    if not units:
        fail(f"no design line in {args.data}")
    for row in rows:
        if not row["used"]:
            fail(f"{row['where']}: exclusion matches no coverage point")

    # REPORT
    report = []
    low_units = []
    report.append(f"{'unit':8} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>8}")
    for name in sorted(units):
        unit = units[name]
        line_hit, line_total = unit["lines"]
        branch_hit, branch_total = unit["branches"]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        below = line_pct < LINE_MIN or branch_pct < BRANCH_MIN
        if below:
            low_units.append(name)
        lines = f"{line_hit}/{line_total}"
        branches = f"{branch_hit}/{branch_total}"
        report.append(f"{name:8} {lines:>13} {line_pct:6.1f} {branches:>13} {branch_pct:6.1f} "
                      f"{unit['excluded']:>8}{'  BELOW' if below else ''}")

    # Folders whose code Verilator does not count, for example instances and assignments only
    for folder in sorted(Path("rtl").iterdir()):
        if folder.is_dir() and folder.name not in units and any(
                in_scope(str(path)) for path in folder.glob("*.sv")):
            report.append(f"{folder.name:8} {'no points':>13}")

    report.append("")
    report.append("covergroup bins")
    if not bins:
        fail(f"no covergroup bin in {args.data}")
    missed_bins = 0
    for (source, name), count in sorted(bins.items()):
        if not count:
            missed_bins += 1
        report.append(f"  {'hit   ' if count else 'MISSED'} {count:>9} {name} ({source})")
    report.append(f"{len(bins) - missed_bins} of {len(bins)} bins hit, {missed_bins} missed")

    details = ["missed lines and branches"]
    for name in sorted(units):
        details.extend(f"  {entry}" for entry in units[name]["missed"])

    print("\n".join(report))
    with open(args.out, "w", encoding="utf-8") as out:
        out.write("\n".join(report + [""] + details) + "\n")
    if low_units:
        print(f"below {LINE_MIN:.0f}% of lines or {BRANCH_MIN:.0f}% of branches: "
              f"{' '.join(low_units)} (missed points in {args.out})")
        sys.exit(1)
    print(f"every unit at or above {LINE_MIN:.0f}% of lines and {BRANCH_MIN:.0f}% of branches")


if __name__ == "__main__":
    main()
