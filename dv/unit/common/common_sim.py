"""Build and run one cocotb test bench on Verilator."""

import json
import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

import sim_build

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"
BUILD = ROOT / "build" / "unit" / "common"


def read_file_list(path):
    """Expand a -F style file list into source paths."""
    sources = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-F "):
            sources += read_file_list(Path(path).parent / line[3:].strip())
        else:
            sources.append(Path(path).parent / line)
    return sources


def primitive_sources(macros=False):
    sources = [RTL / "lint" / "verilator.vlt", RTL / "pkg" / "bw_pkg.sv"]
    sources += read_file_list(RTL / "common.f")
    if macros:
        sources += read_file_list(RTL / "asap7_macros.f")
        sources += read_file_list(RTL / "asap7_models.f")
    return sources


def run(name, toplevel, test_module, sources, parameters=None, defines=None, seed=1,
        testcase=None):
    """Build into build/unit/common/<name>, run the test module and fail on any failed test."""
    print(f"[{name}] building {toplevel}", flush=True)
    build_dir = sim_build.build(sources, toplevel, BUILD / name, parameters=parameters, defines=defines,
                                args=["--assert", "-O2", "--x-assign", "unique", "--x-initial", "unique"],
                                label=name)
    print(f"[{name}] running {test_module}", flush=True)
    runner = get_runner("verilator")
    results = runner.test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=test_module,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        + sim_build.coverage_plusargs(f"unit-{name}-{testcase or test_module}-seed{seed}"),
        extra_env={
            "COCOTB_LOG_LEVEL": os.environ.get("COCOTB_LOG_LEVEL", "INFO"),
            "BW_PARAMS": json.dumps(parameters or {}),
            "BW_BUILD_DIR": str(build_dir),
        },
        log_file=build_dir / "test.log",
    )
    tests, failed = get_results(results)
    print(f"[{name}] {tests} cocotb tests, {failed} failed", flush=True)
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {tests} cocotb tests failed, see {build_dir}/test.log"
    return build_dir


def params():
    """Parameters of the running build, read inside a cocotb test."""
    return json.loads(os.environ.get("BW_PARAMS", "{}"))
