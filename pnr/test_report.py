#!/usr/bin/env python3
"""Runs the layout report on small made-up layouts that each break one rule."""

import json
import pathlib
import subprocess
import sys
import tempfile
import unittest

REPORT = pathlib.Path(__file__).with_name("report.py")
DESIGN = "blk"
CORNERS = ("WC", "BC")
CHANNELS = 3

NETLIST = f"""module {DESIGN} (clk_i, aux_clk_i, in_i, out_o);
  input clk_i;
  input aux_clk_i;
  input [{CHANNELS - 1}:0] in_i;
  output out_o;
  wire n1;
endmodule
"""

CONSTRAINTS = """create_clock -name clk -period 2000 [get_ports {clk_i}]
create_clock -name aux -period 5000 [get_ports {aux_clk_i}]
set_input_delay 0.0000 -clock [get_clocks {aux}] -add_delay [get_ports {in_i[0]}]
set_input_delay 0.0000 -clock [get_clocks {aux}] -add_delay [get_ports {in_i[1]}]
set_input_delay 0.0000 -clock [get_clocks {aux}] -add_delay [get_ports {in_i[2]}]
set_output_delay 0.0000 -clock [get_clocks {clk}] -add_delay [get_ports {out_o}]
"""


def layout_lines():
    lines = []
    for corner in CORNERS:
        lines += [f"setup_slack {corner} 100.0", f"hold_slack {corner} 10.0",
                  f"setup_tns {corner} 0.0", f"hold_tns {corner} 0.0"]
        for clock in ("clk", "aux"):
            lines += [f"group_slack {clock} {corner} setup 100.0",
                      f"group_slack {clock} {corner} hold 10.0"]
        lines += [f"crossing clk aux {corner} 4 4 0 3000.0 u_cdc.dst_data_q[0]/D",
                  f"crossing aux clk {corner} 9 9 0 1500.0 u_cdc.dst_data_q[1]/D"]
    for channel in range(CHANNELS):
        lines.append(f"matched_endpoint in_i[{channel}] g_ch[{channel}].u_mix.meta_q$_DFF_/D")
        for corner in CORNERS:
            lines.append(f"matched_delay in_i[{channel}] {corner} 16.0 19.0 82.0 82.0")
    lines += ["signal_nets 100", "unrouted_nets 0", "wiring_faults 0", "antenna_violations 0"]
    return lines


def write_layout(work, lines):
    tail = pathlib.Path("asap7") / DESIGN / "base"
    results, logs, reports = (work / kind / tail for kind in ("results", "logs", "reports"))
    for folder in (results, logs, reports):
        folder.mkdir(parents=True)
    (results / "6_final.v").write_text(NETLIST)
    (results / "6_final.sdc").write_text(CONSTRAINTS)
    final = {
        "finish__design__instance__area__stdcell": 100.0,
        "finish__design__instance__count__stdcell": 500,
        "finish__timing__setup__ws": 100.0,
        "finish__timing__hold__ws": 10.0,
        "finish__timing__drv__max_slew": 0,
        "finish__timing__drv__max_cap": 0,
        "finish__timing__drv__max_fanout": 0,
        "finish__flow__errors__count": 0,
    }
    route = {"detailedroute__route__drc_errors": 0, "detailedroute__antenna__violating__nets": 0}
    (logs / "6_report.json").write_text(json.dumps(final))
    (logs / "5_2_route.json").write_text(json.dumps(route))
    for name in ("5_route_drc.rpt", "final_drc.rpt", "final_check_setup.rpt"):
        (reports / name).write_text("")
    (reports / "final_checks.txt").write_text("\n".join(lines + ["complete"]) + "\n")


def replace(lines, start, line):
    found = [i for i, text in enumerate(lines) if text.startswith(start)]
    assert len(found) == 1, start
    lines[found[0]] = line
    return lines


class LayoutReport(unittest.TestCase):
    def run_report(self, lines):
        with tempfile.TemporaryDirectory() as folder:
            work = pathlib.Path(folder)
            write_layout(work, lines)
            result = subprocess.run(
                [sys.executable, str(REPORT), str(work), "--design", DESIGN,
                 "--crossing", "clk:aux", "--crossing", "aux:clk",
                 "--matched", "in_i", "--matched-endpoint", "g_ch[{bit}].u_mix.meta_q",
                 "--matched-spread", "20"],
                capture_output=True, text=True, check=False)
        return result.returncode, result.stdout + result.stderr

    def assert_fails(self, lines, text):
        status, output = self.run_report(lines)
        self.assertEqual(status, 1, output)
        self.assertIn(text, output)

    def test_clean_layout_passes(self):
        status, output = self.run_report(layout_lines())
        self.assertEqual(status, 0, output)
        self.assertIn("in_i D minus clock spread WC", output)

    # matched pin delays do not hide a late clock at one sampling register
    def test_clock_skew_at_sampling_registers_fails(self):
        lines = replace(layout_lines(), "matched_delay in_i[2] BC",
                        "matched_delay in_i[2] BC 16.0 19.0 107.0 107.0")
        self.assert_fails(lines, "missed: in_i D minus clock spread BC")

    def test_pin_delay_spread_fails(self):
        lines = replace(layout_lines(), "matched_delay in_i[1] WC",
                        "matched_delay in_i[1] WC 37.0 19.0 82.0 82.0")
        self.assert_fails(lines, "missed: in_i D minus clock spread WC")

    def test_missing_clock_arrival_fails(self):
        lines = replace(layout_lines(), "matched_delay in_i[0] WC",
                        "matched_delay in_i[0] WC 16.0 19.0 none 82.0")
        self.assert_fails(lines, "in_i[0] pin to sampling D WC")

    def test_old_matched_line_fails(self):
        lines = replace(layout_lines(), "matched_delay in_i[0] WC",
                        "matched_delay in_i[0] WC 16.0 19.0 82.0")
        self.assert_fails(lines, "line not understood")

    # an asynchronous clock group leaves no timed path between the clocks
    def test_crossing_without_paths_fails(self):
        lines = replace(layout_lines(), "crossing aux clk WC",
                        "crossing aux clk WC 0 0 0 none none")
        self.assert_fails(lines, "crossing aux to clk WC endpoints")

    def test_unbounded_crossing_fails(self):
        lines = replace(layout_lines(), "crossing clk aux BC",
                        "crossing clk aux BC 4 3 0 -40.0 u_cdc.dst_data_q[0]/D")
        self.assert_fails(lines, "crossing clk to aux BC unbounded")

    def test_crossing_over_its_bound_fails(self):
        lines = replace(layout_lines(), "crossing aux clk BC",
                        "crossing aux clk BC 9 9 0 -3.0 u_cdc.dst_data_q[1]/D")
        self.assert_fails(lines, "crossing aux to clk BC worst slack")

    def test_missing_crossing_fails(self):
        lines = [line for line in layout_lines() if not line.startswith("crossing clk aux WC")]
        self.assert_fails(lines, "no crossing from clk to aux at WC")

    def test_unparsed_crossing_fails(self):
        lines = replace(layout_lines(), "crossing clk aux WC",
                        "crossing clk aux WC 4 4 0 fast u_cdc.dst_data_q[0]/D")
        self.assert_fails(lines, "fast is not a number")


if __name__ == "__main__":
    unittest.main()
