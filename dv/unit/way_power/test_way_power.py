"""Build the way power controller with its checker and run its tests at several sizes."""

import json
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

import sim_build

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "unit" / "way_power"

BUILDS = {
    "min": {"NUM_SLICES": 1, "NUM_WAYS": 8},
    "odd": {"NUM_SLICES": 3, "NUM_WAYS": 12},
    "default": {"NUM_SLICES": 8, "NUM_WAYS": 16},
}


def sources():
    rtl = ROOT / "rtl"
    return [rtl / "lint" / "verilator.vlt", rtl / "pkg" / "bw_pkg.sv", rtl / "common" / "bw_sync.sv",
            rtl / "top" / "bw_way_power.sv", ROOT / "dv" / "checkers" / "bw_way_power_chk.sv"]


@pytest.mark.parametrize("name", list(BUILDS))
def test_way_power(name):
    print(f"building {name}", flush=True)
    build_dir = sim_build.build(sources(), "bw_way_power", BUILD / name, parameters=BUILDS[name],
                                label=f"way power {name}",
                                args=["--assert", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign",
                                      "unique", "--x-initial", "unique"])
    print(f"running the way power tests on {name}", flush=True)
    results = get_runner("verilator").test(
        hdl_toplevel="bw_way_power", hdl_toplevel_lang="verilog", test_module="way_power_tests",
        build_dir=build_dir, test_dir=build_dir, extra_env={"BW_PARAMS": json.dumps(BUILDS[name])},
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"]
        + sim_build.coverage_plusargs(f"way-power-{name}"), log_file=build_dir / "test.log")
    tests, failed = get_results(results)
    print(f"{name}: {tests} cocotb tests, {failed} failed", flush=True)
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {tests} cocotb tests failed, see {build_dir}/test.log"
