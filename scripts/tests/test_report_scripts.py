import contextlib
import functools
import gzip
import importlib.util
import io
import os
import shutil
import subprocess
import sys
import tempfile
import time
import unittest
from unittest import mock

SCRIPTS = os.environ.get("REPORT_SCRIPTS", os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

# LAYOUT RUN
NAME = "atl_out_syn"
ELAPSED = "Elapsed time: 0:04.26[h:]min:sec. CPU time: user 4.08 sys 0.17 (99%). Peak memory: 671508KB."
ROUTE_LOG = "[INFO DRT-0199]   Number of violations = 4.\n[INFO DRT-0199]   Number of violations = 0.\n"
CORNER = """[INFO ORD-0030] Using 1 thread(s).
RESULT cells 120
RESULT macros 1
RESULT area 310.5
RESULT nets 140
RESULT routed 140
RESULT clocks 3
RESULT ideal_clocks 0
RESULT clock_pins 40
RESULT unclocked_pins 0
RESULT insertion_min 152.8
RESULT insertion_max 190.1
RESULT setup 12.5
RESULT hold 3.25
"""

# SYNTHESIS RUN
STAT = """=== atl_out_syn ===

        +----------Local Count, excluding submodules.
        |        +-Local Area, excluding submodules.
        |        |
       10        - wires
        9 1.14E+00 cells
        4    0.292   DFFHQNx1_ASAP7_75t_R
        2    0.400   SDFHx1_ASAP7_75t_R
        1    0.200   DHLx1_ASAP7_75t_R
        1    0.200   ICGx1_ASAP7_75t_R
        1    0.044   INVx1_ASAP7_75t_R

   Chip area for module '\\atl_out_syn': 1.136000
"""
SEQUENTIAL_LIB = """library (fake_seq) {
  cell (DFFHQNx1_ASAP7_75t_R) {
    area : 0.29;
    ff (IQN,IQNN) {
      clocked_on : "CLK";
    }
  }
  cell (SDFHx1_ASAP7_75t_R) {
    ff (IQN,IQNN) {
      clocked_on : "CLK";
    }
  }
  cell (DHLx1_ASAP7_75t_R) {
    latch (IQ,IQN) {
      enable : "CLK";
    }
  }
  cell (ICGx1_ASAP7_75t_R) {
    clock_gating_integrated_cell : latch_posedge_precontrol;
    statetable ("CLK ENA SE", "IQ") {
    }
  }
}
"""
LOGIC_LIB = """library (fake_logic) {
  cell (INVx1_ASAP7_75t_R) {
    area : 0.044;
  }
}
"""


def path_block(start, end, slack):
    return (f"Startpoint: {start} (rising edge-triggered flip-flop clocked by clk)\n"
            f"Endpoint: {end} (rising edge-triggered flip-flop clocked by clk)\n"
            "Path Group: clk\nPath Type: max\n\n"
            f"           {slack}   slack ({'VIOLATED' if slack.startswith('-') else 'MET'})\n\n")


def section(label, body):
    return f"SECTION {label}\n{body}END {label}\n"


STA_OUT = (section("all", path_block("r1/CLK", "r2/D", "103.5"))
           + section("reg2reg", path_block("r1/CLK", "r2/D", "1174.8"))
           + section("unit ports", path_block("r1/CLK", "res_idle", "109.2"))
           + section("unit u_out", path_block("r1/CLK", "u_out.r2/D", "103.5")))


@functools.lru_cache(maxsize=None)
def load(name):
    spec = importlib.util.spec_from_file_location(name, os.path.join(SCRIPTS, f"{name}.py"))
    module = importlib.util.module_from_spec(spec)
    with mock.patch.object(sys, "dont_write_bytecode", True):
        spec.loader.exec_module(module)
    return module


def write(path, text):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write(text)


class FakeTools:
    """Stands in for OpenROAD and OpenSTA with the canned output and exit code of each corner."""

    def __init__(self, folder):
        self.folder = folder
        self.missing = set()

    def read(self, name):
        with open(os.path.join(self.folder, name)) as handle:
            return handle.read()

    def run(self, command, env=None, stdout=None, timeout=None, **options):
        if command[0] in self.missing:
            raise FileNotFoundError(2, "No such file or directory", command[0])
        corner = os.path.basename(env["REPORT_LIBS"].split()[0]).split(".")[0]
        if os.path.exists(os.path.join(self.folder, f"{corner}.hang")):
            raise subprocess.TimeoutExpired(command, timeout)
        text = self.read(f"{corner}.out")
        code = int(self.read(f"{corner}.rc"))
        if stdout is not None:
            stdout.write(text)
            return subprocess.CompletedProcess(command, code)
        return subprocess.CompletedProcess(command, code, stdout=text, stderr="")


class Fixture(unittest.TestCase):
    def setUp(self):
        self.root = tempfile.mkdtemp(prefix="report_scripts_")
        self.addCleanup(shutil.rmtree, self.root)
        self.tools = FakeTools(os.path.join(self.root, "tools"))

    def corner(self, corner, text, code=0):
        write(os.path.join(self.tools.folder, f"{corner}.out"), text)
        write(os.path.join(self.tools.folder, f"{corner}.rc"), str(code))

    def run_script(self, name, arguments):
        module = load(name)
        output = io.StringIO()
        try:
            with contextlib.redirect_stdout(output), \
                    mock.patch.object(sys, "argv", [name] + arguments), \
                    mock.patch.object(module.subprocess, "run", self.tools.run):
                code = module.main()
        except SystemExit as stop:
            code = stop.code
        return code or 0, output.getvalue()

    def assertPasses(self, code, output, verdict=None):
        self.assertEqual(code, 0, output)
        if verdict:
            self.assertIn(verdict, output)

    def assertFails(self, code, output, message):
        self.assertNotEqual(code, 0, output)
        self.assertNotIn("PASS", output)
        self.assertIn(message, output)


class LayoutReport(Fixture):
    def setUp(self):
        super().setUp()
        self.work = os.path.join(self.root, "work")
        self.logs = os.path.join(self.work, "logs", "asap7", NAME, "base")
        self.reports = os.path.join(self.work, "reports", "asap7", NAME, "base")
        self.results = os.path.join(self.work, "results", "asap7", NAME, "base")
        for step in ("1_2_yosys", "4_1_cts", "6_report"):
            write(os.path.join(self.logs, f"{step}.log"), f"step {step}\n{ELAPSED}\n")
        write(os.path.join(self.logs, "5_2_route.log"), f"{ROUTE_LOG}{ELAPSED}\n")
        write(os.path.join(self.reports, "5_route_drc.rpt"), "")
        earlier = time.time() - 600
        for name in os.listdir(self.logs):
            os.utime(os.path.join(self.logs, name), (earlier, earlier))
        for name in ("6_final.odb", "6_final.sdc", "6_final.spef"):
            write(os.path.join(self.results, name), "")
        for corner in ("wc", "bc"):
            write(os.path.join(self.root, f"{corner}.lib"), "")
            self.corner(corner, CORNER)

    def report(self, *extra):
        return self.run_script("pnr_report", [
            "--work", self.work, "--top", NAME, "--name", NAME,
            "--wc-libs", os.path.join(self.root, "wc.lib"), "--bc-libs", os.path.join(self.root, "bc.lib"),
            *extra])

    def test_complete_run_passes(self):
        code, output = self.report()
        self.assertPasses(code, output, f"PASS {NAME}")
        self.assertIn("clock insertion 152.8 to 190.1 ps", output)

    # ROUTING EVIDENCE
    def test_missing_drc_report(self):
        os.remove(os.path.join(self.reports, "5_route_drc.rpt"))
        self.assertFails(*self.report(), "no router DRC report")

    def test_drc_report_with_violations(self):
        write(os.path.join(self.reports, "5_route_drc.rpt"),
              "violation type: Short\n\tsrcs: net:a net:b\n\tbbox = ( 1, 2 ) - ( 3, 4 ) on Layer M2\n")
        self.assertFails(*self.report(), "1 router DRC violations")

    def test_unreadable_drc_report(self):
        write(os.path.join(self.reports, "5_route_drc.rpt"), "truncated\n")
        self.assertFails(*self.report(), "no violation entry")

    def test_route_log_without_count(self):
        write(os.path.join(self.logs, "5_2_route.log"), f"{ELAPSED}\n")
        self.assertFails(*self.report(), "no violation count")

    def test_unrouted_nets(self):
        self.corner("wc", CORNER.replace("routed 140", "routed 139"))
        self.assertFails(*self.report(), "1 nets unrouted")

    def test_empty_design(self):
        self.corner("wc", CORNER.replace("nets 140", "nets 0").replace("routed 140", "routed 0"))
        self.assertFails(*self.report(), "no cells or nets")

    # STEP LOGS
    def test_unfinished_step(self):
        write(os.path.join(self.logs, "6_1_merge.tmp.log"), "")
        self.assertFails(*self.report(), "unfinished steps")

    def test_failed_step(self):
        write(os.path.join(self.logs, "4_1_cts.log"), f"Command exited with non-zero status 1\n{ELAPSED}\n")
        self.assertFails(*self.report(), "non-zero status")

    def test_step_without_run_time(self):
        write(os.path.join(self.logs, "4_1_cts.log"), "killed\n")
        self.assertFails(*self.report(), "reports no run time")

    def test_unparsed_run_time(self):
        write(os.path.join(self.logs, "4_1_cts.log"), "Elapsed time: 1:02:03 Peak memory: 10KB.\n")
        self.assertFails(*self.report(), "unparsed line")

    def test_missing_final_step(self):
        os.remove(os.path.join(self.logs, "6_report.log"))
        self.assertFails(*self.report(), "no 6_report.log")

    def test_stale_results(self):
        os.utime(os.path.join(self.results, "6_final.spef"), (time.time() - 3600, time.time() - 3600))
        self.assertFails(*self.report(), "is older than")

    def test_other_design(self):
        shutil.move(os.path.join(self.work, "results", "asap7", NAME),
                    os.path.join(self.work, "results", "asap7", "atl_sc_syn"))
        self.assertFails(*self.report(), "no folder")

    # OPENROAD RUN
    def test_missing_openroad(self):
        self.tools.missing.add("openroad")
        self.assertFails(*self.report(), "cannot run openroad")

    def test_openroad_error_exit(self):
        self.corner("bc", CORNER, code=1)
        self.assertFails(*self.report(), "exited with 1 at BC")

    def test_openroad_error_message(self):
        self.corner("bc", CORNER + "[ERROR STA-0164] spef.spef line 3, syntax error\n")
        self.assertFails(*self.report(), "reported an error at BC")

    def test_openroad_time_out(self):
        write(os.path.join(self.tools.folder, "wc.hang"), "")
        self.assertFails(*self.report("--timeout", "60"), "did not finish")

    def test_unparsed_slack(self):
        self.corner("bc", CORNER.replace("RESULT setup 12.5", "RESULT setup INF"))
        self.assertFails(*self.report(), "unparsed line at BC")

    def test_missing_hold(self):
        self.corner("bc", CORNER.replace("RESULT hold 3.25\n", ""))
        self.assertFails(*self.report(), "no figure for hold at BC")

    def test_repeated_figure(self):
        self.corner("wc", CORNER + "RESULT setup 40.0\n")
        self.assertFails(*self.report(), "two figures for setup")

    # TIMING EVIDENCE
    def test_no_clock(self):
        self.corner("wc", CORNER.replace("clocks 3", "clocks 0"))
        self.assertFails(*self.report(), "no clock defined")

    def test_ideal_clock(self):
        self.corner("bc", CORNER.replace("ideal_clocks 0", "ideal_clocks 1"))
        self.assertFails(*self.report(), "clocks are ideal at BC")

    def test_no_register(self):
        self.corner("wc", CORNER.replace("clock_pins 40", "clock_pins 0"))
        self.assertFails(*self.report(), "no register clock pin")

    def test_unclocked_register(self):
        self.corner("wc", CORNER.replace("unclocked_pins 0", "unclocked_pins 2"))
        self.assertFails(*self.report(), "reached by no clock")

    def test_unconstrained_setup(self):
        self.corner("wc", CORNER.replace("setup 12.5", "setup 1.0000000190432691e+42"))
        self.assertFails(*self.report(), "no constrained setup path at WC")

    def test_slack_that_rounds_to_zero(self):
        self.corner("wc", CORNER.replace("setup 12.5", "setup -0.04"))
        self.assertFails(*self.report(), "negative setup slack at WC")

    def test_negative_hold_at_fast_corner(self):
        self.corner("bc", CORNER.replace("hold 3.25", "hold -1.5"))
        self.assertFails(*self.report(), "negative hold slack at BC")


class SynthesisReport(Fixture):
    def setUp(self):
        super().setUp()
        self.work = os.path.join(self.root, "work")
        self.stat = os.path.join(self.work, "reports", "asap7", NAME, "base", "synth_stat.txt")
        write(os.path.join(self.work, "results", "asap7", NAME, "base", "1_2_yosys.v"), "")
        write(self.stat, STAT)
        self.libs = [os.path.join(self.root, "slow.lib"), os.path.join(self.root, "logic.lib.gz")]
        write(self.libs[0], SEQUENTIAL_LIB)
        with gzip.open(self.libs[1], "wt") as handle:
            handle.write(LOGIC_LIB)
        write(os.path.join(self.root, "constraint.sdc"), "")
        self.corner("slow", STA_OUT)

    def report(self, *extra):
        return self.run_script("synth_report", [
            "--work", self.work, "--top", NAME, "--sdc", os.path.join(self.root, "constraint.sdc"),
            "--libs", " ".join(self.libs), "--out", os.path.join(self.root, "out"), *extra])

    def test_complete_run_reports(self):
        code, output = self.report()
        self.assertPasses(code, output)
        self.assertIn("flops     6", output)
        self.assertIn("latches   1", output)
        self.assertIn("clock gates 1", output)
        self.assertIn("u_out", output)

    # CELL COUNTS
    def test_cell_without_liberty(self):
        write(self.stat, STAT.replace("INVx1_ASAP7_75t_R", "INVx2_ASAP7_75t_R"))
        self.assertFails(*self.report(), "without a Liberty cell")

    def test_unclassified_sequential_cell(self):
        write(self.libs[0], SEQUENTIAL_LIB.replace("clock_gating_integrated_cell : latch_posedge_precontrol;", ""))
        self.assertFails(*self.report(), "neither flop, latch nor clock gate")

    def test_cell_list_short_of_total(self):
        write(self.stat, STAT.replace("        1    0.044   INVx1_ASAP7_75t_R\n", ""))
        self.assertFails(*self.report(), "cell list sums to 8")

    # STA RUN
    def test_missing_sta(self):
        self.tools.missing.add("sta")
        self.assertFails(*self.report(), "cannot run sta")

    def test_sta_time_out(self):
        write(os.path.join(self.tools.folder, "slow.hang"), "")
        self.assertFails(*self.report("--timeout", "60"), "did not finish")

    def test_sta_error(self):
        self.corner("slow", "Error: constraint.sdc line 4, unknown clock.\n" + STA_OUT)
        self.assertFails(*self.report(), "sta failed")

    def test_unterminated_section(self):
        self.corner("slow", STA_OUT + "SECTION unit u_rrec\n")
        self.assertFails(*self.report(), "unterminated sections")

    def test_unparsed_path(self):
        self.corner("slow", STA_OUT.replace("1174.8   slack (MET)", "INF   slack (MET)"))
        self.assertFails(*self.report(), "cannot parse the path report of section reg2reg")

    def test_unit_without_constrained_path(self):
        self.corner("slow", STA_OUT + section("unit u_rrec", "No paths found.\n"))
        self.assertFails(*self.report(), "no constrained path to the endpoints of u_rrec")

    def test_missing_register_section(self):
        self.corner("slow", STA_OUT.replace("reg2reg", "other"))
        self.assertFails(*self.report(), "no overall or register-to-register path")


if __name__ == "__main__":
    unittest.main()
