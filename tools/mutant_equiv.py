#!/usr/bin/env python3
"""Prove a surviving mutant equal to the design with gatesyn and eqcheck."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import table  # noqa: E402

LIB_DIR = "platforms/asap7/lib/NLDM"
LIBS = ["asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
        "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
        "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"]
DONT_USE = ["*x1p*_ASAP7*", "*xp*_ASAP7*", "SDF*", "ICG*"]


def run(command, log):
    print("mutant_equiv: " + " ".join(command), flush=True)
    with open(log, "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of dv/tests/cases/mutants/mutants.tsv")
    parser.add_argument("--top", required=True, help="module that holds the mutated line")
    parser.add_argument("--sources", nargs="+", required=True, help="RTL files in order, the mutated one among them")
    parser.add_argument("--param", nargs="*", default=[], help="NAME=VALUE")
    parser.add_argument("--flow-home", required=True, help="OpenROAD flow folder with the ASAP7 platform")
    parser.add_argument("--wall", type=int, default=900, help="wall-clock budget of the proof, s")
    parser.add_argument("--unset-registers", default="fixed",
                        choices=["fixed", "chosen_after_reset", "coupled", "unseen"],
                        help="power-up values of registers that the reset leaves alone")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutant_equiv")
    args = parser.parse_args()

    rows = {row.id: row for row in table.read_table(ROOT)}
    if args.id not in rows:
        sys.exit(f"mutant_equiv: {args.id} is not in the table")
    row = rows[args.id]
    out = (args.out / row.id).resolve()
    shutil.rmtree(out, ignore_errors=True)
    for folder in ("golden", "mutant"):
        (out / folder).mkdir(parents=True)

    # Copy the sources, the mutated file changed in the mutant's copy
    sources = {"golden": [], "mutant": []}
    for source in args.sources:
        path = ROOT / source
        for folder in sources:
            target = out / folder / source
            target.parent.mkdir(parents=True, exist_ok=True)
            lines = path.read_text().splitlines(keepends=True)
            if folder == "mutant" and source == row.file:
                if lines[row.line - 1].strip() != row.old:
                    sys.exit(f"mutant_equiv: line {row.line} of {row.file} no longer reads '{row.old}'")
                indent = lines[row.line - 1][:len(lines[row.line - 1]) - len(lines[row.line - 1].lstrip())]
                lines[row.line - 1] = indent + row.new + "\n"
            target.write_text("".join(lines))
            sources[folder].append(str(target))
    if row.file not in args.sources:
        sys.exit(f"mutant_equiv: {row.file} is not among the sources")

    # Write the golden reference and synthesize the mutant
    params = [f"-G{item}" for item in args.param]
    libs = [f"{args.flow_home}/{LIB_DIR}/{name}" for name in LIBS]
    status = run(["gatesyn", "ref", "--top", args.top, *params, "-o", str(out / "golden" / "ref.v"),
                  "--findings", str(out / "golden" / "findings.txt"), *sources["golden"]], out / "ref.log")
    if status:
        sys.exit(f"mutant_equiv: the reference failed, see {out / 'ref.log'}")
    command = ["gatesyn", "--top", args.top, *params, "--threads", "2", "--same-polarity",
               "--stages", str(out / "mutant" / "st"), "-o", str(out / "mutant" / "net.v")]
    for lib in libs:
        command += ["--lib", lib]
    for pattern in DONT_USE:
        command += ["--dont-use", pattern]
    status = run(command + sources["mutant"], out / "synth.log")
    if status:
        sys.exit(f"mutant_equiv: synthesis of the mutant failed, see {out / 'synth.log'}")

    # Compare from reset, registers free
    job = out / "job.yaml"
    job.write_text(
        "input_paths:\n"
        "  - ['golden/ref.v', 'golden/ref.v.boxes']\n"
        "  - ['mutant/net.v', 'golden/ref.v.boxes']\n"
        f"verilog_design1_top: '{args.top}'\n"
        f"verilog_design2_top: '{args.top}'\n"
        f"liberty_files: [{', '.join(repr(lib) for lib in libs)}]\n"
        "mode: reset\n"
        "reset: {rst_n: 0}\n"
        "reset_cycles: 2\n"
        "clock: ['clk']\n"
        "coarse_cells: true\n"
        "golden_x: free\n"
        f"unset_registers: {args.unset_registers}\n"
        "hints: ['mutant/st']\n"
        f"budget_wall_s: {args.wall}\n"
        "report_json: 'report.json'\n")
    print(f"mutant_equiv: eqcheck --config {job}", flush=True)
    with open(out / "eqcheck.log", "w") as log:
        status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=out, stdout=log,
                                stderr=subprocess.STDOUT).returncode
    verdict = [line for line in (out / "eqcheck.log").read_text().splitlines() if "Verdict" in line]
    print(f"mutant_equiv: {row.id} exit {status}: {verdict[-1] if verdict else 'no verdict'}")
    return 0 if status == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
