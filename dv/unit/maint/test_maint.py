"""Build the maintenance engine with the register block and run its tests at several sizes."""

import json
from pathlib import Path

import pytest
from cocotb_tools.runner import get_results, get_runner

import sim_build

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "unit" / "maint"

BUILDS = {
    "small": {"NUM_SLICES": 8, "NUM_WAYS": 16, "NUM_SETS": 64, "NUM_PARTS": 16},
    "min": {"NUM_SLICES": 1, "NUM_WAYS": 8, "NUM_SETS": 16, "NUM_PARTS": 1},
    "odd": {"NUM_SLICES": 3, "NUM_WAYS": 12, "NUM_SETS": 32, "NUM_PARTS": 4},
}


def sources():
    rtl = ROOT / "rtl"
    files = [rtl / "pkg" / "bw_pkg.sv", rtl / "common" / "bw_fifo.sv"]
    files += [rtl / "regs" / f"{name}.sv" for name in ("bw_regs_counters", "bw_regs_errlog", "bw_regs_maint",
                                                       "bw_regs_ways", "bw_regs_cost",
                                                       "bw_regs")]
    files += [rtl / "maint" / "bw_maint.sv"]
    checkers = ROOT / "dv" / "checkers"
    files += [checkers / f"{name}.sv" for name in ("bw_fifo_chk", "bw_regs_chk", "bw_maint_chk")]
    files.append(HERE / "tb_maint.sv")
    return files


@pytest.mark.parametrize("name", list(BUILDS))
def test_maint(name):
    print(f"building {name}", flush=True)
    build_dir = sim_build.build(sources(), "tb_maint", BUILD / name, parameters=BUILDS[name], label=f"maint {name}",
                                args=["--assert", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign",
                                      "unique"])
    print(f"running the maintenance tests on {name}", flush=True)
    results = get_runner("verilator").test(
        hdl_toplevel="tb_maint", hdl_toplevel_lang="verilog", test_module=["maint_tests", "way_tests"], build_dir=build_dir,
        test_dir=build_dir, extra_env={"BW_PARAMS": json.dumps(BUILDS[name])}, test_args=[],
        plusargs=sim_build.coverage_plusargs(f"maint-{name}"))
    tests, failed = get_results(results)
    print(f"{name}: {tests} cocotb tests, {failed} failed", flush=True)
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {tests} cocotb tests failed, see {build_dir}"
