#!/usr/bin/env python3
"""Layout sign-off figures."""

import re
import sys
from pathlib import Path

LINES = {
    "nets": re.compile(r"^nets routed (\d+) unrouted (\d+)$"),
    "drc": re.compile(r"^drc violations (\d+)$"),
    "ports": re.compile(r"^port delays (complete|incomplete)$"),
    "references": re.compile(r"^port delays without reference pin (\d+)$"),
    "slack": re.compile(r"^(setup|hold) (\w+) slack (-?[\d.]+)$"),
    "uncertainty": re.compile(r"^hold uncertainty (\w+) (-?[\d.]+)$"),
    "latency": re.compile(r"^clock latency (\w+) (-?[\d.]+) (-?[\d.]+)$"),
}
CORNERS = ("WC", "BC")
HOLD_SHARE = 0.05
EXCEPTIONS = re.compile(r"^\s*(set_false_path|set_multicycle_path|set_max_delay|set_min_delay"
                        r"|set_disable_timing|set_case_analysis)\b")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def signoff(reports):
    figures = {}
    for line in read(reports / "6_signoff.rpt").splitlines():
        for kind, pattern in LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"6_signoff.rpt: unparsed line {line!r}")
        if kind == "nets":
            figures["routed nets"] = int(match.group(1))
            figures["unrouted nets"] = int(match.group(2))
        elif kind == "drc":
            figures["DRC violations after fill"] = int(match.group(1))
        elif kind == "ports":
            figures["port delays"] = match.group(1)
        elif kind == "references":
            figures["port delays without reference"] = int(match.group(1))
        elif kind == "uncertainty":
            figures[f"hold uncertainty {match.group(1)} (ps)"] = float(match.group(2))
        elif kind == "latency":
            figures[f"first clock arrival {match.group(1)} (ps)"] = float(match.group(2))
            figures[f"last clock arrival {match.group(1)} (ps)"] = float(match.group(3))
        else:
            figures[f"{match.group(1)} slack {match.group(2)} (ps)"] = float(match.group(3))
    return figures


def router_drc(reports):
    text = read(reports / "5_route_drc.rpt")
    return len(re.findall(r"^\s*violation type:", text, re.M))


def unexplained_exceptions(sdc):
    lines = read(sdc).splitlines()
    missing = []
    for number, line in enumerate(lines):
        if EXCEPTIONS.match(line):
            above = lines[number - 1].strip() if number else ""
            if not above.startswith("#"):
                missing.append(number + 1)
    return missing


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: report.py REPORT_DIR SDC")
    reports = Path(sys.argv[1])
    print(f"layout report: reading {reports}")
    try:
        figures = signoff(reports)
        figures["router DRC violations"] = router_drc(reports)
        missing = unexplained_exceptions(Path(sys.argv[2]))
    except ReportError as error:
        print(f"layout report: FAILED: {error}")
        sys.exit(1)

    # Print every figure, then judge them
    for name, value in figures.items():
        print(f"  {name:<28} {value}")
    failures = []
    expected = [f"{check} slack {corner} (ps)" for corner in CORNERS for check in ("setup", "hold")]
    clock = [f"{name} {corner} (ps)" for corner in CORNERS
             for name in ("hold uncertainty", "last clock arrival")]
    for name in expected + clock + ["routed nets", "port delays", "port delays without reference",
                                    "DRC violations after fill"]:
        if name not in figures:
            failures.append(f"no figure for {name}")
    for name in expected:
        if name in figures and figures[name] < 0:
            failures.append(f"{name} is negative")

    # Hold uncertainty must cover its share of each corner's clock tree
    for corner in CORNERS:
        uncertainty = figures.get(f"hold uncertainty {corner} (ps)")
        latest = figures.get(f"last clock arrival {corner} (ps)")
        if uncertainty is not None and latest is not None and uncertainty < HOLD_SHARE * latest:
            failures.append(f"hold uncertainty {uncertainty} ps at {corner} is under "
                            f"{HOLD_SHARE:.0%} of the last clock arrival ({latest} ps)")
    for name in ("unrouted nets", "router DRC violations", "DRC violations after fill"):
        if figures.get(name, 0):
            failures.append(f"{figures[name]} {name}")
    if figures.get("port delays") != "complete":
        failures.append("some ports lack a minimum or maximum delay")
    if figures.get("port delays without reference", 0):
        failures.append("some port delays count from the clock port, not from the clock tree")
    if missing:
        failures.append(f"timing exceptions without a reason at SDC lines {missing}")

    if failures:
        for failure in failures:
            print(f"layout report: FAILED: {failure}")
        sys.exit(1)
    print("layout report: every net routed, no DRC violation, setup and hold met at both corners, "
          "hold uncertainty covers each corner's clock tree")


if __name__ == "__main__":
    main()
