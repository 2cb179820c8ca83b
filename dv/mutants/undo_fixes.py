#!/usr/bin/env python3
"""Undone design fixes against their tests."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "tests" / "cases" / "undone" / "undone_fixes.txt"
IGNORED = shutil.ignore_patterns("build", ".git", "__pycache__", ".pytest_cache", "sim_build")
TESTBENCH_PATHS = ["rtl", "dv/tb", "dv/checkers", "dv/dv.f"]
TEST_PATHS = ["dv/tests", "dv/model"]
FAILURE_LINE = re.compile(r"\b(\w*Error): (.*)")
FAILED_COUNT = re.compile(r"^1 failed\b", re.MULTILINE)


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
    """Copy of the working tree with one fix undone; rows that undo the same way share it."""
    copy = work / "-".join(how)
    if (copy / ".undone").is_file():
        # Keep the copy and its builds, but take the tests and the model as they are now
        for path in TEST_PATHS:
            shutil.copytree(ROOT / path, copy / path, ignore=IGNORED, dirs_exist_ok=True)
        return copy
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=IGNORED)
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
    elif kind == "rtl-at":
        for path in TESTBENCH_PATHS:
            target = copy / path
            if target.is_dir():
                shutil.rmtree(target)
            elif target.exists():
                target.unlink()
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", commit, *TESTBENCH_PATHS], check=True,
                                 capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", str(copy)], input=archive, check=True)
    else:
        raise SystemExit(f"unknown way to undo a fix: {kind}")

    # Refuse a copy whose RTL came out unchanged, since its tests would say nothing
    changed = [path for path in (copy / "rtl").rglob("*") if path.is_file()
               and not ((ROOT / path.relative_to(copy)).is_file()
                        and (ROOT / path.relative_to(copy)).read_bytes() == path.read_bytes())]
    if not changed:
        raise SystemExit(f"undoing {' '.join(how)} left rtl/ unchanged")
    print(f"undone fixes: {' '.join(how)} changed {len(changed)} RTL files in {copy}", flush=True)
    (copy / ".undone").write_text(" ".join(how) + "\n")
    return copy


def first_failure(copy, build, module, test, output="", tb_root="build/tb"):
    if module.startswith("unit:"):
        # A unit run logs to its build folder when its test asks for a log file, and into the pytest
        # output otherwise
        log = copy / "build" / "unit" / module.removeprefix("unit:") / build / "test.log"
        if log.is_file():
            output = log.read_text(errors="replace") + "\n" + output
        for line in output.splitlines():
            match = FAILURE_LINE.search(line)
            if match and match.group(1) not in ("RuntimeError", "CancelledError", "SystemExit"):
                return f"{match.group(1)}: {match.group(2).strip()}"[:240]
        return "no failure line in the output"
    log = copy / tb_root / build / "run" / f"{module}.{test}" / "sim.log"
    if not log.is_file():
        return "no simulation log"
    for line in log.read_text(errors="replace").splitlines():
        match = FAILURE_LINE.search(line)
        if match and match.group(1) not in ("RuntimeError", "CancelledError"):
            return f"{match.group(1)}: {match.group(2).strip()}"[:240]
    return "no failure line in the log"


def run_row(row, copy, build, timeout, logs):
    environment = dict(os.environ)
    environment.pop("BW_COVERAGE_DIR", None)
    environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    environment["PYTHONPATH"] = f"{copy / 'dv'}{os.pathsep}{environment.get('PYTHONPATH', '')}"
    environment["BW_TB_BUILDS"] = build
    environment["BW_TB_MODULES"] = row["module"]
    environment.update(row["environment"])
    # Paths that a row gives for the testbench are relative to the copy
    for key in ("BW_TB_BUILD_ROOT", "BW_TB_DV_FILELIST", "BW_TB_RTL_FILELIST"):
        if key in row["environment"] and not Path(row["environment"][key]).is_absolute():
            environment[key] = str(copy / row["environment"][key])
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", "dv/tests/test_top.py", "-k",
               f"{build}-{row['module']}-{row['test']}"]
    if row["module"].startswith("unit:"):
        # A unit row runs every test of a unit testbench on one of its builds
        unit = row["module"].removeprefix("unit:")
        command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", f"dv/unit/{unit}", "-k", build]
    log = logs / f"{row['id']}-{build}.log"
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=copy, env=environment, timeout=timeout, text=True,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    except subprocess.TimeoutExpired:
        return "wall-clock time-out, not a catch", time.monotonic() - start
    log.write_text(result.stdout)
    seconds = time.monotonic() - start
    if result.returncode == 0:
        return "survived", seconds
    if "SimBuildError" in result.stdout:
        return "build error, not a catch", seconds
    if not FAILED_COUNT.search(result.stdout):
        return "did not run, not a catch", seconds
    tb_root = row["environment"].get("BW_TB_BUILD_ROOT", "build/tb")
    return "caught: " + first_failure(copy, build, row["module"], row["test"], result.stdout, tb_root), seconds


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

    missed = []
    for row in rows:
        copy = make_copy(work, row["how"])
        for build in row["builds"].split(","):
            print(f"undone fixes: {row['id']} ({row['fix']}) on {build}: running {label(row)}",
                  flush=True)
            outcome, seconds = run_row(row, copy, build, args.timeout, logs)
            print(f"undone fixes: {row['id']} on {build}: {outcome} ({seconds:.0f} s)", flush=True)
            if not outcome.startswith("caught"):
                missed.append(f"{row['id']} on {build}")
    if missed:
        print(f"undone fixes: not caught: {', '.join(missed)}")
        return 1
    print(f"undone fixes: every run caught its fault ({len(rows)} rows)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
