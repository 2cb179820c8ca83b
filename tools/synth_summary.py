#!/usr/bin/env python3
"""Synthesis summary table."""

import re
import sys
from pathlib import Path

REPORTS = ("synth.log", "cells.rpt", "area.rpt", "wns.rpt", "tns.rpt", "worst_path.rpt",
           "worst_internal.rpt")
CELL_LINE = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+cells\s*$")
MACRO_LINE = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(fake\w+)\s*$")
ESTIMATE = re.compile(r"\[FLOW-040\] .*the clock of (\d+) ps is (met with|missed by) (\d+) ps")
PATH_STEP = re.compile(r"^\s*[\d.]+\s+([\d.]+)\s+[v^]\s+(\d+)\s+[\d.]+\s+([\d.]+)\s+(.+?) \((\w+)\)")


# SDC-002 notes that synthesis applied a constraint in a narrower form. These two are expected
# from syn/bw_llc.sdc: the boundary register is picked by ref_name before the netlist has cells, and
# a port delay with -reference_pin counts from the clock at that pin. Any other SDC-002 fails.
KNOWN_SDC_NOTES = (
    re.compile(r"the ref_name of a register that has no cell yet is 'register'"),
    re.compile(r"set_(input|output)_delay: -reference_pin is read as the clock at that pin"),
)


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def parse_path(text, name):
    endpoint = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)", text, re.M)
    startpoint = re.search(r"^Startpoint (\S+),", text, re.M)
    if not endpoint or not startpoint:
        raise ReportError(f"{name}: no endpoint or startpoint")
    steps = [PATH_STEP.match(line) for line in text.splitlines()]
    steps = [step for step in steps if step]
    logic = [step.group(5) for step in steps[1:]]
    fanout = max((int(step.group(2)) for step in steps), default=0)
    slew = max((float(step.group(3)) for step in steps), default=0.0)
    return {
        "slack": float(endpoint.group(2)),
        "start": startpoint.group(1),
        "end": endpoint.group(1),
        "depth": len(logic),
        "fanout": fanout,
        "slew": slew,
        "cells": logic,
    }


def summarize(folder):
    log = read(folder, "synth.log")
    if "ERROR" in log:
        raise ReportError(f"{folder}/synth.log has ERROR")
    for line in log.splitlines():
        if "SDC-002" in line and not any(note.search(line) for note in KNOWN_SDC_NOTES):
            raise ReportError(f"{folder}/synth.log has SDC-002: {line.strip()}")
    if not re.search(r"^synth: \S+ done$", log, re.M):
        raise ReportError(f"{folder}/synth.log does not end with the run's last step")
    cells = None
    macros = {}
    for line in read(folder, "cells.rpt").splitlines():
        match = CELL_LINE.match(line)
        if match:
            cells = (int(match.group(1)), float(match.group(2)))
        match = MACRO_LINE.match(line)
        if match:
            macros[match.group(2)] = int(match.group(1))
    if cells is None:
        raise ReportError(f"{folder}/cells.rpt has no cell count")
    area = re.search(r"^area ([\d.]+)", read(folder, "area.rpt"), re.M)
    wns = re.search(r"^worst slack (-?[\d.]+)", read(folder, "wns.rpt"), re.M)
    tns = re.search(r"^tns (-?[\d.]+)", read(folder, "tns.rpt"), re.M)
    estimate = ESTIMATE.search(log)
    for label, found in (("area.rpt", area), ("wns.rpt", wns), ("tns.rpt", tns),
                         ("the synthesis estimate", estimate)):
        if not found:
            raise ReportError(f"{folder}: no figure in {label}")
    stages = parse_stages(folder)
    spare = int(estimate.group(3)) * (1 if estimate.group(2) == "met with" else -1)
    return {
        "cells": cells[0],
        "macros": macros,
        "area": float(area.group(1)),
        "wns": float(wns.group(1)),
        "tns": float(tns.group(1)),
        "estimate": spare,
        "worst": parse_path(read(folder, "worst_path.rpt"), f"{folder}/worst_path.rpt"),
        "internal": parse_path(read(folder, "worst_internal.rpt"),
                               f"{folder}/worst_internal.rpt"),
        "stages": stages,
    }


def parse_stages(folder):
    path = folder / "stages.rpt"
    if not path.is_file():
        return {}
    text = path.read_text()
    if not re.search(r"^stages: \d+ reported", text, re.M) or "ERROR" in text:
        raise ReportError(f"{path} did not finish")
    stages = {}
    for block in re.split(r"^stage ", text, flags=re.M)[1:]:
        label = block.split(":", 1)[0]
        stages[label] = parse_path(block, f"{path} {label}")
    return stages


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: synth_summary.py OUT_DIR UNIT..")
    out = Path(sys.argv[1])
    failed = []
    rows = []
    for unit in sys.argv[2:]:
        print(f"summary: reading {out / unit}")
        try:
            result = summarize(out / unit)
        except ReportError as error:
            print(f"summary: {unit} FAILED: {error}")
            failed.append(unit)
            continue
        rows.append((unit, result))
        if result["wns"] < 0 or result["estimate"] < 0:
            failed.append(unit)

    # Print one line per unit, then the worst paths
    print()
    print(f"{'unit':<12}{'cells':>10}{'area um2':>12}{'macros':>8}{'WNS ps':>10}{'TNS ps':>13}"
          f"{'estimate ps':>13}{'reg-reg ps':>12}")
    for unit, result in rows:
        print(f"{unit:<12}{result['cells']:>10}{result['area']:>12.0f}"
              f"{sum(result['macros'].values()):>8}{result['wns']:>10.1f}{result['tns']:>13.1f}"
              f"{result['estimate']:>13}{result['internal']['slack']:>12.1f}")
    for unit, result in rows:
        for kind in ("worst", "internal"):
            path = result[kind]
            print(f"{unit} {kind}: {path['slack']:.1f} ps, {path['start']} -> {path['end']}, "
                  f"{path['depth']} cells, fan-out up to {path['fanout']}, slew up to "
                  f"{path['slew']:.0f} ps")
        for label, path in result["stages"].items():
            print(f"{unit} stage {label}: {path['slack']:.1f} ps, {path['start']} -> {path['end']}, "
                  f"{path['depth']} cells")
    (out / "summary.txt").write_text("\n".join(f"{unit} {result}" for unit, result in rows) + "\n")

    if failed:
        print(f"\nsummary: FAILED: {' '.join(failed)} (missing reports or negative slack)")
        sys.exit(1)
    print("\nsummary: every unit meets the clock")


if __name__ == "__main__":
    main()
