#!/usr/bin/env python3
"""Equivalence of the routed 256 KiB slice and its RTL, unit by unit."""

import argparse
import filecmp
import json
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
LIB_DIR = "platforms/asap7/lib/NLDM"
LIBS = ["asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
        "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz", "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
        "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"]
MACROS = ["fakeram7_2048x39", "fakeram7_256x256", "fakeram7_256x32", "fakeram7_256x34", "fakeram7_128x64",
          "fakeram7_64x256", "fakeregfile_128x64", "fakeregfile_64x64", "fakeregfile_32x46"]
SOURCES = ["-F", str(ROOT / "rtl" / "bw_llc.f"), "-F", str(ROOT / "rtl" / "asap7_macros.f"),
           "-F", str(ROOT / "rtl" / "asap7_models.f")]

MODULE = re.compile(r"^module (\S+)\(.*?^endmodule\n", re.M | re.S)
INSTANCE = re.compile(r"^  (\S+) (\\\S+ |\S+) \($", re.M)
BOX_NOTE = re.compile(r"^// (\S+): (\S+) #\((.*)\)$", re.M)
BOX_PARAM = re.compile(r"\.(\w+)\(([^()]*)\)")


def say(text):
    print(f"equiv: {text}", flush=True)


def base_name(variant):
    """RTL module of a kept module: bw_out_q$1 and bw_ram_1rw_asap7__1ada65b5 are variants."""
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", variant)


def job_name(parent, instance):
    """Job name from the instance path: pipe_tags_way_10_ram for g_way[10].u_ram.g_macro.u_asap7 in pipe_tags."""
    words = [re.sub(r"^[ug]_", "", part) for part in instance.strip().lstrip("\\").split(".")]
    words = [word for word in words if word not in ("macro", "asap7")]
    return re.sub(r"[\W_]+", "_", "_".join(([parent] if parent else []) + words)).strip("_")


def reference(out, name, module, params, boxes):
    """Write the reference of one RTL module with the given modules kept as boxes."""
    golden = out / "golden"
    command = ["gatesyn", "ref", "--top", module, *[f"-G{key}={value}" for key, value in params],
               "-D", "BW_ASAP7_MACROS", *[word for box in boxes for word in ("--blackbox", box)],
               "--boxes-by-parameters", "-o", str(golden / f"{name}.v"),
               "--findings", str(golden / f"{name}.findings"), *SOURCES]
    with open(out / "logs" / f"{name}.ref.log", "w") as log:
        status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
    if status:
        sys.exit(f"equiv: FAILED, no reference of {module} for {name}, see {out / 'logs' / (name + '.ref.log')}")
    text = (golden / f"{name}.v").read_text()
    box_file = golden / f"{name}.v.boxes"
    notes = box_file.read_text() if box_file.exists() else ""
    kinds = {line.split()[0] for line in (golden / f"{name}.findings").read_text().splitlines() if line.strip()}
    box_types = {match.group(1): (match.group(2), BOX_PARAM.findall(match.group(3)))
                 for match in BOX_NOTE.finditer(notes)}
    for box in MODULE.findall(notes):
        box_types.setdefault(box, (box, []))
    instances = {instance: box for box, instance in INSTANCE.findall(text) if box in box_types}
    return box_types, instances, kinds


def plan(out, units_text, top, params):
    """Walk the units netlist from the top, pair each kept instance with a box of the reference and
    write the reference and candidate of every unit job."""
    modules = {match.group(1): match.group(0) for match in MODULE.finditer(units_text)}
    if top not in modules:
        sys.exit(f"equiv: FAILED, the units netlist has no module {top}")
    variants = sorted(name for name in modules if name != top)
    kept = sorted({base_name(name) for name in variants})
    say(f"{len(variants)} kept modules in the units netlist: {', '.join(variants)}")
    jobs = []
    queue = [(top, top, params, top.removeprefix("bw_"))]
    seen = {}
    while queue:
        variant, module, values, name = queue.pop(0)
        box_types, golden_instances, kinds = reference(out, name, module, values, MACROS + kept)
        text = modules[variant]
        candidate_instances = {instance: cell for cell, instance in INSTANCE.findall(text) if cell in modules}
        golden_units = {instance for instance, box in golden_instances.items() if box not in MACROS}
        if set(candidate_instances) != golden_units:
            differ = sorted(instance.strip() for instance in golden_units ^ set(candidate_instances))
            sys.exit(f"equiv: FAILED, {variant} and the reference of {module} keep different units: "
                     f"{', '.join(differ)}")
        for instance, cell in sorted(candidate_instances.items()):
            box = golden_instances[instance]
            child_module, child_values = box_types[box]
            if base_name(cell) != child_module:
                sys.exit(f"equiv: FAILED, {variant}.{instance.strip()} is {cell}, the reference has {child_module}")
            text = re.sub(rf"^  {re.escape(cell)} {re.escape(instance)} \($", lambda _: f"  {box} {instance} (",
                          text, flags=re.M)
            if cell in seen:
                if seen[cell] != (child_module, child_values):
                    sys.exit(f"equiv: FAILED, {cell} stands for two sets of parameters")
                continue
            seen[cell] = (child_module, child_values)
            queue.append((cell, child_module, child_values, job_name(name if variant != top else "", instance)))

        # Box the kept units, but not the macros, which their Liberty files declare
        notes = (out / "golden" / f"{name}.v.boxes")
        boxes = [box for box in MODULE.findall(notes.read_text()) if box not in MACROS] if notes.exists() else []
        golden_inputs = [f"golden/{name}.v"]
        candidate_inputs = [f"candidate/{name}.v"]
        if boxes:
            box_text = "".join("(* blackbox *)\n" + match.group(0) for match in MODULE.finditer(notes.read_text())
                               if match.group(1) in boxes)
            (out / "golden" / f"{name}.boxes.v").write_text(box_text)
            golden_inputs.append(f"golden/{name}.boxes.v")
            candidate_inputs.append(f"golden/{name}.boxes.v")
        (out / "candidate" / f"{name}.v").write_text(text)

        # The netlist must agree whatever value an x of the reference takes, so no x is let off
        keys = {"mode": "replace", "coarse_cells": "true", "golden_x": "free"}
        open_values = sorted(kinds & {"x", "undriven", "z"})
        findings = f", reference holds {', '.join(open_values)}" if open_values else ""
        job = Job(name, f"{module} against {variant}, {len(boxes)} kinds of unit kept as boxes{findings}",
                  golden_inputs, candidate_inputs, module, variant, keys)

        # Units without a clock are logic alone
        job.clocked = re.search(r"^  input clk;$", text, re.M) is not None
        jobs.append(job)
    return jobs


class Job:
    def __init__(self, name, title, golden, candidate, golden_top, candidate_top, keys):
        self.name = name
        self.title = title
        self.golden = golden
        self.candidate = candidate
        self.golden_top = golden_top
        self.candidate_top = candidate_top
        self.keys = keys
        self.clocked = True
        self.status = None
        self.verdict = "not run"
        self.seconds = 0.0
        self.memory = None


def prove(out, job, libs, wall, memory):
    """Run one eqcheck job in out; only exit 0 is a proof."""
    listing = lambda paths: "[" + ", ".join(f"'{path}'" for path in paths) + "]"
    (out / f"{job.name}.yaml").write_text(
        "input_paths:\n"
        f"  - {listing(job.golden)}\n"
        f"  - {listing(job.candidate)}\n"
        f"verilog_design1_top: '{job.golden_top}'\n"
        f"verilog_design2_top: '{job.candidate_top}'\n"
        f"liberty_files: {listing(libs)}\n"
        + "".join(f"{key}: {value}\n" for key, value in job.keys.items())
        + ("clock: ['clk']\n" if job.clocked else "")
        + "threads: 2\n"
        f"budget_wall_s: {wall}\n"
        f"budget_rss_gb: {memory}\n"
        f"report_json: 'logs/{job.name}.json'\n")
    say(f"{job.name}: started, {job.title}")
    start = time.monotonic()
    with open(out / "logs" / f"{job.name}.log", "w") as log:
        job.status = subprocess.run(["eqcheck", "--config", f"{job.name}.yaml"], cwd=out, stdout=log,
                                    stderr=subprocess.STDOUT).returncode
    job.seconds = time.monotonic() - start
    verdicts = [line.split("Verdict: ", 1)[1] for line in (out / "logs" / f"{job.name}.log").read_text().splitlines()
                if "Verdict: " in line]
    job.verdict = verdicts[-1] if verdicts else "no verdict"
    try:
        job.memory = json.loads((out / "logs" / f"{job.name}.json").read_text())["resources"]["peak_rss_mb"] / 1024
    except (OSError, ValueError, KeyError, TypeError):
        job.memory = None
    say(f"{job.name}: {'PROVED' if job.status == 0 else 'FAILED'} in {job.seconds:.0f} s, exit {job.status}: "
        f"{job.verdict[:160]}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True, help="routed netlist")
    parser.add_argument("--layout-input", type=Path, required=True, help="the netlist as the layout copied it")
    parser.add_argument("--synth-netlist", type=Path, required=True, help="flat netlist of synthesis")
    parser.add_argument("--units", type=Path, required=True, help="the same netlist with the units kept")
    parser.add_argument("--top", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE")
    parser.add_argument("--flow-home", required=True)
    parser.add_argument("--wall", type=int, default=900, help="wall-clock budget of each job, s")
    parser.add_argument("--memory", type=int, default=5, help="memory budget of each job, GB")
    parser.add_argument("--jobs", type=int, default=1, help="jobs at once, each on two threads")
    parser.add_argument("--job", action="append", default=[],
                        help="run only this job; a partial run is never a proof")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    for path in (args.synth_netlist, args.units):
        if not path.exists():
            sys.exit(f"equiv: FAILED, {path} is missing")
    out = args.out.resolve()
    shutil.rmtree(out, ignore_errors=True)
    for folder in ("golden", "candidate", "netlists", "logs"):
        (out / folder).mkdir(parents=True)

    # Copy the inputs one folder below the jobs, because eqcheck refuses links and its own folder
    shutil.copyfile(args.synth_netlist, out / "netlists" / "flat.v")
    shutil.copyfile(args.units, out / "netlists" / "units.v")

    # The layout must have read the flat netlist of this synthesis run, byte for byte
    layout_problem = None
    if not args.netlist.exists():
        layout_problem = f"{args.netlist} is missing"
    elif not args.layout_input.exists():
        layout_problem = f"{args.layout_input} is missing"
    elif not filecmp.cmp(args.layout_input, args.synth_netlist, shallow=False):
        layout_problem = f"the layout read another netlist than {args.synth_netlist}; run the layout again"
    else:
        shutil.copyfile(args.netlist, out / "netlists" / "routed.v")
    if layout_problem:
        say(f"layout: cannot run, {layout_problem}")

    # Unit jobs, from the top of the slice down
    params = [tuple(item.split("=", 1)) for item in args.param]
    jobs = plan(out, (out / "netlists" / "units.v").read_text(), args.top, params)
    say(f"{len(jobs)} unit jobs written")

    # Netlist against netlist, register by register
    jobs.append(Job("flat", "units netlist against the flat netlist", ["netlists/units.v"], ["netlists/flat.v"],
                    args.top, args.top, {}))
    layout = Job("layout", "flat netlist against the routed netlist", ["netlists/flat.v"], ["netlists/routed.v"],
                 args.top, args.top, {})
    jobs.append(layout)

    unknown = set(args.job) - {job.name for job in jobs}
    if unknown:
        sys.exit(f"equiv: FAILED, no job named {', '.join(sorted(unknown))}")
    selected = [job for job in jobs if not args.job or job.name in args.job]
    if layout_problem:
        layout.verdict = layout_problem
        layout.status = "-"
    runnable = [job for job in selected if job.status is None]

    # The macro libraries declare the macros, which the netlists use as cells
    libs = [f"{args.flow_home}/{LIB_DIR}/{name}" for name in LIBS + [f"{macro}.lib" for macro in MACROS]]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda job: prove(out, job, libs, args.wall, args.memory), runnable))

    say("results")
    for job in selected:
        result = "proved" if job.status == 0 else "FAILED" if job.status != "-" else "not run"
        memory = f"{job.memory:5.1f} GB" if job.memory is not None else "   - GB"
        verdict = job.verdict.split(":")[0] if job.status == 0 else job.verdict[:100]
        say(f"  {job.name:<22} {result:<8} {job.seconds:6.0f} s {memory}  {verdict}")
    failed = [job.name for job in selected if job.status != 0]
    if failed:
        sys.exit(f"equiv: FAILED, only exit 0 is a proof: {', '.join(failed)}; logs in {out / 'logs'}")
    if len(selected) < len(jobs):
        sys.exit(f"equiv: {len(selected)} of {len(jobs)} jobs passed; the others were not run, so nothing is "
                 "proved against the RTL")
    say(f"PASSED, all {len(jobs)} jobs proved: the routed netlist is equal to the RTL")


if __name__ == "__main__":
    main()
