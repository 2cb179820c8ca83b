"""Pytest plugin that records which tests passed, and skips tests that a record shows passed."""

import json
import os
import subprocess
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[1]

# Written by make test, read by the unmutated runs of make mutants
RECORD_ENV = "BW_TEST_RECORD"
REUSE_ENV = "BW_REUSE_RECORD"
REUSE_LOG_ENV = "BW_REUSE_LOG"


def _git(*args):
    result = subprocess.run(["git", *args], cwd=REPO, capture_output=True, text=True)
    return result.stdout.strip() if result.returncode == 0 else None


def _tool_version(command):
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except OSError:
        return None
    return result.stdout.strip() if result.returncode == 0 else None


def source_state():
    """Commit, tree state and tools of the tree, or None for a tree without a clean commit."""
    commit = _git("rev-parse", "HEAD")
    status = _git("status", "--porcelain", "--untracked-files=normal")
    if not commit or status is None or status:
        return None
    return {
        "commit": commit,
        "python": sys.version,
        "verilator": _tool_version(["verilator", "--version"]),
    }


def _is_controller(config):
    return not hasattr(config, "workerinput")


_recording = None


def pytest_configure(config):
    global _recording
    config.test_record = None
    if os.environ.get(RECORD_ENV) and _is_controller(config):
        path = Path(os.environ[RECORD_ENV])
        path.unlink(missing_ok=True)
        config.test_record = _recording = {"path": path, "state": source_state(), "phases": {}}


def pytest_runtest_logreport(report):
    if _recording is None:
        return
    if report.failed:
        outcome = "failed"
    elif hasattr(report, "wasxfail") or report.skipped:
        outcome = "not passed"
    else:
        outcome = "passed"
    phases = _recording["phases"].setdefault(report.nodeid, {})
    if phases.get(report.when) != "failed":
        phases[report.when] = outcome


def pytest_sessionfinish(session, exitstatus):
    record = session.config.test_record
    if record is None:
        return

    # Record nothing from a tree that changed while the tests ran
    state = source_state()
    if record["state"] is None or state != record["state"]:
        print("\nresult_record: the tree is not a clean commit, so no results are recorded", flush=True)
        return

    results = {}
    for nodeid, phases in record["phases"].items():
        passed = phases.get("call") == "passed" and all(value == "passed" for value in phases.values())
        results[nodeid] = "passed" if passed else "not passed"
    path = record["path"]
    path.parent.mkdir(parents=True, exist_ok=True)
    temporary = path.with_suffix(".tmp")
    temporary.write_text(json.dumps({"state": state, "exit": int(exitstatus), "results": results}, indent=1))
    temporary.replace(path)
    passed = sum(value == "passed" for value in results.values())
    print(f"\nresult_record: {passed} of {len(results)} tests passed at {state['commit'][:12]}, "
          f"recorded in {path}", flush=True)


def passed_tests(path):
    path = Path(path)
    record = json.loads(path.read_text())
    return {nodeid for nodeid, outcome in record["results"].items() if outcome == "passed"}


def check_record(path):
    """Why the record at path cannot be reused for this tree, or None when it can."""
    path = Path(path)
    if not path.is_file():
        return f"{path} is missing"
    try:
        record = json.loads(path.read_text())
    except ValueError:
        return f"{path} cannot be read"
    if not isinstance(record.get("results"), dict):
        return f"{path} holds no results"
    state = source_state()
    if state is None:
        return "the tree is not a clean commit"
    if record.get("state") != state:
        return "it was made at another commit or with other tools"
    return None


def tree_nodeid(item):
    """Test id with its path from the top of the tree, whatever folder pytest took as its root."""
    try:
        path = Path(item.path).resolve().relative_to(REPO)
    except ValueError:
        return item.nodeid
    _, separator, rest = item.nodeid.partition("::")
    return f"{path.as_posix()}{separator}{rest}"


def pytest_collection_modifyitems(config, items):
    path = os.environ.get(REUSE_ENV)
    if not path:
        return
    # The caller has checked that the record belongs to the tree this copy was made from
    passed = passed_tests(path)
    log = os.environ.get(REUSE_LOG_ENV)
    lines = []
    for item in items:
        nodeid = tree_nodeid(item)
        reused = nodeid in passed
        lines.append(f"{'reused' if reused else 'run'} {nodeid}\n")
        if reused:
            item.add_marker(pytest.mark.skip(reason="passed in make test at this commit"))
    if log:
        with open(log, "a") as out:
            out.write("".join(lines))
