"""Build the slice unit testbench and run its cocotb tests."""

from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

import sim_build

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "unit" / "tag_pipe"

BUILDS = {
    "small": {"NUM_WAYS": 16, "NUM_SETS": 16, "NUM_MSHRS": 48, "NUM_PARTS": 16},
    "mshr16": {"NUM_WAYS": 8, "NUM_SETS": 16, "NUM_MSHRS": 16, "NUM_PARTS": 1},
    "odd": {"NUM_WAYS": 12, "NUM_SETS": 64, "NUM_MSHRS": 32, "NUM_PARTS": 4},
    "mid": {"NUM_WAYS": 10, "NUM_SETS": 32, "NUM_MSHRS": 24, "NUM_PARTS": 7},
    "default": {"NUM_WAYS": 16, "NUM_SETS": 2048, "NUM_MSHRS": 48, "NUM_PARTS": 16},
}


def sources():
    """Design files in compile order, the slice checkers and the testbench top."""
    rtl = ROOT / "rtl"
    files = [rtl / "pkg" / "bw_pkg.sv", rtl / "common" / "bw_secded_pkg.sv",
             rtl / "slice" / "bw_tag_pipe_pkg.sv"]
    files += sorted((rtl / "if").glob("*.sv"))
    files += sorted(p for p in (rtl / "common").glob("bw_*.sv") if "pkg" not in p.name)
    files += sorted((rtl / "cost").glob("*.sv"))
    for name in ["bw_data_array", "bw_repl_eligible", "bw_repl", "bw_fill_buf", "bw_writeback",
                 "bw_mshr", "bw_replay_q", "bw_out_q", "bw_tag_pipe_tags", "bw_tag_pipe_state",
                 "bw_tag_pipe_decide", "bw_tag_pipe_admit", "bw_tag_pipe_lookup", "bw_tag_pipe_fix",
                 "bw_tag_pipe_weigh", "bw_tag_pipe_commit", "bw_tag_pipe_back", "bw_tag_pipe",
                 "bw_slice"]:
        files.append(rtl / "slice" / f"{name}.sv")
    checkers = ROOT / "dv" / "checkers"
    files += [checkers / f"{name}.sv" for name in [
        "bw_mshr_chk", "bw_replay_q_chk", "bw_tag_pipe_chk", "bw_fifo_chk", "bw_data_array_chk",
        "bw_data_read_chk",
        "bw_fill_buf_chk", "bw_repl_chk", "bw_writeback_chk", "bw_cost_chk", "bw_tag_pipe_cover",
        "bw_cost_cover", "bw_writeback_cover"]]
    files.append(HERE / "tb_slice.sv")
    return files


def build(name):
    # Parallel test workers share one build per parameter set
    return sim_build.build(sources(), "tb_slice", BUILD / name, parameters=BUILDS[name], label=f"slice {name}",
                           args=["--assert", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign",
                                 "unique"])


def run(name, testcase, extra_env=None, module="slice_tests"):
    build_dir = build(name)
    results = get_runner("verilator").test(
        hdl_toplevel="tb_slice",
        hdl_toplevel_lang="verilog",
        test_module=module,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir / testcase,
        extra_env=extra_env or {},
        test_args=[],
        plusargs=sim_build.coverage_plusargs(f"slice-{name}-{module}-{testcase}"),
    )
    print(f"results in {results}", flush=True)

    # A filter that matches no test leaves an empty result, which must not pass
    tests, failed = get_results(results)
    assert tests == 1, f"{module}.{testcase}: {tests} cocotb tests ran, expected 1"
    assert failed == 0, f"{module}.{testcase} failed"


SMALL_TESTS = [
    "main_path", "random_traffic", "random_hot_lines", "same_line_back_to_back", "merge_before_fill",
    "four_targets_then_write", "fifth_target_wakeup", "cost_saturated", "self_fill_pending",
    "self_fill_keeps_row", "merge_around_self_fill", "streaming_misses", "read_hit_rate", "line_order_wait",
    "reset_mid_traffic",
]

ERROR_TESTS = [
    "tag_errors", "tag_error_ops_in_flight", "tag_errors_in_four_sets_at_once", "tag_errors_in_two_ways",
    "stuck_tag_bit", "data_errors", "data_corrected_on_every_path",
]


STRAY_TESTS = ["stray_responses_while_idle", "stray_responses_under_traffic"]


@pytest.mark.parametrize("name", ["small", "odd", "mshr16"])
@pytest.mark.parametrize("testcase", STRAY_TESTS)
def test_stray(name, testcase):
    run(name, testcase, module="slice_stray_tests")


@pytest.mark.parametrize("testcase", SMALL_TESTS)
def test_small(testcase):
    run("small", testcase)


STASH_TESTS = [
    "stash_fill_costs", "stash_from_write_buffer", "stash_hit_is_ordinary", "stash_merge_is_ordinary",
    "merge_into_stash", "stash_random_traffic",
]


@pytest.mark.parametrize("testcase", STASH_TESTS)
def test_stash(testcase):
    run("small", testcase, module="slice_stash_tests")


def test_stash_odd():
    run("odd", "stash_random_traffic", module="slice_stash_tests")


@pytest.mark.parametrize("testcase", ERROR_TESTS)
def test_errors(testcase):
    run("small", testcase, module="slice_error_tests")


def test_mshr16_one_way():
    run("mshr16", "mshrs_busy_one_way")


@pytest.mark.parametrize("testcase", ["random_traffic", "random_hot_lines", "main_path"])
def test_odd(testcase):
    run("odd", testcase)


@pytest.mark.parametrize("testcase", ["main_path", "streaming_misses"])
def test_default(testcase):
    run("default", testcase)


@pytest.mark.parametrize("name", ["mid", "odd"])
def test_power_up_fill_past_the_last_way(name):
    run(name, "power_up_fill_of_a_way_past_the_last")


MAINT_TESTS = [
    "line_ops", "set_ops", "set_op_again", "set_op_hot_writer", "set_fence",
    "maint_keeps_replay_slots", "replay_live_mshr", "poisoned_writeback", "occupancy_events", "miss_behind_clean_invalidate", "maint_under_traffic",
    "set_walk_wakes_at_fills_of_its_set", "idle_rate_and_wb_busy",
]


@pytest.mark.parametrize("testcase", MAINT_TESTS)
def test_maint(testcase):
    run("small", testcase, module="slice_maint_tests")


@pytest.mark.parametrize("testcase", ["maint_under_traffic", "set_ops"])
def test_maint_odd(testcase):
    run("odd", testcase, module="slice_maint_tests")


@pytest.mark.parametrize("testcase", ["line_ops", "miss_behind_clean_invalidate"])
def test_maint_default(testcase):
    run("default", testcase, module="slice_maint_tests")


POWER_TESTS = [
    "victims_follow_the_ways_on", "woken_way_taken_first", "line_in_way_not_looked_up",
    "held_tag_of_way_not_looked_up_never_hits", "drain_of_leaving_ways", "power_cycle_under_traffic",
]


@pytest.mark.parametrize("testcase", POWER_TESTS)
def test_power(testcase):
    run("small", testcase, module="slice_power_tests")


@pytest.mark.parametrize("testcase", ["victims_follow_the_ways_on", "drain_of_leaving_ways",
                                      "power_cycle_under_traffic"])
def test_power_odd(testcase):
    run("odd", testcase, module="slice_power_tests")


@pytest.mark.parametrize("target,label", [("tag", "a_tag_no_access_in_shutdown"),
                                          ("data", "a_no_access_in_shutdown")])
def test_access_in_shutdown_is_flagged(target, label):
    """The bound checkers stop the simulation at a RAM request to a way that is shut down."""
    build_dir = build("small")
    test_dir = build_dir / f"access_in_shutdown_{target}"
    log = test_dir / "sim.log"
    test_dir.mkdir(parents=True, exist_ok=True)
    # The checker stops the simulator, which then exits with an error
    results = test_dir / "results.xml"
    try:
        results = get_runner("verilator").test(
            hdl_toplevel="tb_slice",
            hdl_toplevel_lang="verilog",
            test_module="slice_power_tests",
            testcase="access_in_shutdown_is_flagged",
            build_dir=build_dir,
            test_dir=test_dir,
            extra_env={"SHUTDOWN_TARGET": target},
            test_args=[],
            log_file=log,
        )
    except RuntimeError as error:
        print(f"simulator exit: {error}", flush=True)
    text = log.read_text(errors="replace")
    flagged = [line for line in text.splitlines() if "Assertion failed" in line]
    print(f"results in {results}, log in {log}", flush=True)
    for line in flagged:
        print(line, flush=True)
    assert any(label in line for line in flagged), f"no {label} failure in {log}"
    tests, failed = get_results(results) if results.exists() else (0, 0)
    assert failed == tests, f"{tests} tests ran and {failed} failed, expected the run to fail"
