"""Build the MSHR file with its checker and run the random test at several sizes."""

import fcntl
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "unit" / "mshr"


@pytest.mark.parametrize("entries", [16, 24, 48, 64])
def test_mshr(entries):
    rtl = ROOT / "rtl"
    sources = [rtl / "pkg" / "bw_pkg.sv", rtl / "slice" / "bw_tag_pipe_pkg.sv", rtl / "slice" / "bw_mshr.sv",
               ROOT / "dv" / "checkers" / "bw_mshr_chk.sv"]
    build_dir = BUILD / f"entries{entries}"
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    print(f"building the MSHR file with {entries} entries", flush=True)
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(sources=sources, hdl_toplevel="bw_mshr", parameters={"NUM_MSHRS": entries},
                     build_dir=build_dir, build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"],
                     always=False)
    runner.test(hdl_toplevel="bw_mshr", test_module="mshr_tests", build_dir=build_dir,
                test_dir=build_dir, test_args=[])
