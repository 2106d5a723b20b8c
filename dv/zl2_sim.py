"""Build and run a cocotb bench on Verilator."""

import fcntl
import hashlib
import json
import os
import shutil
import subprocess
import time
from pathlib import Path

import cocotb_tools.runner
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

# Compile jobs of one Verilator build (make -j)
BUILD_JOBS = int(os.environ.get("ZL2_BUILD_JOBS", "2"))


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


def tool_version():
    return subprocess.run(["verilator", "--version"], capture_output=True, text=True,
                          check=True).stdout.strip()


def build_key(toplevel, sources, parameters, build_args):
    """Digest of everything a compiled model depends on."""
    digest = hashlib.sha256()
    digest.update(json.dumps([toplevel, sorted((k, str(v)) for k, v in parameters.items()),
                              list(build_args), tool_version(),
                              cocotb_tools.runner.__file__]).encode())
    for path in [Path(s) for s in sources] + sorted(INCLUDE.iterdir()):
        digest.update(str(path.name).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def build(name, toplevel, sources, parameters=None, build_args=()):
    """Compile a model into build_root()/name unless the same sources and parameters are built there."""
    parameters = parameters or {}
    build_args = SIM_ARGS + list(build_args)
    build_dir = build_root() / name
    build_dir.mkdir(parents=True, exist_ok=True)
    key = build_key(toplevel, sources, parameters, build_args)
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

        # Verilator rewrites every generated file, so a rebuild after a small
        # change (a mutant, an edit) finds its unchanged objects through ccache
        if shutil.which("ccache"):
            os.environ.setdefault("OBJCACHE", "ccache")
            os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
            os.environ.setdefault("CCACHE_NOHASHDIR", "1")
        start = time.monotonic()
        get_runner("verilator").build(
            sources=[str(s) for s in sources],
            includes=[str(INCLUDE)],
            hdl_toplevel=toplevel,
            parameters=parameters,
            build_args=build_args,
            build_dir=build_dir,
            always=True,
        )
        stamp.write_text(key)
        print(f"{name}: built in {time.monotonic() - start:.0f} s")
    return build_dir


def run(name, toplevel, sources, test_module, test_dir, parameters=None,
        build_args=(), testcase=None, seed=1, extra_env=None):
    """Build toplevel from sources (or reuse the model) and run test_module; fail unless every test passed."""
    build_dir = build(name, toplevel, sources, parameters, build_args)

    # A mutant run may narrow the bench to the test cases that kill it
    only = os.environ.get("ZL2_TESTCASES")
    if only:
        testcase = only.split(",")

    start = time.monotonic()
    results = get_runner("verilator").test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=test_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=extra_env or {},
        results_xml=str(build_dir / f"{name}_{os.getpid()}_results.xml"),
    )
    print(f"{name}: ran in {time.monotonic() - start:.0f} s")
    total, failed = get_results(results)
    assert total > 0, f"{name}: no test ran"
    assert failed == 0, f"{name}: {failed} of {total} tests failed"
