"""Layout report checks on written sign-off reports."""

import subprocess
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
SCRIPT = REPO / "syn" / "layout" / "report.py"

SIGNOFF = """\
nets routed 627228 unrouted 0
drc violations 0
port delays complete
port delays without reference pin 0
unconstrained endpoints 0
setup WC slack 54.600 MET
setup WC worst slack 54.600
hold WC slack 52.500 MET
hold WC worst slack 52.500
hold clock WC propagated
hold uncertainty WC 55.000
clock latency WC 613.9 1032.7
setup BC slack 519.500 MET
setup BC worst slack 519.500
hold BC slack 26.300 MET
hold BC worst slack 26.300
hold clock BC propagated
hold uncertainty BC 55.000
clock latency BC 381.8 626.1
"""

CONFIG = """\
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export CORNERS = WC BC
export SDC_FILE = $(LAYOUT_DIR)/slice.sdc
"""

SDC = """\
create_clock -name clk -period 2222 [get_ports clk]
set power_good_ports [get_ports -quiet way_power_ack*]
if {[llength $power_good_ports] > 0} {
  # Asynchronous input, sampled by the first flop of the synchronizer only
  set_false_path -from $power_good_ports
}
"""

WRITTEN_SDC = """\
current_design bw_slice
create_clock -name clk -period 2222.0000 [get_ports {clk}]
set_clock_uncertainty -hold 55.0000 clk
set_propagated_clock [get_clocks {clk}]
"""

VIOLATION = """\
violation type: Short
	srcs: net:n1 net:n2
	bbox = (1.2030, 1.2060) - (1.2180, 1.2240) on Layer M2
"""

RPT = "reports/6_signoff.rpt"
ROUTER = "reports/5_route_drc.rpt"
FILL = "reports/6_drc.rpt"
WRITTEN = "reports/6_signoff.sdc"
FILES = {RPT: SIGNOFF, ROUTER: "", FILL: "", WRITTEN: WRITTEN_SDC, "config.mk": CONFIG, "slice.sdc": SDC}


def run_report(folder, files, config=None):
    for name, text in files.items():
        if text is None:
            continue
        path = folder / name
        path.parent.mkdir(parents=True, exist_ok=True)
        if isinstance(text, bytes):
            path.write_bytes(text)
        else:
            path.write_text(text)
    command = [sys.executable, str(SCRIPT), str(folder / "reports"), str(config or folder / "config.mk")]
    result = subprocess.run(command, capture_output=True, text=True, timeout=120)
    print(result.stdout + result.stderr)
    return result


def edited(name, *changes):
    """The passing files with each (old, new) replacement made once in the named file."""
    files = dict(FILES)
    for old, new in changes:
        assert old in files[name], f"{old!r} is not in {name}"
        files[name] = files[name].replace(old, new, 1)
    return files


def replaced(name, text):
    """The passing files with one file replaced, or left out for None."""
    return {**FILES, name: text}


# Each case: the files, and the failure that the report must print
CASES = {
    # Slack, verdict and the worst slack of the corner
    "violated_at_zero": (edited(RPT, ("hold WC slack 52.500 MET", "hold WC slack 0.000 VIOLATED"),
                                ("hold WC worst slack 52.500", "hold WC worst slack -0.000")),
                         "hold at WC is VIOLATED (0.000 ps)"),
    "worst_slack_minus_zero": (edited(RPT, ("hold BC slack 26.300 MET", "hold BC slack 0.000 MET"),
                                      ("hold BC worst slack 26.300", "hold BC worst slack -0.000")),
                               "hold worst slack at BC is negative (-0.000 ps)"),
    "negative_path_slack": (edited(RPT, ("setup BC slack 519.500 MET", "setup BC slack -0.001 MET"),
                                   ("setup BC worst slack 519.500", "setup BC worst slack -0.001")),
                            "setup slack at BC is negative (-0.001 ps)"),
    "worse_group_behind": (edited(RPT, ("hold WC worst slack 52.500", "hold WC worst slack -75.900")),
                           "hold at WC: the worst path has 52.500 ps but the corner's worst slack is "
                           "-75.900 ps"),
    "paths_disagree": (edited(RPT, ("setup WC worst slack 54.600", "setup WC worst slack 54.630")),
                       "setup at WC: the worst path has 54.600 ps"),
    "no_worst_slack": (edited(RPT, ("setup BC worst slack 519.500\n", "")),
                       "no figure for setup worst slack at BC"),
    "no_path_slack": (edited(RPT, ("hold WC slack 52.500 MET\n", "")), "no figure for hold slack at WC"),

    # Figures that are missing, malformed, repeated or of an unknown corner
    "no_clock_mode": (edited(RPT, ("hold clock BC propagated\n", "")), "no figure for hold clock at BC"),
    "no_unconstrained_count": (edited(RPT, ("unconstrained endpoints 0\n", "")),
                               "no figure for unconstrained endpoints"),
    "no_latency": (edited(RPT, ("clock latency BC 381.8 626.1\n", "")), "no figure for clock latency at BC"),
    "no_drc_count": (edited(RPT, ("drc violations 0\n", "")), "no figure for DRC violations after fill"),
    "slack_without_verdict": (edited(RPT, ("setup WC slack 54.600 MET", "setup WC slack 54.600")),
                              "unparsed line 'setup WC slack 54.600'"),
    "malformed_number": (edited(RPT, ("hold uncertainty WC 55.000", "hold uncertainty WC 1.2.3")),
                         "unparsed line 'hold uncertainty WC 1.2.3'"),
    "number_without_point": (edited(RPT, ("hold uncertainty WC 55.000", "hold uncertainty WC 55")),
                             "unparsed line 'hold uncertainty WC 55'"),
    "value_none": (edited(RPT, ("clock latency WC 613.9 1032.7", "clock latency WC none none")),
                   "unparsed line 'clock latency WC none none'"),
    "drc_count_none": (edited(RPT, ("drc violations 0", "drc violations none")),
                       "unparsed line 'drc violations none'"),
    "blank_line": (edited(RPT, ("port delays complete\n", "port delays complete\n\n")), "unparsed line ''"),
    "binary_report": (replaced(RPT, b"\xff\xfe\x00"), "cannot read"),
    "repeated_line": (edited(RPT, ("hold BC slack 26.300 MET\n",
                                   "hold BC slack -5.000 VIOLATED\nhold BC slack 26.300 MET\n")),
                      "repeated line 'hold BC slack 26.300 MET'"),
    "repeated_count": (edited(RPT, ("drc violations 0\n", "drc violations 3\ndrc violations 0\n")),
                       "repeated line 'drc violations 0'"),
    "corner_not_listed": (edited(RPT, ("setup BC slack 519.500 MET\n",
                                       "setup BC slack 519.500 MET\nsetup TC slack -30.000 VIOLATED\n")),
                          "corner TC is not one of CORNERS (WC BC)"),
    "report_missing": (replaced(RPT, None), "6_signoff.rpt is missing"),

    # Corner list and constraints from the settings
    "corner_listed_but_absent": (edited("config.mk", ("CORNERS = WC BC", "CORNERS = WC BC TC")),
                                 "no figure for setup slack at TC"),
    "no_corners_setting": (edited("config.mk", ("export CORNERS = WC BC\n", "")), "sets no CORNERS"),
    "corner_named_twice": (edited("config.mk", ("CORNERS = WC BC", "CORNERS = WC BC WC")),
                           "names a corner twice"),
    "no_sdc_setting": (edited("config.mk", ("export SDC_FILE", "export OTHER_FILE")), "sets no SDC_FILE"),
    "no_config": (replaced("config.mk", None), "config.mk is missing"),
    "broken_config": (replaced("config.mk", "export CORNERS = WC BC\n$(error broken)\n"), "cannot read"),

    # Clock tree and hold uncertainty
    "ideal_clock": (edited(RPT, ("hold clock WC propagated", "hold clock WC ideal")),
                    "hold at WC was timed with an ideal clock"),
    "latency_zero": (edited(RPT, ("clock latency BC 381.8 626.1", "clock latency BC 0.0 0.0")),
                     "clock arrival at BC is not 0 < first <= last (0.0 to 0.0 ps)"),
    "latency_inverted": (edited(RPT, ("clock latency WC 613.9 1032.7", "clock latency WC 1032.7 613.9")),
                         "clock arrival at WC is not 0 < first <= last"),
    "uncertainty_short": (edited(RPT, ("hold uncertainty WC 55.000", "hold uncertainty WC 51.000")),
                          "hold uncertainty 51.000 ps at WC is under 5% of the last clock arrival (1032.7 ps)"),

    # Endpoints, nets and port delays
    "unconstrained_endpoints": (edited(RPT, ("unconstrained endpoints 0", "unconstrained endpoints 2")),
                                "2 unconstrained endpoints"),
    "unrouted_net": (edited(RPT, ("unrouted 0", "unrouted 2")), "2 unrouted nets"),
    "ports_incomplete": (edited(RPT, ("port delays complete", "port delays incomplete")),
                         "some ports lack a minimum or maximum delay"),
    "reference_lost": (edited(RPT, ("without reference pin 0", "without reference pin 4")),
                       "count from the clock port"),

    # Router and sign-off DRC reports
    "fill_violations": ({**edited(RPT, ("drc violations 0", "drc violations 1")), FILL: VIOLATION},
                        "1 DRC violations after fill"),
    "fill_report_disagrees": (replaced(FILL, VIOLATION * 2), "6_drc.rpt lists 2 violations, the check counted 0"),
    "fill_report_unknown": (replaced(FILL, "Total violations: 0\n"), "6_drc.rpt line 1: unrecognised"),
    "fill_report_missing": (replaced(FILL, None), "6_drc.rpt is missing"),
    "router_violation": (replaced(ROUTER, VIOLATION), "1 router DRC violations"),
    "router_report_unknown": (replaced(ROUTER, "no violations found\n"), "5_route_drc.rpt line 1: unrecognised"),
    "router_detail_without_header": (replaced(ROUTER, VIOLATION.split("\n", 1)[1]),
                                      "5_route_drc.rpt line 1: unrecognised"),
    "router_report_missing": (replaced(ROUTER, None), "5_route_drc.rpt is missing"),

    # Timing exceptions in the constraints and in those that the timer applied
    "exception_without_reason": (edited("slice.sdc", ("  # Asynchronous input, sampled by the first flop of "
                                                      "the synchronizer only\n", "")),
                                 "timing exceptions without a reason at SDC lines [4]"),
    "exception_inside_if": (edited("slice.sdc", ("create_clock", "if {1} { set_false_path -to [all_outputs] }\n"
                                                                 "create_clock")),
                            "timing exceptions without a reason at SDC lines [1]"),
    "exception_by_eval": (replaced("slice.sdc", SDC + "eval set_multicycle_path 2 -setup -to [all_outputs]\n"),
                          "timing exceptions without a reason at SDC lines [7]"),
    "clock_groups": (replaced("slice.sdc", SDC + "set_clock_groups -asynchronous -group clk\n"),
                     "timing exceptions without a reason at SDC lines [7]"),
    "applied_not_given": (replaced(WRITTEN, WRITTEN_SDC + "set_max_delay 100.0000 -to [get_ports {out}]\n"),
                          "the timer applied 1 set_max_delay, where the constraints give 0"),
    "applied_more_than_given": (replaced(WRITTEN, WRITTEN_SDC + "set_false_path -from [get_ports {a}]\n"
                                         "set_false_path -to [get_ports {b}]\n"),
                                "the timer applied 2 set_false_path, where the constraints give 1"),
    "written_sdc_missing": (replaced(WRITTEN, None), "6_signoff.sdc is missing"),
    "sdc_missing": (replaced("slice.sdc", None), "slice.sdc is missing"),
}


def test_written_reports_pass(tmp_path):
    result = run_report(tmp_path, FILES)
    assert result.returncode == 0
    assert "setup and hold met at WC, BC" in result.stdout


def test_slacks_one_unit_apart_pass(tmp_path):
    result = run_report(tmp_path, edited(RPT, ("setup WC worst slack 54.600", "setup WC worst slack 54.601")))
    assert result.returncode == 0


def test_applied_exception_with_reason_passes(tmp_path):
    written = WRITTEN_SDC + "set_false_path\\\n    -from [get_ports {way_power_ack[0]}]\n"
    result = run_report(tmp_path, replaced(WRITTEN, written))
    assert result.returncode == 0
    assert "1 set_false_path" in result.stdout


def test_slice_settings_and_constraints(tmp_path):
    """The corners and constraints of the layout's own settings pass with the written reports."""
    result = run_report(tmp_path, replaced("slice.sdc", None), config=REPO / "syn" / "layout" / "config.mk")
    assert result.returncode == 0
    assert f"corners WC BC, constraints {REPO / 'syn' / 'bw_llc.sdc'}" in result.stdout


@pytest.mark.parametrize("case", sorted(CASES))
def test_failure(tmp_path, case):
    files, failure = CASES[case]
    result = run_report(tmp_path, files)
    assert result.returncode == 1
    assert "layout report: FAILED: " in result.stdout
    assert failure in result.stdout
    assert "Traceback" not in result.stdout + result.stderr
