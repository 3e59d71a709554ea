#!/usr/bin/env python3
import argparse
import glob
import gzip
import os
import re
import subprocess
import sys

# Before placement the reset has no buffer tree, so rst_n is left out of the start points.
STA_SCRIPT = r"""
foreach lib $::env(REPORT_LIBS) { read_liberty $lib }
read_verilog $::env(REPORT_NETLIST)
link_design $::env(REPORT_TOP)
read_sdc $::env(REPORT_SDC)

# STARTS AND ENDS
set starts [all_registers -clock_pins]
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} { lappend starts $port }
}
set ends [all_registers -data_pins]
foreach cell [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"] {
  lappend ends [get_pins [get_full_name $cell]/ENA]
}

# ENDS BY UNIT
# A flop that synthesis named itself (_123_/D) has no instance path and goes to the top.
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

# WORST PATHS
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


def need(condition, message):
    if not condition:
        fail(message)


def one_file(pattern):
    found = glob.glob(pattern)
    need(len(found) == 1, f"expected one file for {pattern}, found {len(found)}")
    return found[0]


def read_stat(path):
    with open(path) as handle:
        lines = handle.read().splitlines()
    hierarchy = [index for index, line in enumerate(lines) if line.startswith("=== design hierarchy ===")]
    modules = [index for index, line in enumerate(lines) if line.startswith("=== ")]
    need(hierarchy or len(modules) == 1,
         f"{path}: {len(modules)} module sections and no design hierarchy section")

    cells, area, types = None, None, {}
    for text in (line.strip() for line in lines[(hierarchy or modules)[-1]:]):
        total = re.fullmatch(r"(\d+)\s+\S+\s+cells", text)
        row = re.fullmatch(r"(\d+)\s+[-+.0-9Ee]+\s+([A-Za-z]\w*)", text)
        chip = re.fullmatch(r"Chip area for (?:top )?module '\\(\S+)': ([0-9.]+)", text)
        need(not (total and cells is not None), f"{path}: two cell totals in the last section")
        if total:
            cells = int(total[1])
        elif row and cells is not None:
            types[row[2]] = types.get(row[2], 0) + int(row[1])
        elif chip:
            area = float(chip[2])
    need(cells is not None and area is not None and types,
         f"{path}: no cell total, cell list or chip area in the last section")

    # Only library cells are kept, because a hierarchical report lists submodule instances too.
    leaves = {name: count for name, count in types.items() if LEAF.search(name)}
    need(sum(leaves.values()) == cells, f"{path}: cell list sums to {sum(leaves.values())}, "
         f"total is {cells}, unknown types {sorted(set(types) - set(leaves))}")
    return cells, area, leaves


def read_modules(path):
    """Leaf cell counts and area of each module section of a hierarchical statistics report."""
    with open(path) as handle:
        text = handle.read()
    modules = {}
    for name, body in re.findall(r"^=== (.+?) ===\n(.*?)(?=^=== |\Z)", text, re.M | re.S):
        if name == "design hierarchy":
            continue
        name = name.lstrip("\\")
        need(name not in modules, f"{path}: two sections for module {name}")
        cells, area, types = None, None, {}
        for line in (line.strip() for line in body.splitlines()):
            total = re.fullmatch(r"(\d+)\s+\S+\s+cells", line)
            row = re.fullmatch(r"(\d+)\s+[-+.0-9Ee]+\s+([A-Za-z]\w*)", line)
            chip = re.fullmatch(r"Chip area for module '\\?(\S+)': ([0-9.]+)", line)
            if total:
                need(cells is None, f"{path}: two cell totals for module {name}")
                cells = int(total[1])
            elif row and cells is not None and LEAF.search(row[2]):
                types[row[2]] = types.get(row[2], 0) + int(row[1])
            elif chip:
                need(chip[1] == name, f"{path}: area of {chip[1]} in the section of {name}")
                area = float(chip[2])
        need(area is not None, f"{path}: no chip area for module {name}")
        # A module of submodules alone has no cell lines, and the netlist must agree.
        need(cells is None or sum(types.values()) == cells,
             f"{path}: cell list of module {name} sums to {sum(types.values())}, total is {cells}")
        modules[name] = (area, types)
    need(modules, f"{path}: no module section")
    return modules


def read_netlist(path):
    """Instances of each module of the netlist, as (type, name) pairs."""
    name_pattern = r"(\\\S+|[A-Za-z_][\w$]*)"
    header = re.compile(rf"^module\s+{name_pattern}\s*\(")
    instance = re.compile(rf"^\s+{name_pattern}\s+{name_pattern}\s*\($")
    modules, current = {}, None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            opened = header.match(line)
            placed = instance.match(line)
            if opened:
                need(current is None, f"{path}:{number}: module inside module {current}")
                current = opened[1].lstrip("\\")
                need(current not in modules, f"{path}:{number}: module {current} defined twice")
                modules[current] = []
            elif line.startswith("endmodule"):
                need(current is not None, f"{path}:{number}: endmodule outside a module")
                current = None
            elif placed:
                need(current is not None, f"{path}:{number}: instance outside a module")
                modules[current].append((placed[1].lstrip("\\"), placed[2].lstrip("\\")))
    need(current is None and modules, f"{path}: unterminated module or no module")
    return modules


def instance_table(netlist, modules, instances, kinds, top):
    """Own and total cells, flops and area of every instance below the top, depth first."""
    need(set(modules) == set(instances), f"modules of the statistics {sorted(set(modules) - set(instances))} "
         f"and of the netlist {sorted(set(instances) - set(modules))} differ")
    own = {}
    for name, placed in instances.items():
        area, types = modules[name]
        counted = {}
        for kind, _ in placed:
            need(kind in instances or LEAF.search(kind), f"{netlist}: module {name} places {kind}, "
                 "which is neither a library cell nor a module of the netlist")
            if kind not in instances:
                counted[kind] = counted.get(kind, 0) + 1
        need(counted == types, f"cells of module {name} differ between the netlist and the statistics")
        flops = sum(count for kind, count in counted.items() if kinds[kind] == "flops")
        own[name] = (sum(counted.values()), flops, area)

    rows = []

    def walk(module, path, depth):
        need(depth <= len(instances), f"{netlist}: module {module} places itself")
        row = [path, module, *own[module], *own[module]]
        rows.append(row)
        for kind, name in instances[module]:
            if kind in instances:
                child = walk(kind, f"{path}.{name}" if path else name, depth + 1)
                for column in range(3):
                    row[5 + column] += child[5 + column]
        return row

    need(top in instances, f"{netlist}: no module {top}")
    walk(top, "", 0)
    return rows


def liberty_kinds(paths):
    kinds = {}
    for path in paths:
        name = None
        with (gzip.open if path.endswith(".gz") else open)(path, "rt", errors="replace") as handle:
            for text in (line.lstrip() for line in handle):
                cell = re.match(r'cell\s*\(\s*"?([^")\s]+)"?\s*\)', text)
                group = re.match(r"(ff|ff_bank|latch|latch_bank|statetable)\s*\(", text)
                if cell:
                    name = cell[1]
                    kinds[name] = None
                elif name and text.startswith("clock_gating_integrated_cell"):
                    kinds[name] = "clock gates"
                elif name and group and kinds[name] is None:
                    kinds[name] = KINDS[group[1]]
        need(name is not None, f"{path}: no cell group")
    return kinds


def parse_paths(text):
    sections = {}
    for label, body in re.findall(r"^SECTION (.+?)\n(.*?)^END \1$", text, re.M | re.S):
        paths = []
        for block in re.split(r"^(?=Startpoint: )", body, flags=re.M)[1:]:
            start = re.search(r"^Startpoint: (.+)$", block, re.M)
            end = re.search(r"^Endpoint: (.+)$", block, re.M)
            slack = re.search(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)$", block, re.M)
            need(start and end and slack, f"cannot parse the path report of section {label}")
            paths.append((float(slack[1]), start[1].strip(), end[1].strip()))
        need(paths or "No paths found." in body, f"no path in section {label}")
        sections[label] = min(paths, key=lambda path: path[0]) if paths else None
    opened = re.findall(r"^SECTION (.+)$", text, re.M)
    need(sorted(opened) == sorted(sections) and len(re.findall(r"^END ", text, re.M)) == len(opened),
         f"repeated or unterminated sections in the timing report: {sorted(set(opened) - set(sections))}")
    need(sections.get("all") and sections.get("reg2reg"),
         "the timing report has no overall or register-to-register path")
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
    netlist = one_file(os.path.join(args.work, "results", "asap7", "*", "base", "1_2_yosys.v"))
    stat = one_file(os.path.join(args.work, "reports", "asap7", "*", "base", "synth_stat.txt"))
    libs = args.libs.split()
    need(libs and all(os.path.isfile(lib) for lib in libs), f"missing Liberty files in '{args.libs}'")

    # CELL COUNTS
    cells, area, types = read_stat(stat)
    kinds = liberty_kinds(libs)
    unknown = sorted(set(types) - set(kinds))
    need(not unknown, f"cell types without a Liberty cell: {unknown}")
    need(all(kinds[name] != "state table" for name in types), "sequential cell types that are neither flop, "
         f"latch nor clock gate: {sorted(name for name in types if kinds[name] == 'state table')}")
    counts = {kind: sum(count for name, count in types.items() if kinds[name] == kind)
              for kind in ("flops", "latches", "clock gates")}
    macros = sum(count for name, count in types.items() if name.startswith("fake"))
    instances = read_netlist(netlist)
    rows = None
    if len(instances) > 1:
        rows = instance_table(netlist, read_modules(stat), instances, kinds, args.top)
        need(rows[0][5] == cells and rows[0][6] == counts["flops"] and abs(rows[0][7] - area) < 0.01,
             f"instance sums ({rows[0][5]} cells, {rows[0][6]} flops, {rows[0][7]:.2f} um2) differ from "
             f"the design totals ({cells} cells, {counts['flops']} flops, {area:.2f} um2)")

    # TIMING
    folder = args.out or os.path.dirname(stat)
    os.makedirs(folder, exist_ok=True)
    script, report = (os.path.join(folder, name) for name in ("synth_timing.tcl", "synth_timing.txt"))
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
    need(result.returncode == 0 and not re.search(r"^Error", text, re.M), f"sta failed, see {report}")
    paths = parse_paths(text)

    # SUMMARY
    for label, value in [("netlist", netlist), ("cells", cells), *counts.items(), ("macros", macros),
                         ("area", f"{area:.1f} um2")]:
        print(f"{label:9s} {value}")
    for label in ["all", "reg2reg"]:
        slack, start, end = paths[label]
        print(f"worst slack {label:8s} {slack:8.1f} ps  {start} -> {end}")
    print("worst path per unit (ps, slow corner, 575 MHz):")
    units = sorted(label[5:] for label in paths if label.startswith("unit "))
    for unit in units:
        worst = paths["unit " + unit]
        path = f"{worst[0]:8.1f}  {worst[1]} -> {worst[2]}" if worst else "no constrained path"
        print(f"  {unit:14s} {path}")
    if rows:
        print("cells, flops and area per instance, own logic and with submodules:")
        width = max(len(row[0]) for row in rows[1:]) if len(rows) > 1 else 4
        print(f"  {'instance':{width}s} {'cells':>8s} {'flops':>7s} {'um2':>9s}  "
              f"{'cells':>8s} {'flops':>7s} {'um2':>9s}  module")
        for path, module, *figures in rows:
            print(f"  {path or 'top':{width}s} {figures[0]:8d} {figures[1]:7d} {figures[2]:9.1f}  "
                  f"{figures[3]:8d} {figures[4]:7d} {figures[5]:9.1f}  {module.split('$')[0]}")
    print(f"timing report {report}")
    unconstrained = [unit for unit in units if not paths["unit " + unit]]
    need(not unconstrained, f"no constrained path to the endpoints of {', '.join(unconstrained)}")


if __name__ == "__main__":
    main()
