"""Build the MSHR file with its checker and run the random test at several sizes."""

from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

import sim_build

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "unit" / "mshr"


@pytest.mark.parametrize("entries", [16, 24, 48, 64])
def test_mshr(entries):
    rtl = ROOT / "rtl"
    sources = [rtl / "pkg" / "bw_pkg.sv", rtl / "slice" / "bw_tag_pipe_pkg.sv", rtl / "slice" / "bw_mshr.sv",
               ROOT / "dv" / "checkers" / "bw_mshr_chk.sv"]
    print(f"building the MSHR file with {entries} entries", flush=True)
    build_dir = sim_build.build(sources, "bw_mshr", BUILD / f"entries{entries}", parameters={"NUM_MSHRS": entries},
                                args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"], label=f"mshr {entries}")
    get_runner("verilator").test(hdl_toplevel="bw_mshr", hdl_toplevel_lang="verilog", test_module="mshr_tests", build_dir=build_dir,
                                 test_dir=build_dir, test_args=[],
                                 plusargs=sim_build.coverage_plusargs(f"mshr-entries{entries}"))
