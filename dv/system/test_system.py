# ============================================================================
# test_system.py : pytest runner for the IOMMU and bridge system tests
# ============================================================================

import functools
import json
import os
import sys
from contextlib import contextmanager
from pathlib import Path

import pytest

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
SYSTEM_DIR = ROOT / "dv" / "system"
BUILD_DIR = ROOT / "build" / "system"

# The result parser and build lock are shared with the top-level runner
sys.path.insert(0, str(ROOT / "dv" / "tests"))
from test_top import BuildLock, failure  # noqa: E402

# Perf figures go beside the bridge's, where make test prints them
RESULTS_DIR = ROOT / "build" / "dv"

# The system tests import the bridge's home and ordering models and the IOMMU's
# table memory and reference model. Both folders hold a module named env, so
# neither env is imported here and the folder order is fixed for each run.
PYTHON_DIRS = (SYSTEM_DIR, ROOT / "dv" / "iommu", ROOT / "dv" / "tb")

# RTL may be taken from another tree (a snapshot of a commit, for example)
RTL_ROOT = Path(os.environ.get("AGL_RTL_ROOT", ROOT))
FILE_LISTS = ("rtl/agl_iommu.f", "rtl/agl_iocb.f")

# Compile jobs per build, two unless the caller has room for more
BUILD_JOBS = int(os.environ.get("AGL_BUILD_JOBS", "2"))
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# Line and cover-point coverage, written per run beside its log
COVERAGE = os.environ.get("AGL_COVERAGE", "0") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

CXX_OPT = os.environ.get("AGL_CXX_OPT", "")

TOPLEVEL = "agl_system_tb"

# ============================================================================
# Builds
# ============================================================================

# The containment table keeps its full size. Four devices fault in the random
# mix, and the IOMMU model places a termination that no port shows at its
# latest edge, so with a full table it can reject a legal all-devices fallback.
IOMMU_SMALL = {"TXQ_DEPTH": 4, "TLB_ENTRIES": 8, "WALKS": 2, "CTX_ENTRIES": 2, "S1W_ENTRIES": 2,
               "S2_ENTRIES": 4, "LOCAL_RSP": 2, "OUTSTANDING": 8, "FAULT_DEPTH": 4, "CONTAIN_ENTRIES": 8}
BRIDGE_SMALL = {"WR_TRACKERS": 32, "RD_TRACKERS": 32, "LINE_RECORDS": 64, "B_SLOTS": 64, "AR_QUEUE": 32}
BRIDGE_OPTIONS = {"MERGE_EN": 1, "RELAXED_EN": 1}

# The functional tests run on reduced sizes of both blocks, the targets at full size
BUILDS = {
    "small":   {**IOMMU_SMALL, **BRIDGE_SMALL, **BRIDGE_OPTIONS},
    "default": {**BRIDGE_OPTIONS},
}

# ============================================================================
# Tests
# ============================================================================
# Each entry is (cocotb module, test name, build, seed).

DIRECTED = [
    "test_flag_after_data",
    "test_flag_contained_after_stage2_fault",
    "test_read_behind_strict_write_same_iova",
    "test_read_behind_strict_write_alias",
]

CASES = (
    [("tb_system", name, "small", 101) for name in DIRECTED]
    + [("tb_system", "test_random_mix", "small", seed) for seed in (111, 112)]
    + [("tb_system", "test_random_mix", "default", 114)]
    + [("tb_system", name, "default", 121) for name in
       ("test_write_throughput_through_iommu", "test_read_throughput_through_iommu")]
)

# A seed found outside CI: a fault record read while an older write of its
# channel, contained and so terminated without a record, still waits for its B
CASES += [("tb_system", "test_random_mix", "default", 212)]

# Failing cases that the project has accepted for now, each with its reason
KNOWN_ISSUES = {}


def sources_of(path, sources=None, includes=None):
    """Sources and include folders of a Verilator file list, nested lists
    included, each once and in first-seen order."""
    sources = [] if sources is None else sources
    includes = [] if includes is None else includes
    for word in path.read_text().split():
        word = word.replace("${AGL_ROOT}", str(RTL_ROOT))
        if word.startswith("+incdir+"):
            folder = Path(word[len("+incdir+"):])
            if folder not in includes:
                includes.append(folder)
        elif word.endswith(".f"):
            sources_of(Path(word), sources, includes)
        elif word.endswith((".sv", ".v")) and Path(word) not in sources:
            sources.append(Path(word))
    return sources, includes


def rtl_sources():
    """Both blocks' sources, the common library that both lists name taken once."""
    sources, includes = [], []
    for name in FILE_LISTS:
        sources_of(RTL_ROOT / name, sources, includes)
    return sources, includes


def build_dir(name):
    return BUILD_DIR / (f"{name}-cov" if COVERAGE else name)


@functools.lru_cache(maxsize=None)
def build(name):
    os.environ["AGL_ROOT"] = str(RTL_ROOT)
    runner = get_runner("verilator")
    rtl, includes = rtl_sources()
    sources = rtl + [SYSTEM_DIR / "agl_system_tb.sv"]
    headers = [header for folder in includes for header in sorted(folder.glob("*.svh"))]
    folder = build_dir(name)
    binary = folder / TOPLEVEL
    stamp = folder / "sources.txt"
    listing = "\n".join(f"{path} {path.stat().st_mtime_ns}" for path in sources + headers)
    listing += f"\nwaves {os.environ.get('WAVES', '0')}\ncoverage {int(COVERAGE)}\ncxx {CXX_OPT}\n"
    listing += f"parameters {json.dumps(BUILDS[name], sort_keys=True)}\n"
    build_args = [
        "--assert",
        "--x-initial", "unique",
        "--x-assign", "unique",
        "-Wno-fatal",
    ]
    if COVERAGE:
        build_args += COVERAGE_ARGS
    if CXX_OPT:
        build_args += ["-CFLAGS", CXX_OPT]
    if os.environ.get("WAVES") == "1":
        build_args += ["--trace-depth", "1"]
    with BuildLock(folder):
        if binary.exists() and stamp.exists() and stamp.read_text() == listing:
            # runner.test() needs the source lists that runner.build() would have set
            runner._set_verilog_sources(sources)
            runner._set_vhdl_sources([])
            runner._set_sources([])
            return runner
        if stamp.exists():
            stamp.unlink()
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel=TOPLEVEL,
            build_args=build_args,
            parameters=BUILDS[name],
            build_dir=folder,
            timescale=("1ns", "1ps"),
            log_file=folder.parent / f"{folder.name}.build.log",
        )
        stamp.write_text(listing)
    return runner


@contextmanager
def python_path():
    """This runner's folders first for one simulation, the caller's path after it.

    The simulator takes its PYTHONPATH from sys.path, which other runners in
    the same pytest worker also change.
    """
    saved = list(sys.path)
    sys.path[:] = [str(folder) for folder in PYTHON_DIRS] + [
        entry for entry in saved if entry not in {str(folder) for folder in PYTHON_DIRS}]
    try:
        yield
    finally:
        sys.path[:] = saved


def run(module, testcase, build_name, seed):
    runner = build(build_name)
    params = BUILDS[build_name]
    folder = build_dir(build_name)
    test_dir = folder / "runs" / f"{testcase}_{seed}"
    results = test_dir / "results.xml"
    coverage = test_dir / "coverage.dat"
    for stale in (results, coverage):
        if stale.exists():
            stale.unlink()
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        plusargs.append(f"+verilator+coverage+file+{coverage}")

    # The simulator inherits this process's copy, which another runner may have set
    saved_params = os.environ.get("AGL_BUILD_PARAMS")
    os.environ["AGL_BUILD_PARAMS"] = json.dumps(params)
    try:
        with python_path():
            runner.test(
                test_module=module,
                hdl_toplevel=TOPLEVEL,
                hdl_toplevel_lang="verilog",
                testcase=testcase,
                seed=seed,
                plusargs=plusargs,
                extra_env={
                    # The IOMMU checker iterates over sets, so a fixed hash seed keeps a run repeatable
                    "PYTHONHASHSEED": "0",
                    "AGL_RESULTS_DIR": str(RESULTS_DIR),
                    "AGL_TRACE": os.environ.get("AGL_TRACE", "0"),
                    "AGL_BUILD_PARAMS": json.dumps(params),
                },
                build_dir=folder,
                test_dir=test_dir,
                results_xml=str(results),
                log_file=test_dir / "sim.log",
            )
    except (SystemExit, RuntimeError):
        # A failed test or simulator stop; the results file decides below
        pass
    finally:
        if saved_params is None:
            os.environ.pop("AGL_BUILD_PARAMS", None)
        else:
            os.environ["AGL_BUILD_PARAMS"] = saved_params
    return results


def case_id(case):
    module, name, build_name, seed = case
    return f"{name}-{build_name}-{seed}"


@pytest.mark.parametrize("case", CASES, ids=[case_id(case) for case in CASES])
def test_system(case):
    module, name, build_name, seed = case
    figure = RESULTS_DIR / "perf" / f"{name}.txt"
    if figure.exists():
        figure.unlink()
    results = run(module, name, build_name, seed)
    if figure.exists():
        sys.__stdout__.write("\n" + figure.read_text())
        sys.__stdout__.flush()
    problem = failure(results, name)
    if problem is None:
        return
    reason = KNOWN_ISSUES.get(case_id(case))
    if reason:
        pytest.xfail(f"known issue: {reason}")
    pytest.fail(problem)
