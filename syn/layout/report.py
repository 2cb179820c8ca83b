#!/usr/bin/env python3
"""Layout sign-off figures."""

import os
import re
import subprocess
import sys
from pathlib import Path

NUMBER = r"-?\d+\.\d+"
COUNT = r"\d+"
CORNER = r"\w+"

# Each line of the sign-off report and how many of its leading groups name it. The other groups
# hold its values.
LINES = {
    "nets": (re.compile(rf"nets routed ({COUNT}) unrouted ({COUNT})"), 0),
    "drc": (re.compile(rf"drc violations ({COUNT})"), 0),
    "ports": (re.compile(r"port delays (complete|incomplete)"), 0),
    "references": (re.compile(rf"port delays without reference pin ({COUNT})"), 0),
    "unconstrained": (re.compile(rf"unconstrained endpoints ({COUNT})"), 0),
    "slack": (re.compile(rf"(setup|hold) ({CORNER}) slack ({NUMBER}) (MET|VIOLATED)"), 2),
    "worst": (re.compile(rf"(setup|hold) ({CORNER}) worst slack ({NUMBER})"), 2),
    "clock": (re.compile(rf"hold clock ({CORNER}) (propagated|ideal)"), 1),
    "uncertainty": (re.compile(rf"hold uncertainty ({CORNER}) ({NUMBER})"), 1),
    "latency": (re.compile(rf"clock latency ({CORNER}) ({NUMBER}) ({NUMBER})"), 1),
}
LABELS = {
    "nets": "routed nets",
    "drc": "DRC violations after fill",
    "ports": "port delays",
    "references": "port delays without reference pin",
    "unconstrained": "unconstrained endpoints",
    "slack": "{} slack",
    "worst": "{} worst slack",
    "clock": "hold clock",
    "uncertainty": "hold uncertainty",
    "latency": "clock latency",
}
CHECKS = ("setup", "hold")
HOLD_SHARE = 0.05

# Two slacks printed to 3 decimals from the same path may differ by one unit in the last place
SLACK_TOLERANCE = 0.0011

EXCEPTION_NAMES = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
                   "set_disable_timing", "set_case_analysis", "set_clock_groups")
EXCEPTIONS = re.compile(r"(?<![\w-])(" + "|".join(EXCEPTION_NAMES) + r")(?![\w-])")

DRC_HEADER = re.compile(r"violation type: \S.*")
DRC_DETAIL = re.compile(r"\s+(srcs: .*|bbox = \(.+\) - \(.+\) on Layer \S+|comment: .*)")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        return path.read_text()
    except (OSError, UnicodeDecodeError) as error:
        raise ReportError(f"cannot read {path}: {error}") from None


def number(text):
    try:
        return float(text)
    except ValueError:
        raise ReportError(f"malformed number {text!r}") from None


def negative(text):
    """True for any value printed with a minus sign, -0.000 included."""
    return text.startswith("-")


def settings(config):
    """CORNERS and SDC_FILE as make reads them from the layout settings."""
    if not config.is_file():
        raise ReportError(f"{config} is missing")
    names = ("CORNERS", "SDC_FILE")

    # Drop the calling make's flags, so that this make takes no job slots and no variables of it
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    command = ["make", "--no-print-directory", "-s", "-f", str(config),
               "--eval", "print-%: ; @echo '$*=$($*)'", *[f"print-{name}" for name in names]]
    try:
        result = subprocess.run(command, capture_output=True, text=True, env=environment,
                                timeout=60)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise ReportError(f"cannot read {config}: {error}") from None
    if result.returncode != 0:
        raise ReportError(f"cannot read {config}: {result.stderr.strip()}")
    values = dict(line.partition("=")[::2] for line in result.stdout.splitlines())
    corners = values.get("CORNERS", "").split()
    sdc = values.get("SDC_FILE", "").strip()
    if not corners:
        raise ReportError(f"{config} sets no CORNERS")
    if len(set(corners)) != len(corners):
        raise ReportError(f"{config} names a corner twice in CORNERS")
    if not sdc:
        raise ReportError(f"{config} sets no SDC_FILE")
    return corners, Path(sdc).resolve()


def signoff(reports, corners):
    """Values of each line of 6_signoff.rpt, by its kind and the check and corner it names."""
    entries = {}
    for line in read(reports / "6_signoff.rpt").splitlines():
        for kind, (pattern, names) in LINES.items():
            match = pattern.fullmatch(line)
            if match:
                break
        else:
            raise ReportError(f"6_signoff.rpt: unparsed line {line!r}")
        groups = match.groups()
        key = (kind, *groups[:names])
        if key in entries:
            raise ReportError(f"6_signoff.rpt: repeated line {line!r}")
        corner = groups[names - 1] if names else None
        if corner is not None and corner not in corners:
            raise ReportError(f"6_signoff.rpt: corner {corner} is not one of CORNERS "
                              f"({' '.join(corners)}) in {line!r}")
        entries[key] = groups[names:]
    return entries


def drc_count(path):
    """Number of violations in a report of the router's format; other content is an error."""
    count = 0
    for row, line in enumerate(read(path).splitlines(), 1):
        if DRC_HEADER.fullmatch(line):
            count += 1
        elif not (line.strip() == "" or (count and DRC_DETAIL.fullmatch(line))):
            raise ReportError(f"{path.name} line {row}: unrecognised {line!r}")
    return count


def exceptions(sdc, written):
    """Lines of exceptions without a reason, and the count of each kind given and applied."""
    lines = read(sdc).splitlines()
    unexplained = []
    given = {}
    for row, line in enumerate(lines):
        command = line.split(";#")[0]
        if command.lstrip().startswith("#"):
            continue
        found = EXCEPTIONS.findall(command)
        for name in found:
            given[name] = given.get(name, 0) + 1
        above = lines[row - 1].strip() if row else ""
        if found and not above.startswith("#"):
            unexplained.append(row + 1)
    applied = {}
    for line in read(written).splitlines():
        match = EXCEPTIONS.match(line.lstrip())
        if match:
            applied[match.group(1)] = applied.get(match.group(1), 0) + 1
    return unexplained, given, applied


def judge(entries, corners, router, fill_listed, unexplained, given, applied):
    """Printable figures and the list of failures."""
    figures = []
    failures = []

    def value(*key):
        if key not in entries:
            kind, names = key[0], key[1:]
            label = LABELS[kind].format(*names[:1])
            failures.append(f"no figure for {label}" + (f" at {names[-1]}" if names else ""))
        return entries.get(key)

    nets = value("nets")
    if nets:
        figures += [("routed nets", nets[0]), ("unrouted nets", nets[1])]
        if int(nets[1]):
            failures.append(f"{nets[1]} unrouted nets")
    figures.append(("router DRC violations", router))
    if router:
        failures.append(f"{router} router DRC violations")
    drc = value("drc")
    if drc:
        figures.append(("DRC violations after fill", drc[0]))
        if int(drc[0]):
            failures.append(f"{drc[0]} DRC violations after fill")
        if int(drc[0]) != fill_listed:
            failures.append(f"6_drc.rpt lists {fill_listed} violations, the check counted {drc[0]}")
    ports = value("ports")
    if ports:
        figures.append(("port delays", ports[0]))
        if ports[0] != "complete":
            failures.append("some ports lack a minimum or maximum delay")
    references = value("references")
    if references:
        figures.append(("port delays without reference", references[0]))
        if int(references[0]):
            failures.append("some port delays count from the clock port, not from the clock tree")
    unconstrained = value("unconstrained")
    if unconstrained:
        figures.append(("unconstrained endpoints", unconstrained[0]))
        if int(unconstrained[0]):
            failures.append(f"{unconstrained[0]} unconstrained endpoints, listed in "
                            "6_signoff_paths.rpt")

    for corner in corners:
        for check in CHECKS:
            path = value("slack", check, corner)
            worst = value("worst", check, corner)
            if path:
                figures.append((f"{check} slack {corner} (ps)", f"{path[0]} ({path[1]})"))
                if path[1] == "VIOLATED":
                    failures.append(f"{check} at {corner} is VIOLATED ({path[0]} ps)")
                elif negative(path[0]):
                    failures.append(f"{check} slack at {corner} is negative ({path[0]} ps)")
            if worst:
                figures.append((f"{check} worst slack {corner} (ps)", worst[0]))
                if negative(worst[0]):
                    failures.append(f"{check} worst slack at {corner} is negative ({worst[0]} ps)")
            if path and worst and abs(number(path[0]) - number(worst[0])) > SLACK_TOLERANCE:
                failures.append(f"{check} at {corner}: the worst path has {path[0]} ps but the "
                                f"corner's worst slack is {worst[0]} ps")

        mode = value("clock", corner)
        if mode:
            figures.append((f"hold clock {corner}", mode[0]))
            if mode[0] != "propagated":
                failures.append(f"hold at {corner} was timed with an ideal clock")

        # Hold uncertainty must cover its share of each corner's clock tree
        uncertainty = value("uncertainty", corner)
        latency = value("latency", corner)
        if uncertainty:
            figures.append((f"hold uncertainty {corner} (ps)", uncertainty[0]))
        if latency:
            figures.append((f"clock arrival {corner} (ps)", f"{latency[0]} to {latency[1]}"))
            first, last = number(latency[0]), number(latency[1])
            if not 0 < first <= last:
                failures.append(f"clock arrival at {corner} is not 0 < first <= last "
                                f"({latency[0]} to {latency[1]} ps)")
        if uncertainty and latency and number(uncertainty[0]) < HOLD_SHARE * number(latency[1]):
            failures.append(f"hold uncertainty {uncertainty[0]} ps at {corner} is under "
                            f"{HOLD_SHARE:.0%} of the last clock arrival ({latency[1]} ps)")

    figures.append(("timing exceptions applied",
                    ", ".join(f"{count} {name}" for name, count in sorted(applied.items()))
                    or "none"))
    if unexplained:
        failures.append(f"timing exceptions without a reason at SDC lines {unexplained}")
    for name, count in sorted(applied.items()):
        if count > given.get(name, 0):
            failures.append(f"the timer applied {count} {name}, where the constraints give "
                            f"{given.get(name, 0)}")
    return figures, failures


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: report.py REPORT_DIR LAYOUT_CONFIG")
    reports = Path(sys.argv[1])
    print(f"layout report: reading {reports}")
    try:
        corners, sdc = settings(Path(sys.argv[2]))
        print(f"layout report: corners {' '.join(corners)}, constraints {sdc}")
        entries = signoff(reports, corners)
        router = drc_count(reports / "5_route_drc.rpt")
        fill_listed = drc_count(reports / "6_drc.rpt")
        unexplained, given, applied = exceptions(sdc, reports / "6_signoff.sdc")
        figures, failures = judge(entries, corners, router, fill_listed, unexplained, given,
                                  applied)
    except ReportError as error:
        print(f"layout report: FAILED: {error}")
        sys.exit(1)

    # Print every figure, then the failures
    for name, value in figures:
        print(f"  {name:<32} {value}")
    if failures:
        for failure in failures:
            print(f"layout report: FAILED: {failure}")
        sys.exit(1)
    print(f"layout report: every net routed, no DRC violation, every endpoint timed, setup and "
          f"hold met at {', '.join(corners)} on the propagated clock, hold uncertainty covers "
          f"each corner's clock tree")


if __name__ == "__main__":
    main()
