"""Top-level tests on the simulator builds."""

import os

import pytest

from llc_builds import list_tests, load_builds, run

BUILDS, BUILD_SOURCE = load_builds()

# Test modules per build; corner builds run the protocol and reset tests
SUITES = {
    "default": ["top_basic", "top_bursts", "top_order", "top_regs", "top_reset", "top_partition",
                "top_thresh",
                "top_cost", "top_cost_cores", "top_review", "top_perf", "top_errors", "top_maint", "top_ecc",
                "top_ecc_log", "top_hazards", "top_stash", "top_stray", "top_waypower",
                "top_wayfault", "top_waypower_cycles"],
    "min": ["top_basic", "top_bursts", "top_order", "top_regs", "top_reset", "top_partition", "top_cost",
            "top_thresh",
            "top_cost_cores", "top_review", "top_errors", "top_maint", "top_ecc", "top_ecc_log", "top_hazards",
            "top_soak", "top_stash", "top_stray", "top_waypower",
            "top_wayfault", "top_waypower_cycles"],
    "odd": ["top_basic", "top_order", "top_reset", "top_partition", "top_cost_cores", "top_review", "top_errors",
            "top_thresh",
            "top_maint", "top_ecc", "top_hazards", "top_stash", "top_stray", "top_waypower",
            "top_wayfault", "top_waypower_cycles"],
    "max": ["top_basic", "top_order", "top_reset", "top_review", "top_errors"],
    "mid": ["top_basic", "top_order", "top_reset", "top_partition", "top_review", "top_errors", "top_thresh"],
}


def _cases():
    selected = os.environ.get("BW_TB_BUILDS")
    names = selected.split(",") if selected else list(SUITES)
    modules = os.environ.get("BW_TB_MODULES")
    cases = []
    for build_name in names:
        for module in SUITES[build_name]:
            if modules and module not in modules.split(","):
                continue
            for test in list_tests(module):
                cases.append(pytest.param(build_name, module, test, id=f"{build_name}-{module}-{test}"))
    return cases


@pytest.mark.parametrize("build_name,module,test", _cases())
def test_top(build_name, module, test):
    print(f"build {build_name} from {BUILD_SOURCE}: {module}.{test}", flush=True)
    tests, failures = run(BUILDS[build_name], module, test)
    assert tests == 1, f"{module}.{test} did not run"
    assert failures == 0, f"{module}.{test} failed on build {build_name}"
