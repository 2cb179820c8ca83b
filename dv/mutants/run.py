#!/usr/bin/env python3
"""Mutant table runner"""

import argparse
import concurrent.futures
import dataclasses
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

import table

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import build_first  # noqa: E402
import jobserver  # noqa: E402
import result_record  # noqa: E402

# Under a parallel make every test run and proof takes a job slot, and the pytest runs in the
# copies join the job server through the plugin
SLOTS = jobserver.Slots()

IGNORED = shutil.ignore_patterns("build", ".git", "__pycache__", ".pytest_cache", "sim_build")
FAILED_LINE = re.compile(r"^FAILED (\S+)", re.MULTILINE)
TOP_NODE = re.compile(r"^dv/tests/test_top\.py::test_top\[(\w+)-(\w+)-(\w+)\]$")
UNIT_NODE = re.compile(r"^dv/unit/(\w+)/")

# First line of a failure that names its check, and the Python errors that are testbench faults
EVIDENCE = re.compile(r"Assertion failed|%Error|\b[A-Z]\w*Error\b:|\bSimFailure\b|[Mm]ismatch")
TESTBENCH_FAULTS = re.compile(r"\b(NameError|AttributeError|ImportError|ModuleNotFoundError|SyntaxError|TypeError|"
                              r"UnboundLocalError|ZeroDivisionError|RecursionError)\b")

# Outcomes that pass the target; a changed result fails it until the table is updated
GOOD = {"killed", "equivalent", "waived"}


@dataclasses.dataclass
class Run:
    status: str
    seconds: float
    nodeid: str = ""
    evidence: str = ""


@dataclasses.dataclass
class Result:
    outcome: str
    seconds: float
    kill: str = table.NONE
    build: str = table.NONE
    note: str = ""
    changed: bool = False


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


def build_of(nodeid):
    """Simulation build of a test: a top-level build, or unit:FOLDER for a unit testbench."""
    top = TOP_NODE.match(nodeid)
    if top:
        return top.group(1)
    unit = UNIT_NODE.match(nodeid)
    return f"unit:{unit.group(1)}" if unit else table.NONE


def single_test(nodeid):
    """Command that runs one test; a top-level test collects only its own build and module."""
    command = f"python3 -m pytest -p no:cacheprovider -q -x {shlex.quote(nodeid)}"
    top = TOP_NODE.match(nodeid)
    if top:
        command = f"BW_TB_BUILDS={top.group(1)} BW_TB_MODULES={top.group(2)} {command}"
    return command


def evidence(copy, nodeid, output, suffix):
    """First line that names the failed check, from the simulation log of a top-level test or the output."""
    text = output
    top = TOP_NODE.match(nodeid)
    unit = UNIT_NODE.match(nodeid)
    if top:
        for folder in (f"{top.group(1)}-cov", top.group(1)):
            log = copy / "build" / "tb" / folder / "run" / f"{top.group(2)}.{top.group(3)}{suffix}" / "sim.log"
            if log.is_file():
                text = log.read_text(errors="replace")
                break
    elif unit:
        # Some unit testbenches write the simulator's log to a file of their own
        logs = [path for path in (copy / "build" / "unit" / unit.group(1)).rglob("*.log") if path.name != "build.log"]
        for log in sorted(logs, key=lambda path: path.stat().st_mtime, reverse=True):
            log_text = log.read_text(errors="replace")
            if " FAIL " in log_text:
                text = log_text + "\n" + output
                break
    # Skip pytest's traceback lines, which only say that the simulation failed
    for line in text.splitlines():
        if EVIDENCE.search(line) and not line.startswith("E "):
            return " ".join(line.split())[:200]
    return ""


def run_test(copy, command, timeout, log, suffix="", extra_env=None):
    """Run a test command in a copy and say how it ended.

    Only a failed check in a simulation that built is a failure: a build error, a time-out, a
    pytest error without a failed test and a Python fault of the testbench are told apart.
    """
    environment = dict(os.environ)
    environment["PYTHONPATH"] = f"{copy / 'dv'}{os.pathsep}{environment.get('PYTHONPATH', '')}"
    environment["BW_TB_RUN_SUFFIX"] = suffix
    environment["PYTEST_PLUGINS"] = "jobserver"
    environment["PYTEST_ADDOPTS"] = f"{environment.get('PYTEST_ADDOPTS', '')} -rfE".strip()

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
            return Run("timeout", time.monotonic() - start)
    seconds = time.monotonic() - start
    log.write_text(result.stdout)
    if result.returncode == 0:
        return Run("passed", seconds)
    if "SimBuildError" in result.stdout:
        return Run("build error", seconds)
    failed = FAILED_LINE.findall(result.stdout)
    if result.returncode != 1 or not failed:
        return Run("error", seconds, evidence=f"pytest exit {result.returncode}, no failed test")
    found = evidence(copy, failed[0], result.stdout, suffix)
    if TESTBENCH_FAULTS.search(found):
        return Run("testbench error", seconds, failed[0], found)
    return Run("failed", seconds, failed[0], found)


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
    """Rerun the equivalence proof of a survivor for every parameter set it was proved at."""
    start = time.monotonic()
    for index, parameters in enumerate(proof.parameter_sets):
        command, problem = proof_command(root, work, row, proof, index, parameters)
        if problem:
            return Result("proof not run", 0.0, note=problem)
        log = work / f"{row.id}-proof{index}.log"
        try:
            with open(log, "w") as out, SLOTS.slot():
                status = subprocess.run(command, cwd=root, stdout=out, stderr=subprocess.STDOUT,
                                        timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return Result("proof timeout", time.monotonic() - start, note=f"see {log}")
        if status != 0:
            return Result("proof failed", time.monotonic() - start, note=f"see {log}")
    return Result("equivalent", time.monotonic() - start)


def not_killed(run):
    """Outcome of a run that did not kill its mutant."""
    return {"passed": "survived"}.get(run.status, run.status)


def run_mutant(root, work, row, unit, waived, timeout):
    copy = work / row.id
    copy_tree(root, copy)
    problem = apply(copy, row)
    if problem:
        return Result(problem, 0.0)

    # Run a waived row's list in full; it must still survive
    if waived:
        run = run_test(copy, row.test, timeout, work / f"{row.id}.log")
        shutil.rmtree(copy, ignore_errors=True)
        if run.status == "passed":
            return Result("waived", run.seconds)
        if run.status == "failed":
            return Result("killed", run.seconds, run.nodeid, build_of(run.nodeid), run.evidence, changed=True)
        return Result(run.status, run.seconds, note=run.evidence)

    # Run the recorded test first, and the unit's command when it no longer kills the mutant
    seconds = 0.0
    note = "no test recorded"
    if row.kill != table.NONE:
        run = run_test(copy, single_test(row.kill), timeout, work / f"{row.id}.log")
        seconds += run.seconds
        if run.status == "failed" and run.nodeid == row.kill:
            shutil.rmtree(copy, ignore_errors=True)
            return Result("killed", seconds, row.kill, row.build, run.evidence)
        if run.status == "build error":
            return Result("build error", seconds, note=f"see {work / row.id}.log")
        note = f"recorded test {row.kill} ended {not_killed(run)}"
    run = run_test(copy, unit.test, timeout, work / f"{row.id}-unit.log")
    seconds += run.seconds
    if run.status == "failed":
        shutil.rmtree(copy, ignore_errors=True)
        return Result("killed", seconds, run.nodeid, build_of(run.nodeid), f"{note}; {run.evidence}", changed=True)
    return Result(not_killed(run), seconds, note=f"{note}; unit command ended {not_killed(run)}", changed=True)


def baselines(root, work, results, record, timeout, jobs):
    """Check that every killing test passes without the mutant; a kill counts only then."""
    needed = sorted({result.kill for result in results.values() if result.outcome == "killed"})
    passed = result_record.passed_tests(record) if record else set()
    missing = [nodeid for nodeid in needed if nodeid not in passed]
    print(f"mutants: {len(needed) - len(missing)} of {len(needed)} killing tests passed in make test, "
          f"{len(missing)} run without a mutant", flush=True)
    if not missing:
        return {nodeid: "passed" for nodeid in needed}
    copy = work / "baseline"
    copy_tree(root, copy)

    def check(nodeid):
        name = re.sub(r"[^\w.-]", "_", nodeid)
        run = run_test(copy, single_test(nodeid), timeout, work / f"baseline-{name}.log", "-baseline")
        print(f"mutants: without a mutant {nodeid} {run.status} ({run.seconds:.0f} s)", flush=True)
        return run.status

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        found = dict(zip(missing, pool.map(check, missing)))
    return {nodeid: found.get(nodeid, "passed") for nodeid in needed}


def run_rows(root, work, rows, units, waivers, proofs, args):
    """Run every row and return its result by id."""

    # Start the proofs first, in the order of their list, then the waived rows, which run their
    # whole lists, then the rows with a recorded test from the slowest build on, and last the rows
    # without one
    def rank(row):
        if row.id in proofs:
            return 0, list(proofs).index(row.id)
        if row.id in waivers:
            return 1, 0
        if row.kill == table.NONE:
            return 3, 0
        order = build_first.BUILD_ORDER
        return 2, order.index(row.build) if row.build in order else len(order)
    order = sorted(rows, key=rank)

    print(f"mutants: running {len(rows)} rows, {args.jobs} at a time", flush=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for row in order:
            if row.id in proofs:
                future = pool.submit(prove_mutant, root, work, row, proofs[row.id], args.timeout)
            else:
                future = pool.submit(run_mutant, root, work, row, units[row.unit], row.id in waivers,
                                     args.timeout)
            futures[future] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result = future.result()
            results[row.id] = result
            by = f" by {result.kill}" if result.outcome == "killed" else ""
            note = f", {result.note}" if result.note else ""
            print(f"mutants: {row.id} {row.unit} {row.file}:{row.line} {result.outcome}{by} "
                  f"({result.seconds:.0f} s){note}", flush=True)
    return results


def judge(root, work, rows, results, args):
    """Check the killing tests without their mutants, record the results and return the exit status."""
    record = None
    if args.reuse:
        problem = result_record.check_record(root / args.reuse)
        if problem:
            print(f"mutants: the results of make test cannot be reused: {problem}", flush=True)
        else:
            record = (root / args.reuse).resolve()
            print(f"mutants: reading the results of make test from {record}", flush=True)
    clean = baselines(root, work, results, record, args.timeout, args.jobs)
    for row in rows:
        result = results[row.id]
        if result.outcome == "killed" and clean[result.kill] != "passed":
            result.outcome = "killing test fails unmutated"
            result.note = f"{result.kill} {clean[result.kill]} without the mutant"

    with open(work / "results.tsv", "w") as out:
        out.write("id\tunit\toutcome\tseconds\tkill\tbuild\tchanged\tnote\n")
        for row in rows:
            result = results[row.id]
            out.write(f"{row.id}\t{row.unit}\t{result.outcome}\t{result.seconds:.0f}\t{result.kill}\t"
                      f"{result.build}\t{'yes' if result.changed else 'no'}\t{result.note}\n")
    counts = {}
    for result in results.values():
        counts[result.outcome] = counts.get(result.outcome, 0) + 1
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))

    # Report every row whose result differs from the table, and fail until the table is updated
    changed = [row for row in rows if results[row.id].changed and results[row.id].outcome in GOOD]
    bad = [row.id for row in rows if results[row.id].outcome not in GOOD]
    for row in changed:
        result = results[row.id]
        recorded = f"{row.kill} on {row.build}" if row.kill != table.NONE else "no test"
        print(f"mutants: CHANGED {row.id}: the table gives {recorded}, but it was killed by {result.kill} "
              f"on {result.build} ({result.note})")
    if args.record:
        updated = []
        for row in table.read_table(root):
            result = results.get(row.id)
            if result and result.outcome == "killed":
                row.kill, row.build = result.kill, result.build
            updated.append(row)
        table.write_table(root, updated)
        print(f"mutants: killing tests written to {table.TABLE_FILE}")
    elif changed:
        print(f"mutants: {len(changed)} rows changed their killing test; run dv/mutants/run.py --record "
              f"--ids {' '.join(row.id for row in changed)} and commit the table")
    if bad:
        print(f"mutants: not killed: {' '.join(bad)} (results in {work}/results.tsv)")
    return 1 if bad or (changed and not args.record) else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=table.ROOT, help="tree with the table")
    selection = parser.add_mutually_exclusive_group(required=True)
    selection.add_argument("--all", action="store_true", help="every row")
    selection.add_argument("--ids", nargs="+", help="these rows")
    parser.add_argument("--phase", choices=("all", "rows", "check"), default="all",
                        help="rows runs the rows and keeps their results, check judges the kept results")
    parser.add_argument("--timeout", type=float, default=1800, help="wall-clock limit of one test run, s")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--reuse", type=Path, help="results of make test whose passed tests need not run again")
    parser.add_argument("--record", action="store_true",
                        help="write the killing test of each killed row into the table")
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
    kept = work / "rows.json"

    # Share one compiler cache between the copies, so that unchanged modules compile once
    os.environ.setdefault("CCACHE_DIR", str(root / "build" / "ccache"))

    # Keep the row results for the check, with the table they came from
    table_text = (root / table.TABLE_FILE).read_text()
    if args.phase in ("all", "rows"):
        kept.unlink(missing_ok=True)
        results = run_rows(root, work, rows, units, waivers, proofs, args)
        kept.write_text(json.dumps({"table": table_text, "results": {key: dataclasses.asdict(value)
                                                                      for key, value in results.items()}}))
        if args.phase == "rows":
            print(f"mutants: {len(results)} row results kept in {kept} for the check", flush=True)
            return 0
    else:
        if not kept.is_file():
            print(f"mutants: {kept} is missing, so no row results can be checked")
            return 1
        data = json.loads(kept.read_text())
        results = {key: Result(**value) for key, value in data["results"].items()}
        if data["table"] != table_text or set(results) != {row.id for row in rows}:
            print(f"mutants: {kept} holds the results of another table or of other rows")
            return 1
    return judge(root, work, rows, results, args)


if __name__ == "__main__":
    sys.exit(main())
