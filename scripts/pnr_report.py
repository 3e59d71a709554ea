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

# CLOCKS
# A clock that is still ideal here times the layout with the SDC's own latency, not the tree.
set ideal 0
foreach clock [all_clocks] {
  if {![get_property $clock is_virtual] && ![get_property $clock is_propagated]} { incr ideal }
}
puts "RESULT clocks [llength [all_clocks]]"
puts "RESULT ideal_clocks $ideal"

# Clock insertion delay at the register clock pins, the figures the SDC's port clocks take.
# A pin that no clock reaches reads an arrival of zero, so it is counted and left out.
set clock_pins 0
set unclocked 0
set insertion_min 1e9
set insertion_max -1e9
foreach pin [all_registers -clock_pins] {
  incr clock_pins
  if {[llength [get_property $pin clocks]] == 0} {
    incr unclocked
    continue
  }
  set insertion_min [expr {min($insertion_min, [get_property $pin arrival_min_rise])}]
  set insertion_max [expr {max($insertion_max, [get_property $pin arrival_max_rise])}]
}
puts "RESULT clock_pins $clock_pins"
puts "RESULT unclocked_pins $unclocked"
puts "RESULT insertion_min $insertion_min"
puts "RESULT insertion_max $insertion_max"

# WORST SLACK
# Full precision, because a slack that rounds to -0.0 is still negative
puts "RESULT setup [worst_slack -max]"
puts "RESULT hold [worst_slack -min]"
"""

ELAPSED = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\. CPU time: .* Peak memory: (\d+)KB\.$"
)
# Logs of the flow's own steps (2_1_floorplan.log, 6_report.log), each ended by the time wrapper
STEP_LOG = re.compile(r"^\d_(\d+_\w+|report)\.log$")
STEP_FAILED = re.compile(r"^Command (exited with non-zero status|terminated by signal) .*$", re.M)
VIOLATIONS = re.compile(r"Number of violations = (\d+)\.")
DRC_MARKER = re.compile(r"^\s*violation type: ")
RESULT = re.compile(r"^RESULT (\w+) (-?[0-9.]+(?:e[+-]?\d+)?)$")
FIGURES = ["cells", "macros", "area", "nets", "routed", "clocks", "ideal_clocks", "clock_pins",
           "unclocked_pins", "insertion_min", "insertion_max", "setup", "hold"]
COUNTS = ["cells", "macros", "area", "nets", "routed"]
# OpenSTA returns about 1e42 for the worst slack of a check with no constrained path
UNCONSTRAINED = 1e30
FINAL_RESULTS = ["6_final.odb", "6_final.sdc", "6_final.spef"]
REQUIRED_LOGS = ["5_2_route.log", "6_report.log"]


def fail(message):
    print(f"pnr-report: {message}")
    sys.exit(1)


def run_time_and_memory(log_dir):
    """Wall time summed over the flow's steps and the largest peak memory of any step."""
    unfinished = sorted(glob.glob(os.path.join(log_dir, "*.tmp.log")))
    if unfinished:
        fail(f"unfinished steps in {log_dir}: {', '.join(os.path.basename(path) for path in unfinished)}")
    logs = sorted(glob.glob(os.path.join(log_dir, "*.log")))
    for name in REQUIRED_LOGS:
        if os.path.join(log_dir, name) not in logs:
            fail(f"no {name} in {log_dir}")
    seconds = 0.0
    peak = 0
    steps = 0
    for path in logs:
        with open(path, errors="replace") as handle:
            text = handle.read()
        step = STEP_LOG.match(os.path.basename(path))
        failed = STEP_FAILED.search(text)
        if step and failed:
            fail(f"{path}: {failed.group(0)}")
        timed = 0
        for line in text.splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = ELAPSED.match(line)
            if not match:
                fail(f"{path}: unparsed line: {line}")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
            timed += 1
        if step and timed == 0:
            fail(f"{path}: the step reports no run time")
        steps += timed
    return seconds, peak, steps


def router_violations(log_dir, report_dir):
    """Violation count of the last detailed-routing pass, which its marker report must confirm."""
    path = os.path.join(log_dir, "5_2_route.log")
    with open(path, errors="replace") as handle:
        counts = VIOLATIONS.findall(handle.read())
    if not counts:
        fail(f"{path}: no violation count from the detailed router")
    report = os.path.join(report_dir, "5_route_drc.rpt")
    if not os.path.isfile(report):
        fail(f"no router DRC report {report}")
    with open(report, errors="replace") as handle:
        lines = [line for line in handle.read().splitlines() if line.strip()]
    markers = sum(1 for line in lines if DRC_MARKER.match(line))
    if lines and not markers:
        fail(f"{report}: no violation entry in a report that is not empty")
    return max(int(counts[-1]), markers)


def check_age(results, log_dir):
    """The final results must come from the routing whose log is read."""
    route_log = os.path.join(log_dir, "5_2_route.log")
    for name in FINAL_RESULTS:
        path = os.path.join(results, name)
        if not os.path.isfile(path):
            fail(f"no {path}")
        if os.path.getmtime(path) < os.path.getmtime(route_log):
            fail(f"{path} is older than {route_log}")


def run_corner(work, corner, env, timeout):
    script = os.path.join(work, "pnr_report.tcl")
    with open(script, "w") as handle:
        handle.write(OPENROAD_SCRIPT)
    log = os.path.join(work, f"pnr_report_{corner}.log")
    try:
        run = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", script], env=env,
                             capture_output=True, text=True, timeout=timeout)
    except OSError as error:
        fail(f"cannot run openroad at {corner}: {error}")
    except subprocess.TimeoutExpired:
        fail(f"openroad did not finish within {timeout} s at {corner}")
    with open(log, "w") as handle:
        handle.write(run.stdout + run.stderr)
    if run.returncode != 0:
        fail(f"openroad exited with {run.returncode} at {corner}, see {log}")
    if re.search(r"^(\[ERROR|Error)", run.stdout + run.stderr, re.M):
        fail(f"openroad reported an error at {corner}, see {log}")

    figures = {}
    for line in run.stdout.splitlines():
        if not line.startswith("RESULT"):
            continue
        match = RESULT.match(line)
        if not match:
            fail(f"unparsed line at {corner}: {line}")
        if match.group(1) in figures:
            fail(f"two figures for {match.group(1)} at {corner}, see {log}")
        figures[match.group(1)] = float(match.group(2))
    missing = [key for key in FIGURES if key not in figures]
    if missing:
        fail(f"no figure for {', '.join(missing)} at {corner}, see {log}")

    # Figures that cannot be decided
    if figures["cells"] < 1 or figures["nets"] < 1:
        fail(f"no cells or nets in the final design at {corner}")
    if figures["clocks"] < 1:
        fail(f"no clock defined at {corner}")
    if figures["ideal_clocks"] > 0:
        fail(f"{int(figures['ideal_clocks'])} clocks are ideal at {corner}, the final SDC does not propagate them")
    if figures["clock_pins"] < 1:
        fail(f"no register clock pin at {corner}, no clock insertion delay")
    if figures["unclocked_pins"] > 0:
        fail(f"{int(figures['unclocked_pins'])} register clock pins are reached by no clock at {corner}")
    for check in ("setup", "hold"):
        if abs(figures[check]) >= UNCONSTRAINED:
            fail(f"no constrained {check} path at {corner}")
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="WORK_HOME of the layout run")
    parser.add_argument("--top", required=True)
    parser.add_argument("--name", required=True, help="design nickname, the run's folder name")
    parser.add_argument("--wc-libs", required=True)
    parser.add_argument("--bc-libs", required=True)
    parser.add_argument("--timeout", type=float, default=7200, help="seconds for each corner's OpenROAD run")
    args = parser.parse_args()

    results, logs, reports = (os.path.join(args.work, kind, "asap7", args.name, "base")
                              for kind in ("results", "logs", "reports"))
    for folder in (results, logs, reports):
        if not os.path.isdir(folder):
            fail(f"no folder {folder}")
    seconds, peak, steps = run_time_and_memory(logs)
    drc = router_violations(logs, reports)
    check_age(results, logs)

    env = dict(os.environ)
    env.update(
        REPORT_ODB=os.path.join(results, "6_final.odb"),
        REPORT_SDC=os.path.join(results, "6_final.sdc"),
        REPORT_SPEF=os.path.join(results, "6_final.spef"),
    )
    values = {}
    for corner, libs in (("WC", args.wc_libs), ("BC", args.bc_libs)):
        if not libs.split() or not all(os.path.isfile(lib) for lib in libs.split()):
            fail(f"missing Liberty file of the {corner} corner")
        figures = run_corner(args.work, corner, dict(env, REPORT_LIBS=libs), args.timeout)
        if corner == "WC":
            values.update({key: figures[key] for key in COUNTS})
        values[f"setup_{corner}"] = figures["setup"]
        values[f"insertion_{corner}"] = (figures["insertion_min"], figures["insertion_max"])
        values[f"hold_{corner}"] = figures["hold"]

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
