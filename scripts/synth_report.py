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
set reg_starts [all_registers -clock_pins]
set reg_ends [all_registers -data_pins]
set gate_ends {}
foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"] {
  lappend gate_ends [get_pins [get_full_name $cell]/ENA]
}

# Units inside a wrapper instance (REPORT_SPLIT) are reported one by one
# A flop that synthesis named itself (_123_/D) has no instance path and belongs to the top.
proc unit_of {name} {
  regsub {/[^/]*$} $name {} name
  if {![regexp {^\\?([A-Za-z_][A-Za-z0-9_]*)[./](.*)$} $name -> unit rest]} { return "top" }
  if {[lsearch -exact $::env(REPORT_SPLIT) $unit] >= 0
      && [regexp {^([A-Za-z_][A-Za-z0-9_]*)[./]} $rest -> inner]} {
    return "$unit.$inner"
  }
  return $unit
}

set ends [dict create]
foreach pin [concat $reg_ends $gate_ends] {
  dict lappend ends [unit_of [get_full_name $pin]] $pin
}
dict set ends ports [all_outputs]

proc worst {label from to} {
  puts "SECTION $label"
  report_checks -path_delay max -from $from -to $to -format full -digits 1 -group_path_count 1
  puts "END $label"
}

worst "all" [concat $reg_starts $data_inputs] [concat $reg_ends $gate_ends [all_outputs]]
worst "reg2reg" $reg_starts [concat $reg_ends $gate_ends]
foreach unit [lsort [dict keys $ends]] {
  worst "unit $unit" [concat $reg_starts $data_inputs] [dict get $ends $unit]
}
"""

LIBERTY_CELL = re.compile(r'cell\s*\(\s*"?([^")\s]+)"?\s*\)')
LIBERTY_KIND = re.compile(r"(ff|ff_bank|latch|latch_bank|statetable)\s*\(")
LIBERTY_GROUPS = {"ff": "flops", "ff_bank": "flops", "latch": "latches", "latch_bank": "latches",
                  "statetable": "state table"}
MACRO = re.compile(r"^fake(ram|regfile)")


def fail(message):
    print(f"synth-report: {message}")
    sys.exit(1)


def one_file(pattern):
    found = glob.glob(pattern)
    if len(found) != 1:
        fail(f"expected one file for {pattern}, found {len(found)}")
    return found[0]


def read_stat(path):
    """Cell types and area of the whole design, from the stat report of the flow."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    # A hierarchical netlist ends with the totals of the design hierarchy section
    start = [index for index, line in enumerate(lines) if line.startswith("=== design hierarchy ===")]
    if not start:
        start = [index for index, line in enumerate(lines) if line.startswith("=== ")]
        if len(start) != 1:
            fail(f"{path}: {len(start)} module sections and no design hierarchy section")
    section = lines[start[-1]:]
    cells = None
    area = None
    types = {}
    for line in section:
        text = line.strip()
        match = re.fullmatch(r"(\d+)\s+\S+\s+cells", text)
        if match:
            if cells is not None:
                fail(f"{path}: two cell totals in the last section")
            cells = int(match.group(1))
            continue
        match = re.fullmatch(r"(\d+)\s+(\S+)\s+([A-Za-z]\w*)", text)
        if match and cells is not None:
            float(match.group(2))
            types[match.group(3)] = types.get(match.group(3), 0) + int(match.group(1))
            continue
        match = re.fullmatch(r"Chip area for (?:top )?module '\\(\S+)': ([0-9.]+)", text)
        if match:
            area = float(match.group(2))
    if cells is None or area is None or not types:
        fail(f"{path}: no cell total, cell list or chip area in the last section")
    # Submodule instances are listed beside the cells in a hierarchical report
    leaf_cells = sum(count for name, count in types.items() if name.endswith("_ASAP7_75t_R") or MACRO.match(name))
    if leaf_cells != cells:
        unknown = sorted(name for name in types if not (name.endswith("_ASAP7_75t_R") or MACRO.match(name)))
        fail(f"{path}: cell list sums to {leaf_cells}, total is {cells}, unknown types {unknown}")
    return cells, area, types


def liberty_kinds(paths):
    """Sequential kind of every Liberty cell, from its function rather than its name."""
    kinds = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        name = None
        with opener(path, "rt", errors="replace") as handle:
            for line in handle:
                text = line.lstrip()
                cell = LIBERTY_CELL.match(text) if text.startswith("cell") else None
                if cell:
                    name = cell.group(1)
                    kinds[name] = None
                elif name is None:
                    continue
                elif text.startswith("clock_gating_integrated_cell"):
                    kinds[name] = "clock gates"
                elif kinds[name] is None and text.startswith(("ff", "latch", "statetable")):
                    group = LIBERTY_KIND.match(text)
                    if group:
                        kinds[name] = LIBERTY_GROUPS[group.group(1)]
        if name is None:
            fail(f"{path}: no cell group")
    return kinds


def parse_paths(text):
    """Worst path of each section of the STA output, over the path groups of both clocks."""
    sections = {}
    opened = re.findall(r"^SECTION (.+)$", text, re.M)
    if len(opened) != len(set(opened)):
        fail("a section of the timing report appears twice")
    for match in re.finditer(r"^SECTION (.+?)\n(.*?)^END \1$", text, re.M | re.S):
        label, body = match.group(1), match.group(2)
        if "No paths found." in body:
            sections[label] = None
            continue
        worst = None
        for block in re.split(r"^(?=Startpoint: )", body, flags=re.M)[1:]:
            start = re.search(r"^Startpoint: (.+)$", block, re.M)
            end = re.search(r"^Endpoint: (.+)$", block, re.M)
            slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$", block, re.M)
            if not (start and end and slack):
                fail(f"cannot parse the path report of section {label}")
            path = (float(slack.group(1)), start.group(1).strip(), end.group(1).strip())
            if worst is None or path[0] < worst[0]:
                worst = path
        if worst is None:
            fail(f"no path in section {label}")
        sections[label] = worst
    unclosed = sorted(set(opened) - set(sections))
    if unclosed or len(re.findall(r"^END ", text, re.M)) != len(opened):
        fail(f"unterminated sections in the timing report: {', '.join(unclosed) or 'stray END'}")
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
    leaf_types = [name for name in types if name.endswith("_ASAP7_75t_R") or MACRO.match(name)]
    unknown = sorted(name for name in leaf_types if name not in kinds)
    if unknown:
        fail(f"cell types without a Liberty cell: {unknown}")
    unclassified = sorted(name for name in leaf_types if kinds[name] == "state table")
    if unclassified:
        fail(f"sequential cell types that are neither flop, latch nor clock gate: {unclassified}")
    counts = {kind: sum(types[name] for name in leaf_types if kinds[name] == kind)
              for kind in ("flops", "latches", "clock gates")}
    macros = sum(n for name, n in types.items() if MACRO.match(name))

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
    unconstrained = []
    for label in sorted(label for label in paths if label.startswith("unit ")):
        if paths[label] is None:
            print(f"  {label[5:]:14s} no constrained path")
            unconstrained.append(label[5:])
            continue
        slack, start, end = paths[label]
        print(f"  {label[5:]:14s} {slack:8.1f}  {start} -> {end}")
    print(f"timing report {report}")
    if unconstrained:
        print(f"synth-report: no constrained path to the endpoints of {', '.join(unconstrained)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
