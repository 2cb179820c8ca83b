"""Verilator builds for the cocotb testbenches."""

import fcntl
import hashlib
import os
import shutil
import subprocess
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]

# The generated model runs as fast at -O1 as at -O2 because the Python side of cocotb dominates,
# and it compiles in about two thirds of the time. Initial code runs once, so it is not optimized.
OPT_FLAGS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O2"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


class SimBuildError(RuntimeError):
    """The simulation did not build; mutant runs tell this apart from a failed test."""


def coverage_dir():
    """Folder that collects coverage data, or None when coverage is off."""
    folder = os.environ.get("BW_COVERAGE_DIR")
    return Path(folder).resolve() if folder else None


def coverage_plusargs(name):
    """Plusargs that write this run's coverage data, named after the build and test."""
    folder = coverage_dir()
    if folder is None:
        return []
    folder.mkdir(parents=True, exist_ok=True)
    safe = "".join(char if char.isalnum() or char in "-_." else "_" for char in name)
    return [f"+verilator+coverage+file+{folder / safe}.dat"]


def _relative(path):
    """Path below the tree as a relative one, so that copies of the tree generate the same code."""
    text = str(path)
    try:
        return str(Path(text).resolve().relative_to(REPO))
    except ValueError:
        return text


def _relative_args(args):
    return [_relative(arg) if Path(arg).is_absolute() and Path(arg).exists() else arg for arg in args]


def _compile_cache():
    """Make variables and environment that route compiles through ccache, when it is installed."""
    if shutil.which("ccache") is None:
        return [], dict(os.environ)
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    environment["CCACHE_BASEDIR"] = str(REPO)
    return ["OBJCACHE=ccache"], environment


def _jobs():
    """Make's job option: none under a parallel make, whose job server then limits the compile."""
    if "BW_BUILD_JOBS" in os.environ:
        return ["-j", os.environ["BW_BUILD_JOBS"]]
    if "--jobserver-auth=" in os.environ.get("MAKEFLAGS", ""):
        return []
    return ["-j", str(os.cpu_count() or 2)]


def _stamp(command, depends):
    digest = hashlib.sha256()
    digest.update(repr(command).encode())
    for path in sorted({Path(path).resolve() for path in depends}):
        digest.update(str(path).encode())
        digest.update(path.read_bytes() if path.is_file() else b"missing")
    return digest.hexdigest()


def build(sources, toplevel, build_dir, args=(), parameters=None, defines=None, depends=(),
          label=None):
    """Compile a cocotb model into build_dir once; later calls reuse it while nothing changed.

    Workers that ask for the same build wait for the first one. When BW_COVERAGE_DIR is set,
    the model gets coverage counters and is kept apart in build_dir with "-cov" appended, which
    is the folder returned.
    """
    import cocotb_tools.config

    build_dir = Path(build_dir)
    label = label or build_dir.name
    if coverage_dir() is not None:
        build_dir = build_dir.with_name(build_dir.name + "-cov")
    build_dir.mkdir(parents=True, exist_ok=True)
    libs = cocotb_tools.config.libs_dir
    command = [
        "verilator", "-cc", "--exe", "--vpi", "--public-flat-rw",
        "-Mdir", str(build_dir), "--top-module", toplevel, "--prefix", "Vtop", "-o", toplevel,
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
    ]
    if coverage_dir() is not None:
        command += COVERAGE_ARGS
    command += _relative_args(args)

    # Testbenches pass -Wno-fatal, which would let an elaboration-time $error through as a warning
    command.append("-Werror-USERERROR")
    command += [f"-D{key}={value}" for key, value in (defines or {}).items()]
    command += [f"-G{key}={value}" for key, value in (parameters or {}).items()]
    command.append(str(cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"))
    command += [_relative(source) for source in sources]
    cache_flags, environment = _compile_cache()
    make = ["make", "-C", str(build_dir), "-f", "Vtop.mk", "VM_TRACE=0"] + OPT_FLAGS

    with open(build_dir / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = _stamp(command + make, [REPO / _relative(source) for source in sources] + list(depends))
        stamp_file = build_dir / "build.stamp"
        binary = build_dir / toplevel
        if binary.exists() and stamp_file.exists() and stamp_file.read_text() == stamp:
            print(f"build {label}: up to date in {build_dir}", flush=True)
            return build_dir

        # Verilate from the top of the tree, so that copies of it generate the same code for ccache
        stamp_file.unlink(missing_ok=True)
        print(f"build {label}: compiling {toplevel} {parameters or {}} into {build_dir}", flush=True)
        start = time.monotonic()
        log_file = build_dir / "build.log"
        with open(log_file, "w") as log:
            # The job count stays out of the stamp, so that a build made under a parallel make is reused
            for step in (command, make[:1] + _jobs() + make[1:] + cache_flags):
                log.write(" ".join(step) + "\n")
                log.flush()
                result = subprocess.run(step, cwd=REPO, env=environment, stdout=log, stderr=subprocess.STDOUT)
                if result.returncode != 0:
                    tail = log_file.read_text().splitlines()[-30:]
                    raise SimBuildError(f"build {label} failed, see {log_file}:\n" + "\n".join(tail))
        stamp_file.write_text(stamp)
        print(f"build {label}: done in {time.monotonic() - start:.0f} s", flush=True)
        return build_dir
