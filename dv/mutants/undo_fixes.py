#!/usr/bin/env python3
"""Undone design fixes against their tests."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import jobserver  # noqa: E402

TABLE = ROOT / "dv" / "tests" / "cases" / "undone" / "undone_fixes.txt"
IGNORED = shutil.ignore_patterns("build", ".git", "__pycache__", ".pytest_cache", "sim_build")
SLOTS = jobserver.Slots()

# Exceptions of the testbench, the model and the scoreboard that report a failed check. Any other
# exception, such as InjectionError (an injection the model cannot judge), is a testbench error.
CHECK_ERRORS = {"AssertionError", "ScoreboardError", "ModelError", "PowerError", "WatchdogError",
                "TestbenchError"}

# An assertion that failed in Verilator, which then stops the simulation
VERILATOR_ASSERTION = re.compile(r"%Error: (\S+): Assertion failed in (\S+?):")

# The last line of each traceback in an exception group, which cocotb raises when tasks of a test fail
GROUP_MEMBER = re.compile(r"^\s*\| (?:\w+\.)*(\w+): (.*)$")

# Row setting that runs the row's test in the four-state simulator
FOUR_STATE = "FOUR_STATE"


def label(row):
    return f"{row['module']}.{row['test']}" if row["test"] else row["module"]


def read_table():
    rows = []
    for number, text in enumerate(TABLE.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 6 or not all(fields):
            raise SystemExit(f"{TABLE.name}:{number}: expected 6 fields separated by '|'")
        ident, how, fix, builds, test, settings = fields
        module, _, name = test.partition(".")
        extra = dict(item.split("=", 1) for item in settings.split()) if settings != "-" else {}
        rows.append({"id": ident, "how": how.split(), "fix": fix, "builds": builds, "module": module,
                     "test": name, "environment": extra})
    return rows


def make_copy(work, how):
    """Copy of the working tree with one fix undone; rows that undo the same way share it.

    A copy made before keeps its builds, which are rebuilt only where a source changed, and takes
    every other file from the tree again before the fix is undone.
    """
    copy = work / "-".join(how)
    shutil.copytree(ROOT, copy, ignore=IGNORED, dirs_exist_ok=True)
    kind, commit = how
    if kind == "revert":
        change = subprocess.run(["git", "-C", str(ROOT), "show", "--format=", commit, "--", "rtl"],
                                check=True, capture_output=True, text=True).stdout
        if not change.strip():
            raise SystemExit(f"commit {commit} changes nothing under rtl/")
        subprocess.run(["patch", "-R", "-p1", "--forward", "--no-backup-if-mismatch"], cwd=copy, input=change,
                       check=True, text=True, stdout=subprocess.DEVNULL)
    elif kind == "patch":
        # A fix that no single commit holds is undone by a patch kept beside the table
        change = (TABLE.parent / commit).read_text()
        subprocess.run(["patch", "-p1", "--forward", "--no-backup-if-mismatch"], cwd=copy, input=change,
                       check=True, text=True, stdout=subprocess.DEVNULL)
    else:
        raise SystemExit(f"unknown way to undo a fix: {kind}")

    # Refuse a copy whose RTL came out unchanged, since its tests would say nothing
    changed = [path for path in (copy / "rtl").rglob("*") if path.is_file()
               and not ((ROOT / path.relative_to(copy)).is_file()
                        and (ROOT / path.relative_to(copy)).read_bytes() == path.read_bytes())]
    if not changed:
        raise SystemExit(f"undoing {' '.join(how)} left rtl/ unchanged")
    print(f"undone fixes: {' '.join(how)} changed {len(changed)} RTL files in {copy}", flush=True)
    return copy


def read_cases(path):
    """(name, failure type or None, first line of its message, simulated time at its end) of each test."""
    cases = []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        stop = next((prop.get("value") for prop in case.iter("property") if prop.get("name") == "sim_time_stop"),
                    "0")
        kind, message = None, ""
        if failure is not None:
            kind = failure.get("type") or "unknown"
            message = ((failure.get("message") or "").strip().splitlines() or [""])[0]

            # Take the first check among the members of a group, whose other members are most often
            # the tasks that the failure cancelled
            if kind.endswith("ExceptionGroup"):
                members = [match.groups() for match in map(GROUP_MEMBER.match, (failure.text or "").splitlines())
                           if match and not match.group(1).endswith("ExceptionGroup")]
                checks = [member for member in members if member[0] in CHECK_ERRORS]
                if checks or members:
                    kind, message = (checks or members)[0]
        cases.append((case.get("name"), kind, message, float(stop)))
    return cases


def judge(cases, log_text, assertions=()):
    """Return ("caught", check), ("survived", "") or ("error", reason) for one run.

    Only a check that failed in a simulation that ran is a catch: an assertion that the simulator
    reports, or a check exception of the testbench raised after time zero.
    """
    if assertions:
        time_ps, _, key = assertions[0].partition(" ")
        return "caught", f"assertion at {time_ps} ps: {key}"
    failed = [case for case in cases if case[1]]
    if not failed:
        return "survived", ""
    name, kind, message, stop = failed[0]
    if kind == "SimFailure":
        match = VERILATOR_ASSERTION.search(log_text)
        if match:
            return "caught", f"assertion {match.group(2)} ({match.group(1)}) in {name}"
        return "error", f"{name}: the simulation ended early with no failed assertion"
    if kind in CHECK_ERRORS:
        if stop <= 0:
            return "error", f"{name}: {kind} before the first clock: {message}"
        return "caught", f"{kind}: {message}"
    return "error", f"{name}: testbench error {kind}: {message}"


def test_command(row, build):
    if row["module"].startswith("unit:"):
        # A unit row runs every test of a unit testbench on one of its builds
        unit = row["module"].removeprefix("unit:")
        return [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", f"dv/unit/{unit}", "-k", build]
    if FOUR_STATE in row["environment"]:
        return ["make", "--no-print-directory", "four-state", f"PYTHON={sys.executable}", "JOBS=1",
                f"OUT=build/undone-{row['id']}", f"FOUR_STATE_PLAN={build}:{row['module']}",
                f"FOUR_STATE_TESTS={row['test']}"]
    return [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", "dv/tests/test_top.py", "-k",
            f"{build}-{row['module']}-{row['test']}"]


def result_files(row, copy, build):
    """The JUnit files and logs that the run writes, and the file of failed assertions if it has one."""
    if row["module"].startswith("unit:"):
        folder = copy / "build" / "unit" / row["module"].removeprefix("unit:") / build
        return folder, "*.xml", ["test.log"], None
    if FOUR_STATE in row["environment"]:
        folder = copy / "build" / f"undone-{row['id']}" / "four-state" / f"{build}-{row['module']}-{row['test']}"
        return folder, "results.xml", ["sim.log"], folder / "failed_assertions.txt"
    tb_root = Path(row["environment"].get("BW_TB_BUILD_ROOT", "build/tb"))
    folder = (copy / tb_root) / build / "run" / f"{row['module']}.{row['test']}-{row['id']}"
    return folder, "results.xml", ["sim.log"], None


def run_row(row, copy, build, timeout, logs):
    environment = dict(os.environ)
    environment.pop("BW_COVERAGE_DIR", None)
    environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    environment["PYTHONPATH"] = f"{copy / 'dv'}{os.pathsep}{environment.get('PYTHONPATH', '')}"
    environment["BW_TB_BUILDS"] = build
    environment["BW_TB_MODULES"] = row["module"]
    environment["BW_TB_RUN_SUFFIX"] = f"-{row['id']}"
    environment.update({key: value for key, value in row["environment"].items() if key != FOUR_STATE})
    # Paths that a row gives for the testbench are relative to the copy
    for key in ("BW_TB_BUILD_ROOT", "BW_TB_DV_FILELIST", "BW_TB_RTL_FILELIST"):
        if key in row["environment"] and not Path(row["environment"][key]).is_absolute():
            environment[key] = str(copy / row["environment"][key])

    # Clear the results of an earlier run in the same copy
    folder, pattern, log_names, assertion_file = result_files(row, copy, build)
    for path in [*folder.glob(pattern), *(folder / name for name in log_names), assertion_file]:
        if path is not None and path.is_file():
            path.unlink()

    log = logs / f"{row['id']}-{build}.log"
    start = time.monotonic()
    with SLOTS.slot():
        # Start the run in a process group of its own, so that a time-out also stops the simulator
        # under it
        process = subprocess.Popen(test_command(row, build), cwd=copy, env=environment, text=True,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            output, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            log.write_text(output)
            return "error", f"wall-clock time-out after {timeout:.0f} s", time.monotonic() - start
    result = subprocess.CompletedProcess(process.args, process.returncode, output)
    log.write_text(result.stdout)
    seconds = time.monotonic() - start

    # Judge from the files that the testbench wrote, never from the exit status alone
    if "SimBuildError" in result.stdout:
        return "error", "build error", seconds
    results = sorted(folder.glob(pattern))
    if not results:
        return "error", f"no test results in {folder.relative_to(copy)}, exit {result.returncode}", seconds
    cases = [case for path in results for case in read_cases(path)]
    if not row["module"].startswith("unit:") and [case[0] for case in cases] != [row["test"]]:
        return "error", f"{len(cases)} results where one for {row['test']} was expected", seconds
    # A unit testbench that keeps no log of its own prints into the output of the run
    log_text = "\n".join([(folder / name).read_text(errors="replace") for name in log_names
                          if (folder / name).is_file()] + [result.stdout])
    assertions = []
    if assertion_file is not None:
        if not assertion_file.is_file():
            return "error", f"no list of failed assertions in {folder.relative_to(copy)}", seconds
        assertions = assertion_file.read_text().splitlines()
    outcome, detail = judge(cases, log_text, assertions)
    if outcome == "survived" and result.returncode != 0:
        return "error", f"every test passed, but the run exited {result.returncode}", seconds
    if outcome == "caught" and result.returncode == 0 and FOUR_STATE not in row["environment"]:
        return "error", f"the run exited 0 beside a failed check ({detail})", seconds
    return outcome, detail.replace(f"{copy}/", "")[:240], seconds


def list_rows(rows):
    """Print each row, and check that each patch is there and still applies to the tree."""
    problems = 0
    for row in rows:
        kind, what = row["how"]
        note = ""
        if kind == "patch":
            patch = TABLE.parent / what
            if not patch.is_file():
                note, problems = f", {patch.relative_to(ROOT)} is missing", problems + 1
            else:
                check = subprocess.run(["patch", "-p1", "--dry-run", "--forward", "--silent"], cwd=ROOT,
                                       input=patch.read_text(), text=True, capture_output=True)
                if check.returncode:
                    note, problems = f", {patch.relative_to(ROOT)} does not apply", problems + 1
                else:
                    note = f", {patch.relative_to(ROOT)} applies"
        print(f"undone fixes: {row['id']} {kind} {what} on {row['builds']}: {label(row)}{note}",
              flush=True)
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", nargs="*", help="rows to run, all by default")
    parser.add_argument("--timeout", type=float, default=3600, help="wall-clock limit of one run, s")
    parser.add_argument("--jobs", type=int, default=1, help="runs at a time")
    parser.add_argument("--list", action="store_true", help="list the rows and check their patches, run nothing")
    args = parser.parse_args()

    rows = [row for row in read_table() if not args.ids or row["id"] in args.ids]
    if not rows:
        print("undone fixes: no rows selected")
        return 1
    print(f"undone fixes: {len(rows)} rows from {TABLE.relative_to(ROOT)}", flush=True)
    if args.list:
        return list_rows(rows)
    work = ROOT / "build" / "undone_fixes"
    logs = work / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    if "--jobserver-auth=" not in os.environ.get("MAKEFLAGS", ""):
        os.environ.setdefault("BW_BUILD_JOBS", str(max(1, args.jobs)))

    # Make every copy first, because rows that undo a fix the same way share one
    copies = {}
    for row in rows:
        how = " ".join(row["how"])
        if how not in copies:
            copies[how] = make_copy(work, row["how"])

    def run(row, build):
        print(f"undone fixes: {row['id']} ({row['fix']}) on {build}: running {label(row)}"
              + (" in four states" if FOUR_STATE in row["environment"] else ""), flush=True)
        outcome, detail, seconds = run_row(row, copies[" ".join(row["how"])], build, args.timeout, logs)
        text = {"caught": f"caught: {detail}", "survived": "not caught, the test passes",
                "error": f"row error: {detail}"}[outcome]
        print(f"undone fixes: {row['id']} on {build}: {text} ({seconds:.0f} s)", flush=True)
        return outcome

    runs = [(row, build) for row in rows for build in row["builds"].split(",")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = list(pool.map(lambda pair: run(*pair), runs))

    # A row error is never a catch, and fails the target as a survivor does
    summary = {kind: [f"{row['id']} on {build}" for (row, build), outcome in zip(runs, outcomes) if outcome == kind]
               for kind in ("caught", "survived", "error")}
    print(f"undone fixes: {len(summary['caught'])} of {len(runs)} runs caught their fault", flush=True)
    if summary["survived"]:
        print(f"undone fixes: not caught: {', '.join(summary['survived'])}", flush=True)
    if summary["error"]:
        print(f"undone fixes: row errors, no result: {', '.join(summary['error'])}", flush=True)
    return 1 if summary["survived"] or summary["error"] else 0


if __name__ == "__main__":
    sys.exit(main())
