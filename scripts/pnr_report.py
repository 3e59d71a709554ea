#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys

# Final design: instance counts, routing and slack at one corner with the extracted
# parasitics. Filler, tap and end cells are physical only and are not counted as cells.
OPENROAD_SCRIPT = r"""
foreach lib $::env(REPORT_LIBS) { read_liberty $lib }
read_db $::env(REPORT_ODB)
read_sdc $::env(REPORT_SDC)
read_spef $::env(REPORT_SPEF)

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isBlock]} {
    incr macros
  } elseif {$type ne "CORE" && $type ne "CORE_TIEHIGH" && $type ne "CORE_TIELOW"} {
    continue
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr nets
  if {[$net getWire] ne "NULL"} { incr routed }
}
puts "RESULT cells $cells"
puts "RESULT macros $macros"
puts "RESULT area [format %.1f $area]"
puts "RESULT nets $nets"
puts "RESULT routed $routed"
# Clock insertion delay at the register clock pins, the figures the SDC's port clock takes
set insertion_min 1e9
set insertion_max -1e9
foreach pin [all_registers -clock_pins] {
  set insertion_min [expr {min($insertion_min, [get_property $pin arrival_min_rise])}]
  set insertion_max [expr {max($insertion_max, [get_property $pin arrival_max_rise])}]
}
puts "RESULT insertion_min $insertion_min"
puts "RESULT insertion_max $insertion_max"
puts "SLACK setup"
report_worst_slack -max -digits 1
puts "SLACK hold"
report_worst_slack -min -digits 1
"""

ELAPSED = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\. CPU time: .* Peak memory: (\d+)KB\.$", re.M
)
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
RESULT = re.compile(r"^RESULT (\w+) (-?[0-9.]+(?:e[+-]?\d+)?)$")
COUNTS = ["cells", "macros", "area", "nets", "routed"]
INSERTION = ["insertion_min", "insertion_max"]
SLACK = re.compile(r"^SLACK (setup|hold)\n(?:.*\n)*?worst slack (?:max |min )?(-?[0-9.]+)$", re.M)


def fail(message):
    print(f"pnr-report: {message}")
    sys.exit(1)


def one_file(pattern):
    found = glob.glob(pattern)
    if len(found) != 1:
        fail(f"expected one file for {pattern}, found {len(found)}")
    return found[0]


def run_time_and_memory(log_dir):
    """Wall time summed over the flow's steps and the largest peak memory of any step."""
    logs = sorted(glob.glob(os.path.join(log_dir, "*.log")))
    if not logs:
        fail(f"no logs in {log_dir}")
    seconds = 0.0
    peak = 0
    steps = 0
    for path in logs:
        with open(path, errors="replace") as handle:
            matches = ELAPSED.findall(handle.read())
        for hours, minutes, secs, memory in matches:
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
            steps += 1
    if steps == 0:
        fail(f"no step in {log_dir} reports its run time")
    return seconds, peak, steps


def router_violations(log_dir):
    path = one_file(os.path.join(log_dir, "5_2_route.log"))
    with open(path, errors="replace") as handle:
        counts = VIOLATIONS.findall(handle.read())
    if not counts:
        fail(f"{path}: no violation count from the detailed router")
    return int(counts[-1])


def run_corner(work, corner, env):
    script = os.path.join(work, "pnr_report.tcl")
    with open(script, "w") as handle:
        handle.write(OPENROAD_SCRIPT)
    run = subprocess.run(
        ["openroad", "-no_init", "-no_splash", "-exit", script], env=env, capture_output=True, text=True
    )
    log = os.path.join(work, f"pnr_report_{corner}.log")
    with open(log, "w") as handle:
        handle.write(run.stdout + run.stderr)
    if run.returncode != 0:
        fail(f"openroad exited with {run.returncode} at {corner}, see {log}")
    figures = {}
    for line in run.stdout.splitlines():
        match = RESULT.match(line)
        if match:
            figures[match.group(1)] = float(match.group(2))
        elif line.startswith("RESULT"):
            fail(f"unparsed line at {corner}: {line}")
    for match in SLACK.finditer(run.stdout):
        figures[match.group(1)] = float(match.group(2))
    missing = [key for key in COUNTS + INSERTION + ["setup", "hold"] if key not in figures]
    if missing:
        fail(f"no figure for {', '.join(missing)} at {corner}, see {log}")
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="WORK_HOME of the layout run")
    parser.add_argument("--top", required=True)
    parser.add_argument("--name", required=True)
    parser.add_argument("--wc-libs", required=True)
    parser.add_argument("--bc-libs", required=True)
    args = parser.parse_args()

    results = os.path.join(args.work, "results", "asap7", "*", "base")
    logs = os.path.dirname(one_file(os.path.join(args.work, "logs", "asap7", "*", "base", "5_2_route.log")))
    env = dict(os.environ)
    env.update(
        REPORT_ODB=one_file(os.path.join(results, "6_final.odb")),
        REPORT_SDC=one_file(os.path.join(results, "6_final.sdc")),
        REPORT_SPEF=one_file(os.path.join(results, "6_final.spef")),
    )
    values = {}
    for corner, libs in (("WC", args.wc_libs), ("BC", args.bc_libs)):
        if not libs.split() or not all(os.path.isfile(lib) for lib in libs.split()):
            fail(f"missing Liberty file of the {corner} corner")
        figures = run_corner(args.work, corner, dict(env, REPORT_LIBS=libs))
        if corner == "WC":
            values.update({key: figures[key] for key in COUNTS})
        values[f"setup_{corner}"] = figures["setup"]
        values[f"insertion_{corner}"] = (figures["insertion_min"], figures["insertion_max"])
        values[f"hold_{corner}"] = figures["hold"]

    drc = router_violations(logs)
    seconds, peak, steps = run_time_and_memory(logs)

    problems = []
    if values["routed"] != values["nets"]:
        problems.append(f"{int(values['nets'] - values['routed'])} nets unrouted")
    if drc:
        problems.append(f"{drc} router DRC violations")
    for key in ("setup_WC", "hold_WC", "setup_BC", "hold_BC"):
        if values[key] < 0:
            problems.append(f"negative {key.replace('_', ' slack at ')}")

    print(f"layout {args.name}")
    print(f"  cells {int(values['cells'])}, macros {int(values['macros'])}, area {values['area']:.1f} um2")
    print(f"  nets {int(values['nets'])}, routed {int(values['routed'])}, router DRC violations {drc}")
    for corner in ("WC", "BC"):
        print(f"  {corner}: worst setup slack {values['setup_' + corner]:.1f} ps, "
              f"worst hold slack {values['hold_' + corner]:.1f} ps, "
              f"clock insertion {values['insertion_' + corner][0]:.1f} to {values['insertion_' + corner][1]:.1f} ps")
    print(f"  run time {seconds / 3600:.2f} h over {steps} steps, peak memory {peak / 1048576:.1f} GB")
    if problems:
        print(f"FAIL {args.name}: {'; '.join(problems)}")
        sys.exit(1)
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
