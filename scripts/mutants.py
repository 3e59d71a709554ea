#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run them against their tests."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = "dv/mutants.tsv"
WAIVERS = "dv/mutant_waivers.tsv"
WAIVERS_MAX = 2
EQUIVALENT = "dv/mutant_equivalent.tsv"
ENABLED = "dv/mutant_units.txt"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "test", "old", "new"]

# Fixed operator list, tried in this order on a drawn line; the first that applies is used.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("xor-to-or", r"(?<=\s)\^(?=\s)", "|"),
    ("band-to-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bor-to-band", r"(?<=\s)\|(?=\s)", "&"),
    ("invert-assign", r"(?<=<= )(?=[A-Za-z_(][^;]*;\s*$)", "~"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|busy|done|start|req|ack|grant|full|empty|"
    r"last|lock|hold|abort|cancel|release|sealed|pending|fail|stop|en)\w*|_(valid|ready|busy|done|en)\b"
)
SKIP_LINE = re.compile(
    r"^\s*($|//|/\*|\*|`|import|package|endpackage|module|endmodule|input|output|inout|"
    r"parameter|localparam|typedef|logic|wire|reg|bit|int|genvar|function|endfunction|"
    r"task|endtask|assert|assume|cover|property|endproperty|bind|interface|modport)"
)


def unit_files(unit):
    folder = os.path.join("rtl", unit)
    names = sorted(
        os.path.join(folder, name)
        for name in os.listdir(folder)
        if name.endswith(".sv") and not name.endswith(("_chk.sv", "_chk_pkg.sv", "_bind.sv"))
    )
    return names


def seeded_stream(seed, path):
    with open(path, "wb") as handle:
        block = str(seed).encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)


def shuffled(lines, seed):
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "random")
        seeded_stream(seed, source)
        result = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input="\n".join(lines) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return [line for line in result.stdout.split("\n") if line]


def apply_operator(text):
    code = text.split("//", 1)[0]
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            return name, new + text[len(code):]
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def added_lines(path, base):
    """Line numbers of path that the tree adds or changes since the revision base."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    candidates = []
    for path in unit_files(args.unit):
        allowed = added_lines(path, args.since) if args.since else None
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if SKIP_LINE.match(text) or (path, str(number)) in taken:
                    continue
                if allowed is not None and number not in allowed:
                    continue
                if apply_operator(text.rstrip("\n")):
                    candidates.append(f"{path}:{number}")
    picked = {"control": 0, "data": 0}
    want = {"control": args.control, "data": args.count - args.control}
    for item in shuffled(candidates, args.seed):
        path, number = item.rsplit(":", 1)
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        kind = "control" if CONTROL_WORDS.search(text.split("//", 1)[0]) else "data"
        if picked[kind] >= want[kind]:
            continue
        operator, new = apply_operator(text)
        rows.append(
            {
                "id": str(next_id),
                "unit": args.unit,
                "file": path,
                "line": number,
                "kind": kind,
                "operator": operator,
                "test": args.test,
                "old": text.strip(),
                "new": new.strip(),
            }
        )
        next_id += 1
        picked[kind] += 1
        if sum(picked.values()) == args.count:
            break
    write_table(rows)
    print(f"drew {sum(picked.values())} rows for {args.unit}: {picked}")


def copy_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    files = subprocess.run(
        ["git", "ls-files", "--cached", "--others", "--exclude-standard"],
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    for name in files:
        if not os.path.isfile(name):
            continue
        target = os.path.join(destination, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)


# SRAM and register-file macros of the design, black boxes from their Liberty views
MACROS = ["fakeram_256x128", "fakeram7_128x64", "fakeregfile_64x64", "fakeregfile_128x64"]

EQY_READ = """{macro_libs}
read_slang --keep-hierarchy -f {file_list} --top atl_top
hierarchy -top atl_top
proc
hierarchy -top {module}
flatten
rename {module} unit
memory
opt_clean
"""


def absolute_list(tree, destination):
    with open(os.path.join(tree, "rtl/atl.f")) as handle:
        names = [line.strip() for line in handle if line.strip()]
    with open(destination, "w") as handle:
        handle.writelines(os.path.join(tree, name) + "\n" for name in names)


def prove_equivalent(row, proof, copy, jobs):
    """Run eqy on one module instance of the original tree against the mutated copy."""
    module = proof["module"]
    lib_dir = os.path.join(os.environ.get("FLOW_HOME", ""), "platforms/asap7/lib/NLDM")
    macro_libs = [os.path.join(lib_dir, f"{macro}.lib") for macro in MACROS]
    if not all(os.path.isfile(lib) for lib in macro_libs):
        return False
    macro_lib = "\n".join(f"read_liberty -lib {lib}" for lib in macro_libs)
    gold_list = os.path.join(copy, "gold.f")
    gate_list = os.path.join(copy, "gate.f")
    absolute_list(os.getcwd(), gold_list)
    absolute_list(copy, gate_list)
    config = os.path.join(copy, f"m{row['id']}.eqy")
    with open(config, "w") as handle:
        handle.write("[gold]\n" + EQY_READ.format(macro_libs=macro_lib, file_list=gold_list, module=module))
        handle.write("\n[gate]\n" + EQY_READ.format(macro_libs=macro_lib, file_list=gate_list, module=module))
        # The row's own eqy collect lines, separated by semicolons
        collect = [line.strip() for line in (proof.get("collect") or "").split(";") if line.strip()]
        if collect:
            handle.write("\n[collect unit]\n" + "\n".join(collect) + "\n")
        handle.write("\n[strategy simple]\nuse sat\ndepth 5\n")
    result = subprocess.run(
        ["eqy", "-f", "-j", str(jobs), "-d", os.path.join(copy, "eqy"), config],
        capture_output=True,
        text=True,
        env=dict(os.environ, TMPDIR="/tmp"),
    )
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def apply_row(row, copy):
    """Replace the row's old text by its new text in the copy. False when the line is gone."""
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above a row move its line; the nearest copy of the old text is the row's line
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return False
        number = min(matches, key=lambda match: abs(match - number))
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run_one(row, build_root, timeout, equivalent, jobs, variables):
    copy = os.path.join(build_root, f"m{row['id']}")
    copy_tree(copy)
    if not apply_row(row, copy):
        return "line-gone"
    # A mutant that does not elaborate is no kill. Synthesis and the equivalence proofs read
    # the design through slang, which refuses some faults that Verilator only warns about.
    for command in (
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module",
         "atl_top", "-f", "rtl/atl.f"],
        ["slang", "--top", "atl_top", "-f", "rtl/atl.f"],
    ):
        built = subprocess.run(command, cwd=copy, capture_output=True, text=True)
        if built.returncode != 0:
            return "no-build"
    build_dir = os.path.join(copy, "build")
    log = os.path.join(build_root, f"m{row['id']}.log")
    try:
        with open(log, "w") as handle:
            result = subprocess.run(
                ["make", "-C", copy, f"BUILD={build_dir}", *variables, row["test"]],
                stdout=handle,
                stderr=subprocess.STDOUT,
                timeout=timeout,
            )
    except subprocess.TimeoutExpired:
        return "timeout"
    if result.returncode != 0:
        shutil.rmtree(copy, ignore_errors=True)
        return "killed"
    if row["id"] in equivalent and prove_equivalent(row, equivalent[row["id"]], copy, jobs):
        shutil.rmtree(copy, ignore_errors=True)
        return "equivalent"
    return "survived"


def read_equivalent():
    equivalent = {}
    if os.path.exists(EQUIVALENT):
        with open(EQUIVALENT, newline="") as handle:
            equivalent = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}
    return equivalent


def enabled_rows():
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {line.strip() for line in handle if line.strip() and not line.startswith("#")}
    return [row for row in read_table() if row["unit"] in enabled]


# Rows with a proof or the core testbench take longest, so they start first
def cost(row, equivalent):
    return (row["id"] in equivalent) * 2 + (row["test"] == "test-core")


def list_rows(args):
    equivalent = read_equivalent()
    for row in sorted(enabled_rows(), key=lambda row: cost(row, equivalent), reverse=True):
        print(row["id"], row["test"])
    return 0


def run(args):
    waived = set()
    if os.path.exists(WAIVERS):
        with open(WAIVERS, newline="") as handle:
            waived = {row["id"] for row in csv.DictReader(handle, delimiter="\t")}
    if len(waived) > WAIVERS_MAX:
        print(f"mutant waivers: {len(waived)} rows in {WAIVERS}, at most {WAIVERS_MAX} allowed")
        print("0 passed, 1 failed")
        return 1
    equivalent = read_equivalent()
    rows = enabled_rows()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if not rows:
        print("no mutant rows for the enabled units")
        print("0 passed, 1 failed")
        return 1
    passed = 0
    failed = 0
    # The copies run make in their own folder, so a relative build path would point elsewhere
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        variables = ["COVERAGE=1"] if args.coverage else []
        futures = {row["id"]: pool.submit(run_one, row, args.build, args.timeout, equivalent, args.jobs,
                                          variables)
                   for row in sorted(rows, key=lambda row: cost(row, equivalent), reverse=True)}
        outcomes = [futures[row["id"]].result() for row in rows]
    for row, outcome in zip(rows, outcomes):
        good = outcome in ("killed", "equivalent") or (outcome == "survived" and row["id"] in waived)
        label = "waived" if outcome == "survived" and good else outcome
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {label}")
        if good:
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw")
    drawing.add_argument("--unit", required=True)
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--control", type=int, required=True)
    drawing.add_argument("--test", required=True)
    drawing.add_argument("--seed", type=int, default=1)
    drawing.add_argument("--since", default="", help="draw only lines added since this revision")
    running = commands.add_parser("run")
    running.add_argument("--build", default="build/mutants")
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--jobs", type=int, default=4)
    running.add_argument("--ids", default="")
    # The tests' own build flags, so that a compiler cache can reuse the objects of the tests
    running.add_argument("--coverage", action="store_true", help="build each row's test with COVERAGE=1")
    commands.add_parser("list", help="enabled rows and their tests, longest first")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "list":
        return list_rows(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
