#!/usr/bin/env python3
"""One top-level cocotb test on a synthesized netlist, run by poppy_top.py's runner."""

import argparse
import os
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(REPO / "tools"))

from poppy_top import cocotb_env, load_builds, run_one  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--test", required=True, help="MODULE.TEST")
    parser.add_argument("--flow-home", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    cells = args.flow_home / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    for path in [args.netlist] + models:
        if not path.is_file():
            sys.exit(f"netlist top: FAILED, {path} is missing")

    # The netlist has no commit records, so the scoreboard is off and the flat memory check stays
    os.environ["BW_TB_SCOREBOARD"] = "0"
    env, vpi = cocotb_env()
    sources = [str(REPO / "rtl" / "pkg" / "bw_pkg.sv"), str(args.netlist.resolve()),
               "-F", str(REPO / "rtl" / "asap7_models.f"), *map(str, models),
               "-DBW_TB_NETLIST", "-nospecify"]
    builds, _ = load_builds()
    module, test = args.test.split(".")
    print(f"netlist top: {args.test} on {args.netlist}, build {args.build}, logs in {args.out}", flush=True)
    name, passed, message = run_one(builds[args.build], module, test, args.out.resolve(), env, vpi, sources)
    print(f"netlist top: {'PASSED' if passed else 'FAILED'} {name}: {message}", flush=True)
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
