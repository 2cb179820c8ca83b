"""Simulation builds of the top level and the runner around them."""

import json
import os
import re
import shlex
import sys
from pathlib import Path

import sim_build
from llc_defs import REPO, Build

DECISION_BUILDS = {
    "default": Build("default", 8, 16, 2048, 48, 16, 16384),
    "min": Build("min", 1, 8, 16, 16, 1, 4096),
    "odd": Build("odd", 3, 12, 64, 32, 4, 8192),
    "max": Build("max", 8, 16, 128, 64, 16, 65536),
    "mid": Build("mid", 5, 10, 32, 24, 7, 4096),
}

PARAM_KEYS = {
    "NUM_SLICES": "slices",
    "NUM_WAYS": "ways",
    "NUM_SETS": "sets",
    "NUM_MSHRS": "mshrs",
    "NUM_PARTS": "parts",
    "HIST_ENTRIES": "hist_entries",
}

TB_DIR = REPO / "dv" / "tb"
TESTS_DIR = REPO / "dv" / "tests"
MODEL_DIR = REPO / "dv" / "model"
TOPLEVEL = "bw_llc_tb"
SIM_SEED = 1


def _builds_from_text(text):
    """Read NAME ... -GPARAM=VALUE lines of a make include into builds."""
    found = {}
    for line in text.splitlines():
        params = dict(re.findall(r"-G(\w+)=(\d+)", line))
        if not params:
            continue
        name_match = re.match(r"\s*(?:BUILD_)?(\w+?)(?:_PARAMS|_GENERICS|_ARGS)?\s*[:?+]?=", line)
        if not name_match:
            continue
        name = name_match.group(1).lower()
        try:
            values = {PARAM_KEYS[key]: int(value) for key, value in params.items()}
            found[name] = Build(name, **values)
        except (KeyError, TypeError):
            continue
    return found


def load_builds():
    """Builds from the shared build list when it exists, otherwise the design decisions table."""
    json_file = REPO / "rtl" / "builds.json"
    if json_file.exists():
        data = json.loads(json_file.read_text())
        builds = {}
        for name, params in data.items():
            values = {PARAM_KEYS.get(key, key): int(value) for key, value in params.items()}
            builds[name] = Build(name, **values)
        return builds, str(json_file.relative_to(REPO))
    mk_file = REPO / "rtl" / "builds.mk"
    if mk_file.exists():
        builds = _builds_from_text(mk_file.read_text())
        if set(builds) >= set(DECISION_BUILDS):
            return builds, str(mk_file.relative_to(REPO))
        raise RuntimeError(f"{mk_file} does not list every build: found {sorted(builds)}")
    return dict(DECISION_BUILDS), "testbench table"


def build_root():
    return Path(os.environ.get("BW_TB_BUILD_ROOT", REPO / "build" / "tb"))


def file_lists():
    """RTL list, testbench checker list; the stand-in replaces the first and may drop the second."""
    rtl = Path(os.environ.get("BW_TB_RTL_FILELIST", REPO / "rtl" / "bw_llc.f"))
    dv = os.environ.get("BW_TB_DV_FILELIST", str(REPO / "dv" / "dv.f"))
    lists = [rtl]
    if dv != "none":
        lists.append(Path(dv))
    for path in lists:
        if not path.exists():
            raise FileNotFoundError(f"file list {path} is missing, the top level cannot be built")
    return lists


def _list_sources(filelist, seen=None):
    seen = seen if seen is not None else []
    base = filelist.parent
    for raw in filelist.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        for token in shlex.split(line):
            if token.startswith(("-F", "-f")):
                continue
            if token.startswith(("+", "-")):
                continue
            path = (base / token).resolve()
            if path.exists():
                seen.append(path)
    return seen


def verilator_args(build):
    args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-CFLAGS", "-Wno-unused",
    ]
    for filelist in file_lists():
        args += ["-F", str(filelist)]
    args.append(str(TB_DIR / "bw_llc_tb.vlt"))
    return args


def _depends():
    sources = [TB_DIR / "bw_llc_tb.sv", TB_DIR / "bw_llc_tb.vlt"]
    for filelist in file_lists():
        sources.append(filelist)
        sources += _list_sources(filelist)
    return sources


def ensure_built(build):
    """Build the top level once per build; later calls reuse it while the sources are unchanged."""
    directory = build_root() / build.name
    binary = directory / TOPLEVEL
    if os.environ.get("BW_TB_REUSE_BUILD") == "1" and binary.exists():
        print(f"build {build.name}: reusing the old build as BW_TB_REUSE_BUILD asks", flush=True)
        return directory
    return sim_build.build([TB_DIR / "bw_llc_tb.sv"], TOPLEVEL, directory, args=verilator_args(build),
                           parameters=build.parameters, depends=_depends(), label=build.name)


def list_tests(module):
    """Names of the cocotb tests in a test module, read from its source."""
    text = (TESTS_DIR / f"{module}.py").read_text()
    return re.findall(r"@cocotb\.test\([^)]*\)\s*\nasync def (\w+)", text)


def run(build, module, test=None, seed=SIM_SEED, extra_env=None):
    """Run one cocotb test (or a whole module) on a build and return (tests, failures)."""
    from cocotb_tools.runner import get_results, get_runner

    directory = ensure_built(build)
    name = module if test is None else f"{module}.{test}"
    run_dir = directory / "run" / (name + os.environ.get("BW_TB_RUN_SUFFIX", ""))
    run_dir.mkdir(parents=True, exist_ok=True)
    env = {
        "BW_TB_BUILD": build.name,
        "BW_TB_SEED": str(seed),
    }
    for key, value in build.parameters.items():
        env[f"BW_TB_{key}"] = str(value)
    for key in ("BW_TB_SCOREBOARD", "BW_TB_SCOREBOARD_CONTINUE", "BW_TB_SCALE", "BW_TB_TRACE_LINES",
                "BW_TB_LOG_COMMITS"):
        if key in os.environ:
            env[key] = os.environ[key]
    env.update(extra_env or {})
    # The runner passes sys.path on as PYTHONPATH
    for path in (str(MODEL_DIR), str(TESTS_DIR)):
        if path not in sys.path:
            sys.path.insert(0, path)
    runner = get_runner("verilator")
    results = runner.test(
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module=module,
        test_filter=None if test is None else f"^{module}\\.{test}$",
        build_dir=directory,
        test_dir=run_dir,
        extra_env=env,
        plusargs=[f"+verilator+seed+{seed}", f"+verilator+rand+reset+{os.environ.get('BW_TB_RAND_RESET', '2')}"]
        + sim_build.coverage_plusargs(f"top-{build.name}-{name}-seed{seed}"),
        results_xml=str(run_dir / "results.xml"),
        log_file=run_dir / "sim.log",
    )
    return get_results(results)
