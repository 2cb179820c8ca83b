"""Soak run of the random top-level tests."""

import argparse
import concurrent.futures
import json
import os
import re
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
sys.path[:0] = [str(REPO / "dv"), str(REPO / "dv" / "tests"), str(REPO / "dv" / "model")]

SOAK_LIST = REPO / "dv" / "tests" / "cases" / "soak.txt"
BUILD_ORDER = ["min", "odd", "mid", "max", "default"]
CHILD = """
import sys
from llc_builds import load_builds, run
builds, _ = load_builds()
tests, failures = run(builds[sys.argv[1]], sys.argv[2], sys.argv[3], seed=int(sys.argv[4]))
sys.exit(0 if tests == 1 and failures == 0 else 1)
"""


def parse_seeds(text):
    """A count (10), a range (100-199) or a list (3,17,40)."""
    text = text.strip()
    if re.fullmatch(r"\d+", text):
        return list(range(1, int(text) + 1))
    seeds = []
    for part in text.split(","):
        if "-" in part:
            first, last = (int(value) for value in part.split("-"))
            seeds += range(first, last + 1)
        elif part:
            seeds.append(int(part))
    return seeds


def read_list(path):
    """Tests of the soak list, one module.test a line; a malformed or unknown line stops the run."""
    from llc_builds import list_tests
    if not path.is_file():
        raise SystemExit(f"soak: {path} is missing")
    tests = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        module, _, name = text.partition(".")
        if not name or " " in text:
            raise SystemExit(f"soak: {path}:{number}: expected module.test")
        if not (REPO / "dv" / "tests" / f"{module}.py").is_file() or name not in list_tests(module):
            raise SystemExit(f"soak: {path}:{number}: no test {text}")
        tests.append(text)
    if not tests:
        raise SystemExit(f"soak: {path} lists no test")
    return tests


def plan(builds, tests, seeds):
    # Every listed test runs on every build, whatever the CI suite of that build holds
    return [(build, name, seed) for seed in seeds for build in builds for name in tests]


def first_error(log_file):
    """The first line of the log that says why the run failed, the most telling kind first."""
    if not log_file.exists():
        return "no simulator log"
    lines = log_file.read_text(errors="replace").splitlines()
    for pattern in (r"scoreboard mismatch|%Error|%Fatal|Assertion failed",
                    r"\w+(Error|Exception): ",
                    r"Watchdog|Traceback|\bFAIL\b(?!=)"):
        for line in lines:
            if re.search(pattern, line):
                return " ".join(line.split())[:300]
    return "no error line in the simulator log"


def result_of(results_xml):
    """(tests, failures) from a cocotb results file, or None when it cannot be read."""
    try:
        tree = ElementTree.parse(results_xml)
    except (OSError, ElementTree.ParseError):
        return None
    cases = list(tree.iter("testcase"))
    failed = sum(1 for case in cases if case.find("failure") is not None or case.find("error") is not None)
    return len(cases), failed


def run_one(build, name, seed, scale, timeout, out):
    module, test = name.split(".")
    suffix = f"-soak-seed{seed}"
    run_dir = REPO / "build" / "tb" / build / "run" / (name + suffix)
    results_xml = run_dir / "results.xml"
    results_xml.unlink(missing_ok=True)
    env = dict(os.environ)
    env.update({
        "BW_TB_SCALE": str(scale),
        "BW_TB_SCOREBOARD": "1",
        "BW_TB_RUN_SUFFIX": suffix,
        "BW_TB_REUSE_BUILD": "1",
        "PYTHONPATH": os.pathsep.join(sys.path[:3] + [env.get("PYTHONPATH", "")]),
    })
    env.pop("BW_TB_SCOREBOARD_CONTINUE", None)
    env.pop("BW_COVERAGE_DIR", None)
    log_path = out / "logs" / f"{build}-{name}-seed{seed}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        child = subprocess.Popen([sys.executable, "-c", CHILD, build, module, test, str(seed)], cwd=REPO, env=env,
                                 stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = child.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(child.pid, signal.SIGKILL)
            child.wait()
            code = None
    seconds = time.monotonic() - start
    result = result_of(results_xml)
    if code is None:
        status, reason = "timeout", f"no result after {timeout} s"
    elif result is None:
        status, reason = "no result", f"exit code {code}, no results file"
    elif result[0] != 1:
        status, reason = "no result", f"{result[0]} test results, expected 1"
    elif result[1] or code != 0:
        status, reason = "fail", first_error(run_dir / "sim.log")
    else:
        status, reason = "pass", ""
    if status == "pass" and code != 0:
        status, reason = "crash", f"exit code {code}"
    transactions = 0
    sim_log = run_dir / "sim.log"
    if sim_log.exists():
        found = re.findall(r"done: (\d+) reads, (\d+) writes", sim_log.read_text(errors="replace"))
        if found:
            transactions = sum(int(reads) + int(writes) for reads, writes in found)
    return {"build": build, "test": name, "seed": seed, "status": status, "reason": reason,
            "seconds": round(seconds, 1), "transactions": transactions, "log": str(sim_log.relative_to(REPO))}


def prebuild(builds):
    """Compile every build once before the runs reuse it."""
    from llc_builds import ensure_built, load_builds
    known, _ = load_builds()
    for build in builds:
        print(f"soak: building {build}", flush=True)
        ensure_built(known[build])


def summary(records, wall, out):
    lines = []
    by_key = {}
    for record in records:
        by_key.setdefault((record["build"], record["test"]), []).append(record)
    lines.append(f"{'build':8} {'test':55} {'seeds':>5} {'failed':>6} {'txns':>8} {'seconds':>8}")
    for (build, test), group in sorted(by_key.items(), key=lambda item: (BUILD_ORDER.index(item[0][0]), item[0][1])):
        failed = sum(1 for record in group if record["status"] != "pass")
        lines.append(f"{build:8} {test:55} {len(group):5} {failed:6} {sum(r['transactions'] for r in group):8} "
                     f"{sum(r['seconds'] for r in group):8.0f}")
    failures = [record for record in records if record["status"] != "pass"]
    seeds = sorted({record["seed"] for record in records})
    lines.append("")
    lines.append(f"runs {len(records)}, seeds {len(seeds)} ({seeds[0] if seeds else '-'} to "
                 f"{seeds[-1] if seeds else '-'}), failed {len(failures)}, transactions "
                 f"{sum(r['transactions'] for r in records)}, wall time {wall / 60:.1f} min")
    for record in failures:
        lines.append(f"FAILED {record['build']} {record['test']} seed {record['seed']}: {record['status']}, "
                     f"{record['reason']} ({record['log']})")
    text = "\n".join(lines) + "\n"
    (out / "summary.txt").write_text(text)
    return text, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", default="10")
    parser.add_argument("--scale", type=float, default=4.0)
    parser.add_argument("--builds", default=",".join(BUILD_ORDER))
    parser.add_argument("--tests", help="tests of the soak list to run, all by default")
    parser.add_argument("--list", type=Path, default=SOAK_LIST, help="soak list")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=1800.0, help="wall-clock seconds that one run may take")
    parser.add_argument("--hours", type=float, default=0.0, help="start no run after this many hours, 0 for no limit")
    parser.add_argument("--out", default=str(REPO / "build" / "soak"))
    args = parser.parse_args()

    builds = [name for name in BUILD_ORDER if name in args.builds.split(",")]
    unknown = set(args.builds.split(",")) - set(BUILD_ORDER)
    listed = read_list(args.list)
    tests = [name for name in args.tests.split(",") if name] if args.tests else listed
    missing = [name for name in tests if name not in listed]
    if unknown or missing:
        parser.error(f"unknown builds {sorted(unknown)} or tests {missing}")
    # Keep the compile command, and with it the build stamp, the same from run to run
    os.environ.setdefault("BW_BUILD_JOBS", "2")
    os.environ.pop("BW_COVERAGE_DIR", None)
    out = Path(args.out)
    (out / "logs").mkdir(parents=True, exist_ok=True)
    print(f"soak: {len(listed)} tests listed in {args.list}", flush=True)
    runs = plan(builds, tests, parse_seeds(args.seeds))
    if not runs:
        print("soak: no run selected", flush=True)
        return 1
    print(f"soak: {len(runs)} runs, builds {builds}, scale {args.scale}, {args.jobs} at a time", flush=True)

    # Compile first, so that the wall-clock limit of a run counts simulation only
    started = time.monotonic()
    try:
        prebuild(builds)
    except Exception as error:
        print(f"soak: build failed: {error}", flush=True)
        return 1

    records = []
    lock = threading.Lock()
    deadline = started + args.hours * 3600 if args.hours else None

    # Stop starting runs on an interrupt, let the running ones finish and still print the summary
    stop = threading.Event()

    def interrupted(number, frame):
        print("soak: interrupted, waiting for the runs in progress", flush=True)
        stop.set()

    signal.signal(signal.SIGINT, interrupted)
    signal.signal(signal.SIGTERM, interrupted)
    results_file = out / "results.jsonl"
    results_file.write_text("")

    def task(entry):
        if stop.is_set() or (deadline is not None and time.monotonic() > deadline):
            return None
        record = run_one(*entry, args.scale, args.timeout, out)
        with lock:
            records.append(record)
            with open(results_file, "a") as handle:
                handle.write(json.dumps(record) + "\n")
            word = "ok" if record["status"] == "pass" else record["status"].upper()
            print(f"soak [{len(records)}/{len(runs)}] {word} {record['build']} {record['test']} seed {record['seed']} "
                  f"{record['seconds']:.0f} s {record['reason']}", flush=True)
        return record

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(task, runs))
    skipped = len(runs) - len(records)
    text, failures = summary(records, time.monotonic() - started, out)
    print(text, end="", flush=True)
    if skipped:
        print(f"soak: {skipped} runs not started before the time limit or the interrupt", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
