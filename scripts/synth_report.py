#!/usr/bin/env python3
import argparse
import glob
import gzip
import os
import re
import subprocess
import sys

# The reset has no buffer tree before placement, so paths start at register clock pins and at
# the data inputs only. Endpoints are register data pins, clock-gate enables and outputs.
STA_SCRIPT = r"""
foreach lib $::env(REPORT_LIBS) { read_liberty $lib }
read_verilog $::env(REPORT_NETLIST)
link_design $::env(REPORT_TOP)
read_sdc $::env(REPORT_SDC)

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} { lappend data_inputs $port }
}
set starts [concat [all_registers -clock_pins] $data_inputs]
set ends [all_registers -data_pins]
foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"] {
  lappend ends [get_pins [get_full_name $cell]/ENA]
}

# Units inside a wrapper instance (REPORT_SPLIT) are reported one by one
# A flop that synthesis named itself (_123_/D) has no instance path and belongs to the top.
proc unit_of {name} {
  regsub {/[^/]*$} $name {} name
  if {![regexp {^\\?([A-Za-z_][A-Za-z0-9_]*)[./](.*)$} $name -> unit rest]} { return "top" }
  if {$unit in $::env(REPORT_SPLIT) && [regexp {^([A-Za-z_][A-Za-z0-9_]*)[./]} $rest -> inner]} {
    return "$unit.$inner"
  }
  return $unit
}
set units [dict create ports [all_outputs]]
foreach pin $ends { dict lappend units [unit_of [get_full_name $pin]] $pin }

proc worst {label from to} {
  puts "SECTION $label"
  report_checks -path_delay max -from $from -to $to -format full -digits 1 -group_path_count 1
  puts "END $label"
}
worst "all" $starts [concat $ends [all_outputs]]
worst "reg2reg" [all_registers -clock_pins] $ends
foreach unit [lsort [dict keys $units]] { worst "unit $unit" $starts [dict get $units $unit] }
"""

LEAF = re.compile(r"^fake(ram|regfile)|_ASAP7_75t_R$")
KINDS = {"ff": "flops", "ff_bank": "flops", "latch": "latches", "latch_bank": "latches",
         "statetable": "state table"}


def fail(message):
    print(f"synth-report: {message}")
    sys.exit(1)


def one_file(pattern):
    found = glob.glob(pattern)
    if len(found) != 1:
        fail(f"expected one file for {pattern}, found {len(found)}")
    return found[0]


def read_stat(path):
    """Cell types and area of the whole design, from the last section of the flow's stat report."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    starts = [index for index, line in enumerate(lines) if line.startswith("=== design hierarchy ===")]
    if not starts:
        starts = [index for index, line in enumerate(lines) if line.startswith("=== ")]
        if len(starts) != 1:
            fail(f"{path}: {len(starts)} module sections and no design hierarchy section")
    cells, area, types = None, None, {}
    for text in (line.strip() for line in lines[starts[-1]:]):
        total = re.fullmatch(r"(\d+)\s+\S+\s+cells", text)
        row = re.fullmatch(r"(\d+)\s+[-+.0-9Ee]+\s+([A-Za-z]\w*)", text)
        chip = re.fullmatch(r"Chip area for (?:top )?module '\\(\S+)': ([0-9.]+)", text)
        if total and cells is not None:
            fail(f"{path}: two cell totals in the last section")
        elif total:
            cells = int(total.group(1))
        elif row and cells is not None:
            types[row.group(2)] = types.get(row.group(2), 0) + int(row.group(1))
        elif chip:
            area = float(chip.group(2))
    if cells is None or area is None or not types:
        fail(f"{path}: no cell total, cell list or chip area in the last section")
    # Submodule instances are listed beside the cells in a hierarchical report
    leaves = {name: count for name, count in types.items() if LEAF.search(name)}
    if sum(leaves.values()) != cells:
        fail(f"{path}: cell list sums to {sum(leaves.values())}, total is {cells}, "
             f"unknown types {sorted(set(types) - set(leaves))}")
    return cells, area, leaves


def liberty_kinds(paths):
    """Sequential kind of every Liberty cell, from its function rather than its name."""
    kinds = {}
    for path in paths:
        name = None
        with (gzip.open if path.endswith(".gz") else open)(path, "rt", errors="replace") as handle:
            for text in (line.lstrip() for line in handle):
                cell = re.match(r'cell\s*\(\s*"?([^")\s]+)"?\s*\)', text)
                group = re.match(r"(ff|ff_bank|latch|latch_bank|statetable)\s*\(", text)
                if cell:
                    name = cell.group(1)
                    kinds[name] = None
                elif name and text.startswith("clock_gating_integrated_cell"):
                    kinds[name] = "clock gates"
                elif name and group and kinds[name] is None:
                    kinds[name] = KINDS[group.group(1)]
        if name is None:
            fail(f"{path}: no cell group")
    return kinds


def parse_paths(text):
    """Worst path of each section of the STA output, over the path groups of both clocks."""
    sections = {}
    for match in re.finditer(r"^SECTION (.+?)\n(.*?)^END \1$", text, re.M | re.S):
        label, body = match.groups()
        paths = []
        for block in re.split(r"^(?=Startpoint: )", body, flags=re.M)[1:]:
            start = re.search(r"^Startpoint: (.+)$", block, re.M)
            end = re.search(r"^Endpoint: (.+)$", block, re.M)
            slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$", block, re.M)
            if not (start and end and slack):
                fail(f"cannot parse the path report of section {label}")
            paths.append((float(slack.group(1)), start.group(1).strip(), end.group(1).strip()))
        if not paths and "No paths found." not in body:
            fail(f"no path in section {label}")
        sections[label] = min(paths, key=lambda path: path[0]) if paths else None
    opened = re.findall(r"^SECTION (.+)$", text, re.M)
    if sorted(opened) != sorted(sections) or len(re.findall(r"^END ", text, re.M)) != len(opened):
        fail(f"repeated or unterminated sections in the timing report: {sorted(set(opened) - set(sections))}")
    if not sections.get("all") or not sections.get("reg2reg"):
        fail("the timing report has no overall or register-to-register path")
    return sections


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="WORK_HOME of the synthesis")
    parser.add_argument("--top", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--libs", required=True, help="Liberty files of the slow corner")
    parser.add_argument("--out", default="", help="folder for the timing report, else the reports folder")
    parser.add_argument("--split", default="u_core", help="wrapper instances reported by their units")
    parser.add_argument("--timeout", type=float, default=3600, help="seconds for the timing run")
    args = parser.parse_args()

    base = os.path.join(args.work, "{}", "asap7", "*", "base")
    netlist = one_file(os.path.join(base.format("results"), "1_2_yosys.v"))
    stat = one_file(os.path.join(base.format("reports"), "synth_stat.txt"))
    libs = args.libs.split()
    if not libs or not all(os.path.isfile(lib) for lib in libs):
        fail(f"missing Liberty files in '{args.libs}'")

    cells, area, types = read_stat(stat)
    kinds = liberty_kinds(libs)
    if set(types) - set(kinds):
        fail(f"cell types without a Liberty cell: {sorted(set(types) - set(kinds))}")
    if any(kinds[name] == "state table" for name in types):
        fail(f"sequential cell types that are neither flop, latch nor clock gate: "
             f"{sorted(name for name in types if kinds[name] == 'state table')}")
    counts = {kind: sum(n for name, n in types.items() if kinds[name] == kind)
              for kind in ("flops", "latches", "clock gates")}
    macros = sum(n for name, n in types.items() if name.startswith("fake"))

    folder = args.out or os.path.dirname(stat)
    os.makedirs(folder, exist_ok=True)
    script = os.path.join(folder, "synth_timing.tcl")
    report = os.path.join(folder, "synth_timing.txt")
    with open(script, "w") as handle:
        handle.write(STA_SCRIPT)
    env = dict(os.environ, REPORT_LIBS=" ".join(libs), REPORT_NETLIST=netlist, REPORT_TOP=args.top,
               REPORT_SDC=os.path.abspath(args.sdc), REPORT_SPLIT=args.split)
    with open(report, "w") as handle:
        try:
            result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", script], stdout=handle,
                                    stderr=subprocess.STDOUT, env=env, timeout=args.timeout)
        except OSError as error:
            fail(f"cannot run sta: {error}")
        except subprocess.TimeoutExpired:
            fail(f"sta did not finish within {args.timeout} s, see {report}")
    with open(report) as handle:
        text = handle.read()
    if result.returncode != 0 or re.search(r"^Error", text, re.M):
        fail(f"sta failed, see {report}")
    paths = parse_paths(text)

    print(f"netlist   {netlist}")
    print(f"cells     {cells}")
    print(f"flops     {counts['flops']}")
    print(f"latches   {counts['latches']}")
    print(f"clock gates {counts['clock gates']}")
    print(f"macros    {macros}")
    print(f"area      {area:.1f} um2")
    for label in ["all", "reg2reg"]:
        slack, start, end = paths[label]
        print(f"worst slack {label:8s} {slack:8.1f} ps  {start} -> {end}")
    print("worst path per unit (ps, slow corner, 575 MHz):")
    units = sorted(label[5:] for label in paths if label.startswith("unit "))
    for unit in units:
        if paths["unit " + unit]:
            slack, start, end = paths["unit " + unit]
            print(f"  {unit:14s} {slack:8.1f}  {start} -> {end}")
        else:
            print(f"  {unit:14s} no constrained path")
    print(f"timing report {report}")
    unconstrained = [unit for unit in units if not paths["unit " + unit]]
    if unconstrained:
        fail(f"no constrained path to the endpoints of {', '.join(unconstrained)}")


if __name__ == "__main__":
    main()
