#!/usr/bin/env python3
"""Prove the routed netlist of the layout equal to its RTL with gatesyn's reference and eqcheck.

The proof has two jobs: the routed netlist against the synthesized one, register by register, and
the synthesized netlist against the reference of the RTL, guided by the stage files of synthesis.
"""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
LIB_DIR = "platforms/asap7/lib/NLDM"
LIBS = ["asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
        "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
        "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"]
MACROS = ["fakeram7_2048x39", "fakeram7_256x256", "fakeram7_256x32", "fakeram7_256x34", "fakeram7_128x64",
          "fakeram7_64x256", "fakeregfile_128x64", "fakeregfile_64x64", "fakeregfile_32x46"]


def run(command, log, cwd=None):
    print("layout equiv: " + " ".join(command), flush=True)
    with open(log, "w") as out:
        return subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT).returncode


def prove(out, name, golden, candidate, top, libs, keys, wall, memory):
    """Run one eqcheck job in out; return True on a proof."""
    (out / f"{name}.yaml").write_text(
        "input_paths:\n"
        f"  - ['{golden}']\n"
        f"  - ['{candidate}']\n"
        f"verilog_design1_top: '{top}'\n"
        f"verilog_design2_top: '{top}'\n"
        f"liberty_files: [{', '.join(repr(lib) for lib in libs)}]\n"
        + "".join(f"{key}: {value}\n" for key, value in keys.items())
        + "clock: ['clk']\n"
        "threads: 2\n"
        f"budget_wall_s: {wall}\n"
        f"budget_rss_gb: {memory}\n"
        f"report_json: '{name}.json'\n")
    status = run(["eqcheck", "--config", f"{name}.yaml"], out / f"{name}.log", cwd=out)
    verdict = [line for line in (out / f"{name}.log").read_text().splitlines() if "Verdict" in line]
    print(f"layout equiv: {name}: eqcheck exit {status}: {verdict[-1] if verdict else 'no verdict'}",
          flush=True)
    return status == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True, help="routed netlist")
    parser.add_argument("--synth-netlist", type=Path, required=True)
    parser.add_argument("--stages", type=Path, required=True, help="stage files of the synthesis run")
    parser.add_argument("--top", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--flow-home", required=True)
    parser.add_argument("--wall", type=int, default=3000, help="wall-clock budget of each job, s")
    parser.add_argument("--memory", type=int, default=10, help="memory budget of each job, GB")
    parser.add_argument("--job", choices=["both", "layout", "synthesis"], default="both",
                        help="run one job alone; only both together make the proof")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    for path in (args.netlist, args.synth_netlist, args.stages):
        if not path.exists():
            sys.exit(f"layout equiv: FAILED, {path} is missing")
    out = args.out.resolve()
    shutil.rmtree(out, ignore_errors=True)
    for folder in ("golden", "synth", "layout"):
        (out / folder).mkdir(parents=True)

    # Copy the inputs one folder below the jobs, because eqcheck refuses links and its own folder
    shutil.copyfile(args.netlist, out / "layout" / "net.v")
    shutil.copyfile(args.synth_netlist, out / "synth" / "net.v")
    shutil.copytree(args.stages, out / "synth" / "st")

    # Write the reference of the RTL, with the macros declared by their models and kept as black boxes
    params = [f"-G{item}" for item in args.param]
    boxes = [word for macro in MACROS for word in ("--blackbox", macro)]
    status = run(["gatesyn", "ref", "--top", args.top, *params, "-D", "BW_ASAP7_MACROS", *boxes,
                  "-o", str(out / "golden" / "ref.v"), "--findings", str(out / "golden" / "findings.txt"),
                  "-F", str(ROOT / "rtl" / "bw_llc.f"), "-F", str(ROOT / "rtl" / "asap7_macros.f"),
                  "-F", str(ROOT / "rtl" / "asap7_models.f")],
                 out / "ref.log")
    if status:
        sys.exit(f"layout equiv: FAILED, the reference was not written, see {out / 'ref.log'}")
    kinds = sorted({line.split()[0] for line in (out / "golden" / "findings.txt").read_text().splitlines()
                    if line.strip()})
    print(f"layout equiv: reference findings: {', '.join(kinds) or 'none'}", flush=True)

    # The macro libraries declare the macros, which the stage files name without a declaration
    libs = [f"{args.flow_home}/{LIB_DIR}/{name}" for name in LIBS + [f"{macro}.lib" for macro in MACROS]]

    # Routed against synthesized, register by register
    layout = args.job != "synthesis" and prove(out, "layout", "synth/net.v", "layout/net.v", args.top,
                                               libs, {}, args.wall, args.memory)

    # Synthesized against the RTL. Reads past the end of arrays of 48 entries are x in the reference
    # and any value in the netlist, so an x of the reference lets any value pass.
    synthesis_keys = {"mode": "replace", "golden_x": "dont_care", "coarse_cells": "true",
                      "hints": "['synth/st']"}
    synthesis = args.job != "layout" and prove(out, "synthesis", "golden/ref.v", "synth/net.v", args.top,
                                               libs, synthesis_keys, args.wall, args.memory)

    if args.job != "both":
        passed = layout or synthesis
        sys.exit(f"layout equiv: the {args.job} job {'passed' if passed else 'FAILED'}; the other job was "
                 "not run, so nothing is proved against the RTL")
    if not (layout and synthesis):
        sys.exit("layout equiv: FAILED, only exit 0 of both jobs is a proof, see the logs in " + str(out))
    print("layout equiv: PASSED, the routed netlist is equal to the RTL")


if __name__ == "__main__":
    main()
