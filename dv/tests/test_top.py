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
                "top_wayfault", "top_waypower_cycles", "top_qdepth", "top_log_clear", "top_reorder",
                "top_spec_edges", "top_wb_idle", "top_same_id"],
    "min": ["top_basic", "top_bursts", "top_order", "top_regs", "top_reset", "top_partition", "top_cost",
            "top_thresh",
            "top_cost_cores", "top_review", "top_errors", "top_maint", "top_ecc", "top_ecc_log", "top_hazards",
            "top_soak", "top_stash", "top_stray", "top_waypower",
            "top_wayfault", "top_waypower_cycles", "top_qdepth", "top_log_clear", "top_reorder",
            "top_spec_edges", "top_wb_idle", "top_same_id"],
    "odd": ["top_basic", "top_order", "top_reset", "top_partition", "top_cost_cores", "top_review", "top_errors",
            "top_thresh",
            "top_maint", "top_ecc", "top_hazards", "top_stash", "top_stray", "top_waypower",
            "top_wayfault", "top_waypower_cycles", "top_qdepth", "top_log_clear", "top_reorder",
            "top_spec_edges", "top_wb_idle", "top_same_id"],
    "max": ["top_basic", "top_order", "top_reset", "top_review", "top_errors"],
    "mid": ["top_basic", "top_order", "top_reset", "top_partition", "top_review", "top_errors", "top_thresh"],
}

# Suites that mid and max add in CI, as far as the shortened runs below pay for them. make soak runs every
# random test on every build.
SUITES["mid"] += ["top_regs", "top_ecc_log", "top_stray", "top_waypower"]
SUITES["max"] += ["top_regs", "top_ecc_log"]

# The short write-back entry case on the builds that leave out top_hazards
SUITES["mid"] += ["top_hazards.drained_write_back_entry_frees_while_idle"]
SUITES["max"] += ["top_hazards.drained_write_back_entry_frees_while_idle"]

# Queue depth on max, whose 64 MSHRs give the largest depth, as far as its short tests go
SUITES["max"] += ["top_qdepth.largest_depth_at_weight_255", "top_qdepth.same_cycle_handshakes_at_a_miss_ar",
                  "top_qdepth.weight_zero_read_after_fill_hits", "top_qdepth.dropped_responses_keep_the_depth"]

# Random runs that CI shortens on the default build, as a factor on BW_TB_SCALE, to pay for the mid and max
# additions. make soak runs them at full length, because it calls the tests without this table, and
# BW_TB_FULL_LENGTH=1 turns the table off. The error and stray response tests are not here, because at half
# length they no longer reach every kind of error or response that they require.
CI_SCALE = {
    ("default", "top_basic.random_mix_with_backpressure"): 0.5,
    ("default", "top_reset.reset_in_mid_traffic"): 0.5,
    ("default", "top_partition.victims_stay_inside_masks"): 0.5,
    ("default", "top_partition.masks_change_under_random_traffic"): 0.5,
    ("default", "top_maint.operations_under_random_traffic"): 0.67,
    ("default", "top_ecc.random_traffic_with_ram_errors"): 0.5,
    ("default", "top_ecc.error_log_read_under_traffic"): 0.5,
    ("default", "top_stash.random_traffic_with_stashes"): 0.5,
    ("default", "top_qdepth.random_traffic_with_weights"): 0.5,
    ("min", "top_qdepth.random_traffic_with_weights"): 0.5,
    ("odd", "top_qdepth.random_traffic_with_weights"): 0.5,
    ("default", "top_hazards.random_traffic_with_late_write_responses"): 0.25,
}


def suite_tests(build_name):
    """The (module, test) pairs of a build's suite, whose entries are modules or single module.test names."""
    pairs = []
    for entry in SUITES[build_name]:
        module, _, test = entry.partition(".")
        tests = list_tests(module)
        if test and test not in tests:
            raise ValueError(f"suite of {build_name}: {module} has no test {test}")
        pairs += [(module, name) for name in ([test] if test else tests) if (module, name) not in pairs]
    return pairs


for _build, _name in CI_SCALE:
    if tuple(_name.split(".")) not in suite_tests(_build):
        raise ValueError(f"CI_SCALE names {_name}, which is not in the suite of {_build}")


def _cases():
    selected = os.environ.get("BW_TB_BUILDS")
    names = selected.split(",") if selected else list(SUITES)
    modules = os.environ.get("BW_TB_MODULES")
    cases = []
    for build_name in names:
        for module, test in suite_tests(build_name):
            if modules and module not in modules.split(","):
                continue
            cases.append(pytest.param(build_name, module, test, id=f"{build_name}-{module}-{test}"))
    return cases


@pytest.mark.parametrize("build_name,module,test", _cases())
def test_top(build_name, module, test):
    extra_env = None
    factor = None if os.environ.get("BW_TB_FULL_LENGTH") == "1" else CI_SCALE.get((build_name, f"{module}.{test}"))
    if factor is not None:
        extra_env = {"BW_TB_SCALE": f"{factor * float(os.environ.get('BW_TB_SCALE', '1')):g}"}
    print(f"build {build_name} from {BUILD_SOURCE}: {module}.{test}"
          + (f", shortened to scale {extra_env['BW_TB_SCALE']}" if extra_env else ""), flush=True)
    tests, failures = run(BUILDS[build_name], module, test, extra_env=extra_env)
    assert tests == 1, f"{module}.{test} did not run"
    assert failures == 0, f"{module}.{test} failed on build {build_name}"
