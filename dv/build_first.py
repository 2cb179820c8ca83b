"""Pytest plugin that starts the top-level builds with the session."""

import os
import sys
import threading
from pathlib import Path

import jobserver

# Slowest build first, from the coverage builds of a whole run of make test
BUILD_ORDER = ["default", "max", "odd", "mid", "min"]


def _top_level_selected(config):
    """True when the session runs top-level tests on several workers."""
    workers = getattr(config.option, "numprocesses", None)
    if hasattr(config, "workerinput") or not isinstance(workers, int) or workers < 2:
        return False
    tests = (Path(config.rootpath) / "dv" / "tests" / "test_top.py").resolve()
    for arg in config.args:
        path = Path(arg.split("::")[0]).resolve()
        if path == tests or path in tests.parents:
            return True
    return False


def _build(build, failures, slots, cancel):
    import llc_builds

    # Give up a build that still waits for a slot when the session ends, because its tests
    # have built it by then and the slot may not come before the other targets of make end
    token = slots.acquire(cancel)
    if token is False:
        return
    try:
        llc_builds.ensure_built(build)
    except Exception as error:
        # The workers build it again and report the error on their first test
        failures.append(f"{build.name}: {error}")
    finally:
        slots.release(token)


def pytest_sessionstart(session):
    config = session.config
    config.build_threads = []
    config.build_failures = []
    config.build_cancel = threading.Event()
    if not _top_level_selected(config):
        return
    sys.path.insert(0, str(Path(config.rootpath) / "dv" / "tests"))
    import llc_builds
    import test_top

    builds, _ = llc_builds.load_builds()
    selected = os.environ.get("BW_TB_BUILDS")
    names = selected.split(",") if selected else list(test_top.SUITES)
    names = sorted(names, key=lambda name: BUILD_ORDER.index(name) if name in BUILD_ORDER else 0)
    print(f"\nbuild_first: starting top-level builds {', '.join(names)}", flush=True)

    # Under a job server each build waits for a slot of its own, because the first worker
    # already runs on the slot that make gave to this session
    slots = jobserver.Slots(own_slot=False)
    for name in names:
        arguments = (builds[name], config.build_failures, slots, config.build_cancel)
        thread = threading.Thread(target=_build, args=arguments, daemon=True)
        thread.start()
        config.build_threads.append(thread)


def _rank(item):
    """Tests without a top-level build first, then the top-level ones from the quickest build on."""
    callspec = getattr(item, "callspec", None)
    if callspec is None or "build_name" not in callspec.params:
        return 0
    name = callspec.params["build_name"]
    return len(BUILD_ORDER) - BUILD_ORDER.index(name) if name in BUILD_ORDER else len(BUILD_ORDER) + 1


def pytest_collection_modifyitems(config, items):
    items.sort(key=_rank)


def pytest_sessionfinish(session):
    config = session.config
    if hasattr(config, "build_cancel"):
        config.build_cancel.set()
    for thread in getattr(config, "build_threads", []):
        thread.join()
    for failure in getattr(config, "build_failures", []):
        print(f"build_first: {failure}", flush=True)
