#!/usr/bin/env python3
"""Top-level cocotb tests on Poppy, four-state, with the bound checkers' assertions on."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
sys.path[:0] = [str(REPO / "dv"), str(REPO / "dv" / "tests"), str(REPO / "dv" / "model")]

import jobserver  # noqa: E402
import known_issues  # noqa: E402
from test_top import SUITES, suite_tests  # noqa: E402
from llc_builds import MODEL_DIR, SIM_SEED, TB_DIR, TESTS_DIR, TOPLEVEL, file_lists, list_tests, load_builds  # noqa: E402

# Kind of the known-issues entries that name a test of this run ("four-state::BUILD-MODULE-TEST")
KNOWN_KIND = "four-state"

ASSERTION = re.compile(r"^ERROR: (\S+): \[(\w+)\] (.*)$")
SCOPE = re.compile(r"^\s+Time: (\d+)\s+Scope: (\S+)")


def cocotb_env():
    """Environment that loads cocotb into the simulator through its VPI."""
    import cocotb_tools.config
    import find_libpython

    libpython = find_libpython.find_libpython()
    if libpython is None:
        raise SystemExit("poppy: libpython not found, cocotb cannot start")
    env = dict(os.environ)
    env["GPI_USERS"] = f"{libpython};{cocotb_tools.config.pygpi_entry_point()}"
    env["PYGPI_PYTHON_BIN"] = sys.executable
    env["PYTHONPATH"] = os.pathsep.join([str(MODEL_DIR), str(TESTS_DIR), str(REPO / "dv")])
    env["COCOTB_TOPLEVEL"] = TOPLEVEL
    vpi = subprocess.run(["cocotb-config", "--lib-name-path", "vpi", "icarus"], check=True,
                         capture_output=True, text=True).stdout.strip()
    return env, vpi


def run_one(build, module, test, out, env, vpi, netlist=None):
    """Run one test; return (name, passed, message)."""
    name = f"{build.name}-{module}-{test}"
    folder = out / name
    folder.mkdir(parents=True, exist_ok=True)
    results = folder / "results.xml"
    results.unlink(missing_ok=True)
    test_env = dict(env)
    test_env.update({
        "COCOTB_TEST_MODULES": module,
        "COCOTB_TEST_FILTER": f"^{module}\\.{test}$",
        "COCOTB_RESULTS_FILE": str(results),
        "BW_TB_BUILD": build.name,
        "BW_TB_SEED": str(SIM_SEED),
    })
    for key, value in build.parameters.items():
        test_env[f"BW_TB_{key}"] = str(value)
    command = ["poppy", "sim"]
    if netlist is None:
        for filelist in file_lists():
            command += ["-F", str(filelist)]
    else:
        command += netlist
    command += [str(TB_DIR / "bw_llc_tb.sv"), "--top", TOPLEVEL, "--timescale", "1ns/1ps",
                "-vpi", vpi, "--seed", str(SIM_SEED)]
    command += [f"-G{key}={value}" for key, value in build.parameters.items()]
    start = time.monotonic()
    with open(folder / "sim.log", "w") as log:
        result = subprocess.run(command, cwd=REPO, env=test_env, stdout=log, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start

    # Collect failed assertions with their scopes
    failures = {}
    lines = (folder / "sim.log").read_text(errors="replace").splitlines()
    for index, line in enumerate(lines):
        match = ASSERTION.match(line)
        if match:
            scope = SCOPE.match(lines[index + 1]) if index + 1 < len(lines) else None
            key = f"{match.group(1)} {scope.group(2) if scope else match.group(3)}"
            failures.setdefault(key, int(scope.group(1)) if scope else -1)

    # Keep the failed assertions beside the results for runners that judge one test
    (folder / "failed_assertions.txt").write_text(
        "".join(f"{time_ps} {key}\n" for key, time_ps in sorted(failures.items(), key=lambda x: x[1])))

    # Read the cocotb result; a missing file is a failure
    if not results.exists():
        return name, False, f"no results file, exit {result.returncode} ({seconds:.0f} s)"
    cases = ElementTree.parse(results).getroot().iter("testcase")
    outcomes = [case for case in cases if case.get("name") == test]
    if len(outcomes) != 1:
        return name, False, f"{len(outcomes)} results for {test}"
    failed = outcomes[0].find("failure") is not None or outcomes[0].find("error") is not None
    if failed or failures or result.returncode != 0:
        detail = [f"exit {result.returncode}", "test failed" if failed else "test passed"]
        detail += [f"first at {time_ps} ps: {key}" for key, time_ps in sorted(failures.items(), key=lambda x: x[1])[:8]]
        if len(failures) > 8:
            detail.append(f"and {len(failures) - 8} more assertions")
        return name, False, "; ".join(detail)
    return name, True, f"{seconds:.0f} s"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--plan", default="min:top_basic",
                        help="BUILDS:ENTRIES groups split by ';', each entry a module or module.test, "
                        "or 'all' for the build's suite")
    parser.add_argument("--tests", default="", help="test names, all of each module when empty")
    parser.add_argument("--out", default=str(REPO / "build" / "poppy"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--netlist", nargs="*", help="netlist sources that replace the RTL list")
    parser.add_argument("--every-module", action="store_true", help="fail unless every top-level module runs")
    parser.add_argument("--known", default="", help="file of test names expected to fail, one a line")
    args = parser.parse_args()

    builds, _ = load_builds()
    env, vpi = cocotb_env()
    out = Path(args.out)
    known = []
    if args.known:
        try:
            entries = known_issues.read_entries(Path(args.known))
        except known_issues.KnownIssuesError as error:
            raise SystemExit(f"poppy: {error}") from None
        known = [subject for kind, subject, _, _ in entries if kind == KNOWN_KIND]
    jobs = []

    # Read the plan without the blanks that a plan continued over several make lines holds
    for group in "".join(args.plan.split()).split(";"):
        build_names, modules = group.split(":")
        for build_name in build_names.split(","):
            if modules == "all":
                pairs = suite_tests(build_name)
            else:
                pairs = []
                for entry in modules.split(","):
                    module, _, test = entry.partition(".")
                    names = list_tests(module)
                    if test and test not in names:
                        raise SystemExit(f"poppy: {module} has no test {test}")
                    pairs += [(module, name) for name in ([test] if test else names)]
            for module, test in pairs:
                if args.tests and test not in args.tests.split(","):
                    continue
                jobs.append((builds[build_name], module, test))
    if not jobs:
        raise SystemExit("poppy: no test selected")

    # Refuse a plan that leaves out a top-level test module
    if args.every_module:
        modules = {entry.partition(".")[0] for suite in SUITES.values() for entry in suite}
        missing = sorted(modules - {module for _, module, _ in jobs})
        if missing:
            raise SystemExit(f"poppy: the plan runs no test of {', '.join(missing)}")

    # Run the tests, and fail on a failed test, a failed assertion or a listed test that passes
    print(f"poppy: {len(jobs)} tests on {args.jobs} workers", flush=True)
    slots = jobserver.Slots()

    def run_in_slot(*job):
        with slots.slot():
            return run_one(*job)

    bad = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_in_slot, *job, out, env, vpi, args.netlist) for job in jobs]
        for future in as_completed(futures):
            name, passed, message = future.result()
            if any(fnmatch.fnmatchcase(name, pattern) for pattern in known):
                state = "KNOWN" if not passed else "UNEXPECTED PASS"
                bad += passed
            else:
                state = "PASS" if passed else "FAIL"
                bad += not passed
            print(f"poppy: {state} {name}: {message}", flush=True)
    print(f"poppy: {len(jobs) - bad} of {len(jobs)} as expected", flush=True)
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
