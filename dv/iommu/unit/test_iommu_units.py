# ============================================================================
# test_iommu_units.py : pytest runner for the IOMMU unit testbenches
# ============================================================================

import functools
import os
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_runner

UNIT_DIR = Path(__file__).resolve().parent
ROOT = Path(os.environ.get("AGL_ROOT") or UNIT_DIR.parents[2]).resolve()
BUILD_DIR = ROOT / "build" / "iommu-unit"

# The build lock is shared with the top-level runner
sys.path.insert(0, str(UNIT_DIR.parents[1] / "tests"))
from test_top import BuildLock  # noqa: E402

# Compile jobs per build, two unless the caller has room for more
BUILD_JOBS = int(os.environ.get("AGL_BUILD_JOBS", "2"))
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# Line and cover-point coverage, written per run beside its log
COVERAGE = os.environ.get("AGL_COVERAGE", "0") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# ============================================================================
# Builds
# ============================================================================
# Each build is one unit alone. The file list gives the unit's packages and
# modules, and the RTL folders are libraries for any helper they use.

WALKER = {
    "top":      "agl_mmu_walker_unit",
    "filelist": "rtl/iommu/walk.f",
    "prefixes": ("agl_mmu_walk", "agl_mmu_wcache"),
    "wrapper":  "agl_mmu_walker_unit.sv",
}

RESP = {
    "top":      "agl_mmu_resp_unit",
    "filelist": "rtl/iommu/control.f",
    "prefixes": ("agl_mmu_resp",),
    "wrapper":  "agl_mmu_resp_unit.sv",
}

BUILDS = {
    "walker":      {**WALKER, "parameters": {"WALKS": 4, "CTX_ENTRIES": 4, "S1W_ENTRIES": 4, "S2_ENTRIES": 4}},
    "walker_tiny": {**WALKER, "parameters": {"WALKS": 2, "CTX_ENTRIES": 2, "S1W_ENTRIES": 2, "S2_ENTRIES": 2}},
    "walker_full": {**WALKER, "parameters": {"WALKS": 8, "CTX_ENTRIES": 16, "S1W_ENTRIES": 16, "S2_ENTRIES": 32}},
    "resp":        {**RESP, "parameters": {"LOCAL_RSP": 2, "OUTSTANDING": 8}},
    "resp_full":   {**RESP, "parameters": {"LOCAL_RSP": 8, "OUTSTANDING": 256}},
}

# ============================================================================
# Tests
# ============================================================================
# Each entry is (cocotb module, test name, build, seed). Test names must not
# end with another name of the same module, because results are matched by
# suffix.

WALKER_TESTS = [
    "device_range",
    "context_faults",
    "walk_error_context",
    "walk_error_stage1",
    "walk_error_stage2_table",
    "walk_error_stage2_final",
    "translation_cases",
    "permission_cases",
    "access_cases",
    "address_size_cases",
    "nested_page_sizes",
    "cold_nested_reads",
    "joins_current_epoch",
    "no_join_requests",
    "old_epoch_walk",
    "broadcast_cycle_request",
    "follower_kinds",
    "grant_order",
    "walk_cache_reuse",
    "invalidate_all",
    "invalidate_vmid",
    "invalidate_device",
    "invalidate_device_iova",
    "invalidate_vmid_ipa",
    "invalidate_sync",
    "command_cycle_walk_end",
    "fill_backpressure",
    "random_walks",
    "random_table_changes",
    "reset_under_traffic",
]

# Tests that also run on the full-size build
WALKER_FULL = [
    "cold_nested_reads",
    "grant_order",
    "walk_cache_reuse",
    "invalidate_all",
    "invalidate_vmid",
    "invalidate_device",
    "invalidate_device_iova",
    "invalidate_vmid_ipa",
    "invalidate_sync",
    "random_walks",
    "random_table_changes",
]

RESP_TESTS = [
    "hit_latency",
    "errors_pass_through",
    "review_i4_b",
    "review_i4_r",
    "review_i1_interleave",
    "local_b_waits_drain",
    "local_room",
    "outstanding_room",
    "counted_until_upstream",
    "drain_directed",
    "drain_random",
    "random_mix",
    "reset_under_traffic",
    "meetings_after_resets",
]

RESP_FULL = [
    "review_i1_interleave",
    "outstanding_room",
    "random_mix",
    "meetings_after_resets",
]

CASES = (
    [("tb_walker", name, "walker", 401) for name in WALKER_TESTS]
    + [("tb_walker", "random_walks", "walker", seed) for seed in (402, 403)]
    + [("tb_walker", "random_walks", "walker_tiny", seed) for seed in (404, 405)]
    + [("tb_walker", "random_table_changes", "walker_tiny", seed) for seed in (404, 406)]
    + [("tb_walker", name, "walker_full", 411) for name in WALKER_FULL]
    + [("tb_resp", name, "resp", 501) for name in RESP_TESTS]
    + [("tb_resp", "random_mix", "resp", seed) for seed in (502, 503, 504)]
    + [("tb_resp", name, "resp_full", 511) for name in RESP_FULL]
)

# Failing cases that the project has accepted for now, each with its reason
# and the failures it covers: the rule tags of a deferred failure, or text of
# an immediate one. Any other failure of the case still fails.
KNOWN_ISSUES = {}

DEFERRED = "deferred findings:"


def file_list(path):
    """Include folders and sources of a Verilator file list, nested lists included."""
    includes, sources = [], []
    for word in path.read_text().split():
        word = word.replace("${AGL_ROOT}", str(ROOT))
        if word.startswith("+incdir+"):
            includes.append(Path(word[len("+incdir+"):]))
        elif word.endswith(".f"):
            nested_includes, nested_sources = file_list(Path(word))
            includes += nested_includes
            sources += nested_sources
        elif word.endswith((".sv", ".v")):
            sources.append(Path(word))
    return includes, sources


def unit_sources(name):
    config = BUILDS[name]
    includes = [ROOT / "rtl" / "include"]
    sources = [ROOT / "rtl" / "iommu" / "agl_mmu_pkg.sv"]
    _, listed = file_list(ROOT / config["filelist"])
    sources += [path for path in listed if path.name.startswith(config["prefixes"]) and path not in sources]
    sources.append(UNIT_DIR / config["wrapper"])
    return includes, sources


def build_dir(name):
    return BUILD_DIR / (f"{name}-cov" if COVERAGE else name)


@functools.lru_cache(maxsize=None)
def build(name):
    os.environ["AGL_ROOT"] = str(ROOT)
    config = BUILDS[name]
    runner = get_runner("verilator")
    includes, sources = unit_sources(name)
    folder = build_dir(name)
    binary = folder / config["top"]
    stamp = folder / "sources.txt"
    library = [ROOT / "rtl" / "iommu", ROOT / "rtl" / "common"]
    headers = [path for folder in includes for path in sorted(folder.glob("*.svh"))]
    modules = sorted(path for folder in library for path in folder.glob("*.sv"))
    listing = "\n".join(f"{path} {path.stat().st_mtime_ns}" for path in sources + headers + modules)
    listing += f"\n{sorted(config['parameters'].items())}\ncoverage {int(COVERAGE)}\n"

    # Simulations are short, so the C++ is compiled without optimisation to save build time
    build_args = ["--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal",
                  "-CFLAGS", "-O0"]
    for folder_path in library:
        build_args += ["-y", str(folder_path)]
    if COVERAGE:
        build_args += COVERAGE_ARGS
    with BuildLock(folder):
        if binary.exists() and stamp.exists() and stamp.read_text() == listing:
            return runner
        if stamp.exists():
            stamp.unlink()
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel=config["top"],
            build_args=build_args,
            parameters=config["parameters"],
            build_dir=folder,
            timescale=("1ns", "1ps"),
            log_file=folder.parent / f"{folder.name}.build.log",
        )
        stamp.write_text(listing)
    return runner


@functools.lru_cache(maxsize=None)
def run(module, build_name, seed):
    """One simulation runs every test of a module on one build and seed."""
    runner = build(build_name)
    for path in (UNIT_DIR, UNIT_DIR.parent, ROOT / "dv" / "unit"):
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    config = BUILDS[build_name]
    names = [name for mod, name, build_of, seed_of in CASES
             if (mod, build_of, seed_of) == (module, build_name, seed)]
    # The seeds of one bench share a figure file, and under xdist another
    # seed's run may remove it between any check and its use
    for name in names:
        figure = BUILD_DIR / "figures" / build_name / f"{name}.txt"
        figure.unlink(missing_ok=True)
    folder = build_dir(build_name)
    test_dir = folder / "runs" / f"{module}_{seed}"
    results = test_dir / "results.xml"
    coverage = test_dir / "coverage.dat"
    for stale in (results, coverage):
        if stale.exists():
            stale.unlink()
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        plusargs.append(f"+verilator+coverage+file+{coverage}")
    extra_env = {f"AGL_{key}": str(value) for key, value in config["parameters"].items()}
    extra_env["AGL_FIGURES_DIR"] = str(BUILD_DIR / "figures" / build_name)
    extra_env["PYTHONPATH"] = os.pathsep.join(
        [str(UNIT_DIR), str(UNIT_DIR.parent), str(ROOT / "dv" / "unit")]
        + [path for path in os.environ.get("PYTHONPATH", "").split(os.pathsep) if path])
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=config["top"],
            hdl_toplevel_lang="verilog",
            testcase=names,
            seed=seed,
            plusargs=plusargs,
            extra_env=extra_env,
            build_dir=folder,
            test_dir=test_dir,
            results_xml=str(results),
            log_file=test_dir / "sim.log",
        )
    except (SystemExit, RuntimeError):
        # A failed test or simulator stop; the results file decides below
        pass
    return results


def failure(results, testcase):
    """Reason the run failed, or None when it passed."""
    if not results.exists():
        return f"{testcase}: the simulation left no results file"
    tree = ElementTree.parse(results)
    cases = [case for case in tree.iter("testcase") if case.get("name", "").endswith(testcase)]
    if not cases:
        return f"{testcase}: the test did not run"
    for case in cases:
        for kind in ("failure", "error"):
            found = case.find(kind)
            if found is not None:
                return f"{testcase}: {found.get('message', 'failed')} (see {results.parent / 'sim.log'})"
    return None


def covered(problem, allowed):
    """True when every part of a failure is one that the known issue names."""
    if DEFERRED in problem:
        tags = set(re.findall(r"\[([a-z-]+)\]", problem.split(DEFERRED, 1)[1]))
        return bool(tags) and tags <= set(allowed)
    return any(text in problem for text in allowed)


def case_id(case):
    module, name, build_name, seed = case
    return f"{build_name}-{name}-{seed}"


# One simulation runs every test of a module, so its cases stay on one xdist worker
PARAMS = [pytest.param(case, id=case_id(case), marks=pytest.mark.xdist_group(f"{case[0]}-{case[2]}-{case[3]}"))
          for case in CASES]


@pytest.mark.parametrize("case", PARAMS)
def test_iommu_unit(case):
    module, name, build_name, seed = case
    results = run(module, build_name, seed)
    figure = BUILD_DIR / "figures" / build_name / f"{name}.txt"
    try:
        sys.__stdout__.write("\n" + figure.read_text())
        sys.__stdout__.flush()
    except FileNotFoundError:
        pass
    problem = failure(results, name)
    if problem is None:
        return
    known = KNOWN_ISSUES.get(case_id(case))
    if known and covered(problem, known[1]):
        pytest.xfail(f"known issue: {known[0]}")
    pytest.fail(problem)
