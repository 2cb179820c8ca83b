#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test that must catch it."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

import table

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import jobserver  # noqa: E402
import result_record  # noqa: E402

# Under a parallel make every test run and proof takes a job slot, and the pytest runs in the
# copies join the job server through the plugin
SLOTS = jobserver.Slots()

IGNORED = shutil.ignore_patterns("build", ".git", "__pycache__", ".pytest_cache", "sim_build")


def copy_tree(root, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(root, target, ignore=IGNORED)


def apply(copy, row):
    """Change the row's line in the copy. Returns None, or why the mutant cannot be applied."""
    path = copy / row.file
    if not path.is_file():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    if row.line > len(lines) or lines[row.line - 1].strip() != row.old:
        return "line gone"
    text = lines[row.line - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[row.line - 1] = indent + row.new + "\n"
    path.write_text("".join(lines))
    return None


def build_failed(output):
    """True when the test stopped while building the simulation rather than in a test."""
    return "SimBuildError" in output


def run_test(copy, command, timeout, log, suffix="", extra_env=None):
    environment = dict(os.environ)
    environment["PYTHONPATH"] = f"{copy / 'dv'}{os.pathsep}{environment.get('PYTHONPATH', '')}"
    environment["BW_TB_RUN_SUFFIX"] = suffix
    environment["PYTEST_PLUGINS"] = "jobserver"

    # Build the copy's models with the coverage counters of make test, whose compiles then fill
    # the compiler cache for the copies. The data stays in the copy.
    environment["BW_COVERAGE_DIR"] = str(copy / "build" / "coverage" / "data")
    environment.update(extra_env or {})
    with SLOTS.slot():
        start = time.monotonic()
        try:
            result = subprocess.run(command, shell=True, cwd=copy, env=environment, timeout=timeout,
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        except subprocess.TimeoutExpired as expired:
            output = expired.stdout or ""
            log.write_text(output if isinstance(output, str) else output.decode(errors="replace"))
            return "timeout", time.monotonic() - start
    log.write_text(result.stdout)
    if result.returncode == 0:
        return "passed", time.monotonic() - start
    if build_failed(result.stdout):
        return "build error", time.monotonic() - start
    return "failed", time.monotonic() - start


def baseline(copy, work, unit, timeout, record):
    # Skip the tests that passed in the recorded run of make test, and run the rest
    extra_env = {}
    reuse_log = work / f"baseline-{unit.name}.reuse"
    reuse_log.unlink(missing_ok=True)
    if record:
        extra_env = {"PYTEST_PLUGINS": "jobserver,result_record", result_record.REUSE_ENV: str(record),
                     result_record.REUSE_LOG_ENV: str(reuse_log)}

    # Units can share a top-level test, so each keeps its own run folders
    status, seconds = run_test(copy, unit.test, timeout, work / f"baseline-{unit.name}.log", f"-{unit.name}",
                               extra_env)
    note = ""
    if record:
        lines = set(reuse_log.read_text().splitlines()) if reuse_log.exists() else set()
        reused = sum(line.startswith("reused ") for line in lines)
        note = f", {reused} of {len(lines)} tests not run again because they passed in make test"
    print(f"mutants: baseline {unit.name}: {status} ({seconds:.0f} s){note}", flush=True)
    return status == "passed"


def proof_command(root, work, row, proof, index, parameters):
    """Command that proves the row equal to the design at one parameter set, or why it cannot run."""
    out = str(work / "equiv" / str(index))
    if proof.method in ("rtl", "reset", "merged"):
        command = [sys.executable, str(root / "dv" / "mutants" / "equiv_rtl.py"), row.id, "--top", proof.top,
                   "--out", out, "--sources", *proof.sources]
        if proof.method in ("reset", "merged"):
            command.append("--from-reset")
        if proof.method == "merged":
            command.append("--merge")
    else:
        flow_home = os.environ.get("FLOW_HOME")
        if not flow_home:
            return None, "FLOW_HOME is not set"
        command = [sys.executable, str(root / "tools" / "mutant_equiv.py"), row.id, "--top", proof.top,
                   "--flow-home", flow_home, "--out", out, "--sources", *proof.sources]
    if parameters:
        command += ["--param", *parameters]
    return command, None


def prove_mutant(root, work, row, proof, timeout):
    """Run the equivalence proof of a survivor for every parameter set it was proved at."""
    start = time.monotonic()
    for index, parameters in enumerate(proof.parameter_sets):
        command, problem = proof_command(root, work, row, proof, index, parameters)
        if problem:
            print(f"mutants: {row.id}: {problem}, so the proof cannot run", flush=True)
            return "proof not run", 0.0
        log = work / f"{row.id}-proof{index}.log"
        try:
            with open(log, "w") as out, SLOTS.slot():
                status = subprocess.run(command, cwd=root, stdout=out, stderr=subprocess.STDOUT,
                                        timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return "proof timeout", time.monotonic() - start
        if status != 0:
            return "proof failed", time.monotonic() - start
    return "equivalent", time.monotonic() - start


def run_mutant(root, work, row, timeout):
    copy = work / row.id
    copy_tree(root, copy)
    problem = apply(copy, row)
    if problem:
        return problem, 0.0
    status, seconds = run_test(copy, row.test, timeout, work / f"{row.id}.log")
    outcome = {"passed": "survived", "failed": "killed"}.get(status, status)
    if outcome == "killed":
        shutil.rmtree(copy, ignore_errors=True)
    return outcome, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=table.ROOT, help="tree with the table")
    selection = parser.add_mutually_exclusive_group(required=True)
    selection.add_argument("--all", action="store_true", help="every row")
    selection.add_argument("--ids", nargs="+", help="these rows")
    parser.add_argument("--timeout", type=float, default=1800, help="wall-clock limit of one test run, s")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 4))
    parser.add_argument("--reuse", type=Path, help="results of make test whose passed tests need not run again")
    args = parser.parse_args()

    root = args.root.resolve()
    rows = table.read_table(root)
    units = table.read_units(root)
    waivers = table.read_waivers(root)
    proofs = table.read_equivalent(root)
    if args.ids:
        rows = [row for row in rows if row.id in args.ids]
    if not rows:
        print("mutants: no rows selected")
        return 1
    unknown = sorted({row.unit for row in rows} - set(units))
    if unknown:
        print(f"mutants: units {unknown} are not in {table.UNITS_FILE}")
        return 1

    work = root / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)

    # Share one compiler cache between the copies, so that unchanged modules compile once
    os.environ.setdefault("CCACHE_DIR", str(root / "build" / "ccache"))

    # Check that the recorded results belong to this tree
    record = None
    if args.reuse:
        problem = result_record.check_record(root / args.reuse)
        if problem:
            print(f"mutants: every unmutated test runs, because the results of make test cannot be reused: "
                  f"{problem}", flush=True)
        else:
            record = (root / args.reuse).resolve()
            print(f"mutants: tests that passed in make test ({record}) are not run again", flush=True)

    # The unmutated tests must pass, or a failure says nothing about a mutant
    # Run them in one copy, so that units whose tests share a simulation build compile it once
    names = sorted({row.unit for row in rows if row.id not in proofs})
    copy = work / "baseline"
    copy_tree(root, copy)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        passed = dict(zip(names, pool.map(lambda name: baseline(copy, work, units[name], args.timeout, record),
                                          names)))
    failed = [name for name in names if not passed[name]]
    for name in failed:
        print(f"mutants: the tests of {name} fail without a mutant, see {work}/baseline-{name}.log")
    if failed:
        return 1

    # Start the waived survivors first. They run every test of their row, where a killed mutant
    # stops at its first failure, so they are the longest rows and would otherwise form the tail.
    order = sorted(rows, key=lambda row: row.id not in waivers)

    # Run the mutants
    print(f"mutants: running {len(rows)} mutants, {args.jobs} at a time", flush=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(prove_mutant, root, work, row, proofs[row.id], args.timeout) if row.id in proofs
                   else pool.submit(run_mutant, root, work, row, args.timeout): row for row in order}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, seconds = future.result()
            results[row.id] = (outcome, seconds)
            note = f", waived: {waivers[row.id]}" if outcome == "survived" and row.id in waivers else ""
            print(f"mutants: {row.id} {row.unit} {row.file}:{row.line} {outcome} ({seconds:.0f} s){note}",
                  flush=True)

    # Record and judge
    with open(work / "results.tsv", "w") as record:
        record.write("id\tunit\toutcome\tseconds\n")
        for row in rows:
            outcome, seconds = results[row.id]
            record.write(f"{row.id}\t{row.unit}\t{outcome}\t{seconds:.0f}\n")
    counts = {}
    for outcome, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    bad = [row.id for row in rows if results[row.id][0] not in ("killed", "equivalent")
           and not (results[row.id][0] == "survived" and row.id in waivers)]
    if bad:
        print(f"mutants: not killed: {' '.join(bad)} (results in {work}/results.tsv)")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
