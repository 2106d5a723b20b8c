"""Build and run a cocotb bench on Verilator."""

import fcntl
import hashlib
import json
import os
import resource
import shutil
import subprocess
import time
from pathlib import Path

import cocotb_tools.runner
import pytest
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[1]
INCLUDE = ROOT / "rtl" / "include"

SIM_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]

# Entries that run only in make test-long (ZL2_SLOW=1)
SLOW = os.environ.get("ZL2_SLOW") == "1"
long_run = pytest.mark.skipif(not SLOW, reason="long run, make test-long")

# Generated code that runs every cycle is compiled at -O1, which builds
# faster than Verilator's -Os. The code that runs once (construction,
# initial values, the VPI tables) keeps Verilator's -O0.
OPT_FAST = "-O1"

# Compile jobs of one Verilator build (make -j)
BUILD_JOBS = int(os.environ.get("ZL2_BUILD_JOBS", "2"))

# Line and branch coverage of every model (ZL2_COVERAGE=1, as make test sets
# it). Each run writes its own .dat file under build_root()/coverage and names
# it in the manifest there first, so make coverage notices a run that wrote
# nothing.
COVERAGE = os.environ.get("ZL2_COVERAGE") == "1"
COVERAGE_ARGS = ["--coverage-line"]

# Every build of this process compiles through ccache, also the ones that
# call the cocotb runner directly. Verilator rewrites every generated file, so
# a rebuild after a small change (a mutant, an edit) and a second folder of
# the same configuration find their unchanged objects there.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")


def file_list(name):
    """Source paths of rtl/<name>, one per line, relative to the repository root."""
    paths = []
    for line in (ROOT / "rtl" / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            paths.append(ROOT / line)
    return paths


def build_root():
    return Path(os.environ.get("ZL2_BUILD", ROOT / "build" / "sim"))


def coverage_root():
    return build_root() / "coverage"


def coverage_file(name):
    """A fresh .dat path for one run of name, listed in the manifest before the run starts."""
    folder = coverage_root()
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"{name}_{os.getpid()}_{time.monotonic_ns()}.dat"
    with open(folder / "manifest.txt", "a") as manifest:
        manifest.write(f"{path.name}\n")
    return path


def tool_version():
    return subprocess.run(["verilator", "--version"], capture_output=True, text=True,
                          check=True).stdout.strip()


class Verilator(cocotb_tools.runner.Verilator):
    """The cocotb runner, with make variables for the compile of the generated code."""

    def __init__(self, make_variables=(), public_flat_rw=True):
        super().__init__()
        self.make_variables = list(make_variables)
        self.public_flat_rw = public_flat_rw

    def _build_command(self):
        commands = super()._build_command()
        if not self.public_flat_rw:
            commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        commands[-1] = commands[-1] + self.make_variables
        return commands


def child_cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def log_time(name, step, wall, cpu):
    """Print a build or run time and add it to timing.tsv under the build root."""
    print(f"{name}: {step} {wall:.0f} s, {cpu:.0f} s of CPU")
    build_root().mkdir(parents=True, exist_ok=True)
    with open(build_root() / "timing.tsv", "a") as out:
        out.write(f"{name}\t{step}\t{wall:.1f}\t{cpu:.1f}\t{os.getpid()}\t{time.time():.0f}\n")


def build_key(toplevel, sources, parameters, build_args, make_variables=(), public_flat_rw=True):
    """Digest of everything a compiled model depends on."""
    digest = hashlib.sha256()
    fields = [toplevel, sorted((k, str(v)) for k, v in parameters.items()), list(build_args),
              list(make_variables), tool_version(), cocotb_tools.runner.__file__]
    if not public_flat_rw:
        fields.append("public_flat_rw=0")
    digest.update(json.dumps(fields).encode())
    # Control files among the build arguments count by their contents too
    files = [Path(arg) for arg in build_args if Path(arg).is_file()]
    for path in [Path(s) for s in sources] + sorted(INCLUDE.iterdir()) + files:
        digest.update(str(path.name).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def build(name, toplevel, sources, parameters=None, build_args=(), opt_fast=OPT_FAST,
          public_flat_rw=True, coverage=None):
    """Compile a model into build_root()/name unless the same sources and parameters are built there.

    opt_fast sets the optimization of the code that runs every cycle. Arguments with -CFLAGS
    keep their own, so that the build matches one of the same model made with the cocotb
    runner alone. With public_flat_rw false the runner's --public-flat-rw is left out, and
    a control file among the sources names the signals that the bench reads. coverage false
    builds without coverage even under ZL2_COVERAGE=1.
    """
    parameters = parameters or {}
    coverage = COVERAGE if coverage is None else coverage and COVERAGE
    make_variables = [f"OPT_FAST={opt_fast}"] if opt_fast and "-CFLAGS" not in build_args else []
    build_args = SIM_ARGS + (COVERAGE_ARGS if coverage else []) + list(build_args)
    build_dir = build_root() / name
    build_dir.mkdir(parents=True, exist_ok=True)
    key = build_key(toplevel, sources, parameters, build_args, make_variables, public_flat_rw)
    stamp = build_dir / "zl2_build.key"

    # Parallel pytest workers may ask for one model at the same time
    with open(build_dir / "zl2_build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if stamp.exists() and stamp.read_text() == key and (build_dir / toplevel).exists():
            return build_dir
        stamp.unlink(missing_ok=True)

        # A mutant starts from a copy of the unmutated model, so that only the
        # generated files that differ are compiled again
        prebuilt = os.environ.get("ZL2_PREBUILT")
        if prebuilt and (Path(prebuilt) / name / toplevel).exists() and not (build_dir / toplevel).exists():
            shutil.copytree(Path(prebuilt) / name, build_dir, dirs_exist_ok=True,
                            ignore=shutil.ignore_patterns("zl2_build.*", "*_results.xml"))
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

        start = time.monotonic()
        cpu = child_cpu_seconds()
        Verilator(make_variables, public_flat_rw).build(
            sources=[str(s) for s in sources],
            includes=[str(INCLUDE)],
            hdl_toplevel=toplevel,
            parameters=parameters,
            build_args=build_args,
            build_dir=build_dir,
            always=True,
        )
        stamp.write_text(key)
        log_time(name, "build", time.monotonic() - start, child_cpu_seconds() - cpu)
    return build_dir


def run(name, toplevel, sources, test_module, test_dir, parameters=None,
        build_args=(), testcase=None, seed=1, extra_env=None, model=None, opt_fast=OPT_FAST,
        coverage=None):
    """Build toplevel from sources (or reuse the model) and run test_module; fail unless every test passed.

    model names the build folder when several entries share one model (default: name).
    coverage false runs a model built without coverage, which writes no coverage file.
    """
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    extra_env = dict(extra_env or {})
    if COVERAGE and coverage is not False:
        path = coverage_file(name)
        plusargs.append(f"+verilator+coverage+file+{path}")
        extra_env["ZL2_COVER_POINTS"] = str(path.with_suffix(".yml"))
    build_dir = build(model or name, toplevel, sources, parameters, build_args, opt_fast,
                      coverage=coverage)

    # A mutant run may narrow the bench to the test cases that kill it
    only = os.environ.get("ZL2_TESTCASES")
    if only:
        testcase = only.split(",")

    # The runner raises when a test fails, and that run's time is kept too
    start = time.monotonic()
    cpu = child_cpu_seconds()
    try:
        results = get_runner("verilator").test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=test_dir,
            testcase=testcase,
            seed=seed,
            plusargs=plusargs,
            extra_env=extra_env,
            results_xml=str(build_dir / f"{name}_{os.getpid()}_results.xml"),
        )
    finally:
        log_time(name, "run", time.monotonic() - start, child_cpu_seconds() - cpu)
    total, failed = get_results(results)
    assert total > 0, f"{name}: no test ran"
    if testcase:
        assert total == len(testcase), f"{name}: {total} of {len(testcase)} tests ran"
    assert failed == 0, f"{name}: {failed} of {total} tests failed"
