#!/usr/bin/env python3
import argparse
import glob
import hashlib
import math
import os
import re
import subprocess
import sys

# Filler, tap and end cells are not counted. A register clock pin that no clock reaches reads
# an arrival of zero, so it is counted apart. Slack is passed on unrounded, because one that
# prints as -0.0 is still a miss.
LOAD = r"""
read_db $::env(REPORT_ODB)
read_sdc $::env(REPORT_SDC)
read_spef $::env(REPORT_SPEF)
"""
TCL = r"""
foreach lib $::env(REPORT_LIBS) { read_liberty $lib }
""" + LOAD + r"""

# CELLS AND NETS
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
array set n {cells 0 macros 0 area 0.0 nets 0 routed 0 ideal_clocks 0 flops 0 unclocked_pins 0
  flop_early 1e9 flop_late -1e9}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set kind [expr {[$master isBlock] ? "macros" : "cells"}]
  if {$kind eq "cells" && [$master getType] ni {CORE CORE_TIEHIGH CORE_TIELOW}} { continue }
  incr n($kind)
  set n(area) [expr {$n(area) + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr n(nets)
  if {[$net getWire] ne "NULL"} { incr n(routed) }
}

# CLOCKS
set n(clocks) [llength [all_clocks]]
foreach clock [all_clocks] {
  if {![get_property $clock is_virtual] && ![get_property $clock is_propagated]} { incr n(ideal_clocks) }
}
foreach pin [all_registers -clock_pins] {
  if {[llength [get_property $pin clocks]] == 0} { incr n(unclocked_pins); continue }
  if {[get_property [get_cells -of_objects $pin] is_memory]} { continue }
  incr n(flops)
  set n(flop_early) [expr {min($n(flop_early), [get_property $pin arrival_min_rise])}]
  set n(flop_late) [expr {max($n(flop_late), [get_property $pin arrival_max_rise])}]
}
set reference [get_pins $::env(REPORT_REFERENCE)]
set n(reference_clocks) [llength [get_property $reference clocks]]
set n(reference_early) [get_property $reference arrival_min_rise]
set n(reference_late) [get_property $reference arrival_max_rise]
set n(setup) [worst_slack -max]
set n(hold) [worst_slack -min]
foreach key [lsort [array names n]] { puts "RESULT $key $n($key)" }
"""
# The flow times both corners in one session, where the nets of every corner carry the pin
# capacitances of the first library read, so each slack is also taken from such a session and
# the smaller figure is kept.
TWO_CORNER_TCL = r"""
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(REPORT_LIBS_$corner) { read_liberty -corner $corner $lib }
}
""" + LOAD + r"""
foreach corner {WC BC} {
  puts "RESULT ${corner}_setup [worst_slack -corner $corner -max]"
  puts "RESULT ${corner}_hold [worst_slack -corner $corner -min]"
}
"""
FIGURES = set("cells macros area nets routed clocks ideal_clocks flops unclocked_pins flop_early flop_late "
              "reference_clocks reference_early reference_late setup hold".split())
ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\. "
                     r"CPU time: .* Peak memory: (\d+)KB\.")
UNCONSTRAINED = 1e30  # OpenSTA gives about 1e42 without a constrained path


def need(condition, message):
    if not condition:
        print(f"pnr-report: {message}")
        sys.exit(1)


def read(path):
    need(os.path.isfile(path), f"no {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def run(command, timeout, **options):
    try:
        return subprocess.run(command, capture_output=True, text=True, timeout=timeout, **options)
    except OSError as error:
        need(False, f"cannot run {command[0]}: {error}")
    except subprocess.TimeoutExpired:
        need(False, f"{command[0]} did not finish within {timeout} s")


def openroad(args, name, tcl, env, expected):
    script, log = (os.path.join(args.work, f"{name}.{kind}") for kind in ("tcl", "log"))
    with open(script, "w") as handle:
        handle.write(tcl)
    done = run(["openroad", "-no_init", "-no_splash", "-exit", script], args.timeout, env=env)
    with open(log, "w") as handle:
        handle.write(done.stdout + done.stderr)
    need(done.returncode == 0 and not re.search(r"^(\[ERROR|Error)", done.stdout + done.stderr, re.M),
         f"openroad failed, see {log}")
    figures = {}
    for line in (line for line in done.stdout.splitlines() if line.startswith("RESULT")):
        match = re.fullmatch(r"RESULT (\w+) (-?[0-9.]+(?:e[+-]?\d+)?)", line)
        need(match and match[1] not in figures, f"unparsed or repeated line in {log}: {line}")
        figures[match[1]] = float(match[2])
    missing = ", ".join(sorted(expected - set(figures)))
    need(not missing, f"no figure for {missing}, see {log}")
    return figures


def time_corner(args, corner, libs, env):
    need(libs.split() and all(os.path.isfile(lib) for lib in libs.split()),
         f"missing Liberty file of the {corner} corner")
    figures = openroad(args, f"pnr_report_{corner}", TCL, dict(env, REPORT_LIBS=libs), FIGURES)
    need(figures["cells"] >= 1 and figures["nets"] >= 1, f"no cells or nets in the final design at {corner}")
    need(figures["clocks"] >= 1, f"no clock defined at {corner}")
    need(figures["ideal_clocks"] == 0,
         f"an ideal clock, the final SDC does not propagate every clock at {corner}")
    need(figures["flops"] >= 1, f"no flop clock pin at {corner}")
    need(figures["unclocked_pins"] == 0,
         f"{figures['unclocked_pins']:.0f} register clock pins without a clock at {corner}")
    need(figures["reference_clocks"] >= 1, f"no clock at the reference pin at {corner}")
    for check in ("setup", "hold"):
        need(abs(figures[check]) < UNCONSTRAINED, f"no constrained {check} path at {corner}")
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="WORK_HOME of the layout run")
    parser.add_argument("--name", required=True, help="design nickname, the run's folder name")
    parser.add_argument("--wc-libs", required=True)
    parser.add_argument("--bc-libs", required=True)
    parser.add_argument("--tree", default=".", help="source tree whose Makefile made the run")
    parser.add_argument("--timeout", type=float, default=7200, help="seconds for each OpenROAD run")
    args = parser.parse_args()
    results, logs, reports = (os.path.join(args.work, kind, "asap7", args.name, "base")
                              for kind in ("results", "logs", "reports"))

    # STEP LOGS
    unfinished = sorted(glob.glob(os.path.join(logs, "*.tmp.log")))
    need(not unfinished, f"unfinished steps: {', '.join(unfinished)}")
    read(os.path.join(logs, "6_report.log"))
    seconds, peak, steps = 0.0, 0, 0
    for path in sorted(glob.glob(os.path.join(logs, "*.log"))):
        text = read(path)
        step = re.fullmatch(r"\d_(\d+_\w+|report)\.log", os.path.basename(path))
        failed = re.search(r"^Command (exited with non-zero status|terminated by signal) .*$", text, re.M)
        need(not (step and failed), f"{path}: {failed and failed[0]}")
        timed = [line for line in text.splitlines() if line.startswith("Elapsed time:")]
        need(timed or not step, f"{path}: the step reports no run time")
        for line in timed:
            match = ELAPSED.fullmatch(line)
            need(match, f"{path}: unparsed line: {line}")
            seconds += int(match[1] or 0) * 3600 + int(match[2]) * 60 + float(match[3])
            peak = max(peak, int(match[4]))
        steps += len(timed)

    # ROUTING
    counts = re.findall(r"Number of violations = (\d+)\.", read(os.path.join(logs, "5_2_route.log")))
    need(counts, "5_2_route.log: no violation count from the detailed router")
    drc_lines = [line for line in read(os.path.join(reports, "5_route_drc.rpt")).splitlines() if line.strip()]
    markers = sum(1 for line in drc_lines if re.match(r"\s*violation type: ", line))
    need(markers or not drc_lines, "5_route_drc.rpt: no violation entry in a report that is not empty")
    drc = max(int(counts[-1]), markers)

    # HOLD BUFFERS
    # The resizer names each hold buffer hold<N>. Its closing count gives only the last pass of
    # a repair, so the buffers are counted in the final netlist.
    # The flow prints the run time of a command only when it took a few seconds, so a short
    # repair ends with the resizer's own count instead.
    for name in ("4_1_cts.log", "5_1_grt.log"):
        text = read(os.path.join(logs, name))
        need(re.search(r"^Took \d+ seconds: repair_timing ", text, re.M)
             or re.search(r"^\[INFO RSZ-0032\] Inserted \d+ hold buffers\.$", text, re.M)
             or "[INFO RSZ-0033] No hold violations found." in text,
             f"{name}: no result of the hold repair")
    netlist = read(os.path.join(results, "6_final.v"))
    need(re.search(r"^module ", netlist, re.M), "6_final.v: no module")
    buffers = len(re.findall(r"^\s*\w+_ASAP7_75t_\w+\s+hold\d+\s*\(", netlist, re.M))

    # FINAL RESULTS
    # Results older than the routing log are refused, because its figures are printed with them.
    final = {kind: os.path.join(results, f"6_final.{kind}") for kind in ("odb", "sdc", "spef", "v")}
    flow_report = os.path.join(reports, "6_finish.rpt")
    for path in [*final.values(), flow_report]:
        need(os.path.isfile(path), f"no {path}")
        need(os.path.getmtime(path) >= os.path.getmtime(os.path.join(logs, "5_2_route.log")),
             f"{path} is older than 5_2_route.log")
    final_sdc = read(final["sdc"])
    options = final_sdc.count("-reference_pin")
    references = set(re.findall(r"-reference_pin \[get_pins \{([^{}]+)\}\]", final_sdc))
    need(options, f"{final['sdc']}: no reference pin")
    need(len(references) == 1 and options == final_sdc.count("-reference_pin [get_pins {"),
         f"{final['sdc']}: {options} reference pin options name {len(references)} pins as get_pins, not one")
    reference = references.pop()
    read(os.path.join(results, "1_synth.sdc"))
    with open(os.path.join(results, "1_synth.sdc"), "rb") as handle:
        synth_sdc = hashlib.sha256(handle.read()).hexdigest()[:12]
    commit = run(["git", "rev-parse", "--verify", "HEAD"], 60, cwd=args.tree)
    need(commit.returncode == 0, f"no commit of the tree {args.tree}: {commit.stderr.strip()}")

    # CORNERS
    env = dict(os.environ, REPORT_ODB=final["odb"], REPORT_SDC=final["sdc"], REPORT_SPEF=final["spef"],
               REPORT_REFERENCE=reference)
    corners = {corner: time_corner(args, corner, libs, env)
               for corner, libs in (("WC", args.wc_libs), ("BC", args.bc_libs))}
    both = openroad(args, "pnr_report_both", TWO_CORNER_TCL,
                    dict(env, REPORT_LIBS_WC=args.wc_libs, REPORT_LIBS_BC=args.bc_libs),
                    {f"{corner}_{check}" for corner in corners for check in ("setup", "hold")})
    for name, slack in both.items():
        corner, check = name.split("_")
        need(abs(slack) < UNCONSTRAINED, f"no constrained {check} path at {corner} in the two-corner session")
        corners[corner][check] = min(corners[corner][check], slack)

    # FLOW SLACK
    # The worst paths of the flow's final report cap each check at their corner
    flow_text = read(flow_report)
    for check, delay in (("setup", "max"), ("hold", "min")):
        section = re.search(rf"^finish report_checks -path_delay {delay}$(.*?)(?=^=+$|\Z)", flow_text,
                            re.M | re.S)
        paths = section[1].split("Startpoint: ")[1:] if section else []
        need(paths, f"{flow_report}: no worst {check} path")
        for lines in paths:
            found = re.search(r"^Corner: (\w+)$.*?^ +(-?\d+\.\d+) +slack \((?:MET|VIOLATED)\)$", lines,
                              re.M | re.S)
            need(found and found[1] in corners, f"{flow_report}: unparsed worst {check} path")
            corners[found[1]][check] = min(corners[found[1]][check], float(found[2]))

    wc = corners["WC"]
    print(f"layout {args.name}")
    print(f"  commit {commit.stdout.strip()}, SDC after synthesis {synth_sdc}")
    print(f"  cells {wc['cells']:.0f}, macros {wc['macros']:.0f}, area {wc['area']:.1f} um2")
    print(f"  nets {wc['nets']:.0f}, routed {wc['routed']:.0f}, router DRC violations {drc}")
    print(f"  hold buffers {buffers} in the final netlist")
    print(f"  reference pin {reference}")
    for corner, figures in corners.items():
        print(f"  {corner}: worst setup slack {figures['setup']:.1f} ps, "
              f"worst hold slack {figures['hold']:.1f} ps")
        print(f"  {corner}: flop clock arrival {figures['flop_early']:.1f} to {figures['flop_late']:.1f} ps, "
              f"reference pin {figures['reference_early']:.1f} to {figures['reference_late']:.1f} ps")
    print(f"  run time {seconds / 3600:.2f} h over {steps} steps, peak memory {peak / 1048576:.1f} GB")

    # VERDICT
    problems = [f"{wc['nets'] - wc['routed']:.0f} nets unrouted"] if wc["routed"] != wc["nets"] else []
    problems += [f"{drc} router DRC violations"] if drc else []
    problems += [f"negative {check} slack at {corner}" for corner in corners for check in ("setup", "hold")
                 if math.copysign(1, corners[corner][check]) < 0]
    if problems:
        print(f"FAIL {args.name}: {'; '.join(problems)}")
        sys.exit(1)
    print(f"PASS {args.name}")


if __name__ == "__main__":
    main()
