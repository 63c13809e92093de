# ============================================================================
# test_units.py : pytest runner for the unit testbenches
# ============================================================================

import functools
import os
import sys
from pathlib import Path

import pytest

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_runner

UNIT_DIR = Path(__file__).resolve().parent
ROOT = Path(os.environ.get("AGL_ROOT") or UNIT_DIR.parents[1]).resolve()
BUILD_DIR = ROOT / "build" / "unit"

# The result parser, build lock and coverage switch are shared with the top-level runner
sys.path.insert(0, str(UNIT_DIR.parent / "tests"))
from test_top import BUILD_JOBS, COVERAGE, COVERAGE_ARGS, BuildLock, failure  # noqa: E402

cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# ============================================================================
# Builds
# ============================================================================
# Each build is one unit alone, shrunk so that it verilates in seconds.

BUILDS = {
    "order": {
        "top":        "agl_wr_order_unit",
        "filelist":   "rtl/order/order.f",
        "wrapper":    "agl_wr_order_unit.sv",
        "parameters": {"WR_TRACKERS": 8, "MERGE_EN": 1, "RELAXED_EN": 1},
    },
    "order_nomerge": {
        "top":        "agl_wr_order_unit",
        "filelist":   "rtl/order/order.f",
        "wrapper":    "agl_wr_order_unit.sv",
        "parameters": {"WR_TRACKERS": 8, "MERGE_EN": 0, "RELAXED_EN": 1},
    },
    "rob": {
        "top":        "agl_rd_rob_unit",
        "filelist":   "rtl/read/read.f",
        "wrapper":    "agl_rd_rob_unit.sv",
        "parameters": {"RD_TRACKERS": 8},
    },
    "snoop": {
        "top":        "agl_snoop_hazard_unit",
        "filelist":   "rtl/snoop/snoop.f",
        "wrapper":    "agl_snoop_hazard_unit.sv",
        "parameters": {"LINE_RECORDS": 16, "WR_TRACKERS": 8, "MERGE_EN": 1},
    },
}

# ============================================================================
# Tests
# ============================================================================
# Each entry is (cocotb module, test name, build, seed).

ORDER_TESTS = [
    "strict_in_order",
    "strict_back_to_back",
    "relaxed_passes_strict",
    "head_beats_relaxed",
    "empty_and_rejected_lines",
    "relaxed_empty_order_free",
    "failed_lines",
    "dato_credit_stalls",
    "snoop_query",
    "snoop_force_ahead",
    "force_after_credit_stall",
    "forced_decision_order",
    "head_needs_no_credit",
    "data_head_turn",
    "merge_wait",
    "merging_forced",
    "merging_drop_then_fail",
    "strict_drop_then_fail",
    "containment_window",
    "failed_relaxed_opens_window",
    "random_traffic",
]

# Test names must not end with another name of the same build, because the
# runner selects tests by suffix
ORDER_NOMERGE_TESTS = [
    "partial_masks_directed",
    "partial_masks_mixed",
]

ROB_TESTS = [
    "single_id_order",
    "same_id_rate",
    "id_switch_gap",
    "interleave_ids",
    "narrow_beats",
    "error_responses",
    "random_backpressure",
]

SNOOP_TESTS = [
    "grant_kinds",
    "same_line_chain",
    "comp_during_lookup",
    "full_empty_full",
    "snoop_no_record",
    "snoop_force",
    "snoop_forced_stream",
    "snoop_drop",
    "snoop_committed",
    "snoop_busy",
    "snoop_meets_retire",
    "snoop_cancel_queued",
    "retry_reissue",
    "retry_limit",
    "error_fails",
    "timeout_late_grant",
    "timeout_many_expire",
    "timeout_beside_comps",
    "merge_grant_data",
    "head_grant_pair_snoop",
    "random_snoops",
]

CASES = (
    [("tb_order", name, "order", 101) for name in ORDER_TESTS]
    + [("tb_order", name, "order_nomerge", 111) for name in ORDER_NOMERGE_TESTS]
    + [("tb_rob", name, "rob", 201) for name in ROB_TESTS]
    + [("tb_snoop", name, "snoop", 301) for name in SNOOP_TESTS]
)

# Failing cases that the project has accepted for now, each with its reason
KNOWN_ISSUES = {}


def file_list(path, only_common=False):
    """Include folders and sources of a Verilator file list, nested lists included."""
    includes, sources = [], []
    for word in path.read_text().split():
        word = word.replace("${AGL_ROOT}", str(ROOT))
        if word.startswith("+incdir+"):
            includes.append(Path(word[len("+incdir+"):]))
        elif word.endswith(".f"):
            if only_common and not word.endswith("common/common.f"):
                continue
            nested_includes, nested_sources = file_list(Path(word))
            includes += nested_includes
            sources += nested_sources
        elif word.endswith((".sv", ".v")):
            if only_common and "/rtl/pkg/" not in word:
                continue
            sources.append(Path(word))
    return includes, sources


def unit_sources(name):
    config = BUILDS[name]
    includes, sources = file_list(ROOT / "rtl" / "agl_iocb.f", only_common=True)
    _, own = file_list(ROOT / config["filelist"])
    sources += own
    if config["wrapper"]:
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
    headers = [path for folder in includes for path in sorted(folder.glob("*.svh"))]
    listing = "\n".join(f"{path} {path.stat().st_mtime_ns}" for path in sources + headers)
    listing += f"\n{sorted(config['parameters'].items())}\ncoverage {int(COVERAGE)}\n"

    # A unit may use a helper module listed in another unit's file list, so
    # every RTL folder is a library path and only what is used gets compiled
    library = [arg for folder in sorted((ROOT / "rtl").iterdir()) if folder.is_dir()
               for arg in ("-y", str(folder))]

    # Simulations are short, so the C++ is compiled without optimisation to save build time
    build_args = ["--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal",
                  "-CFLAGS", "-O0"] + library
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


def needed_builds():
    return sorted({case[2] for case in CASES})


@functools.lru_cache(maxsize=None)
def run(module, build_name, seed):
    """One simulation runs every test of a module on one build."""
    runner = build(build_name)
    if str(UNIT_DIR) not in sys.path:
        sys.path.insert(0, str(UNIT_DIR))
    config = BUILDS[build_name]
    names = [name for mod, name, build_of, seed_of in CASES
             if (mod, build_of, seed_of) == (module, build_name, seed)]
    for name in names:
        figure = BUILD_DIR / "figures" / build_name / f"{name}.txt"
        if figure.exists():
            figure.unlink()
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


def case_id(case):
    module, name, build_name, seed = case
    return f"{build_name}-{name}-{seed}"


# One simulation runs every test of a module, so its cases stay on one xdist worker
PARAMS = [pytest.param(case, id=case_id(case), marks=pytest.mark.xdist_group(f"{case[0]}-{case[2]}-{case[3]}"))
          for case in CASES]


@pytest.mark.parametrize("case", PARAMS)
def test_unit(case):
    module, name, build_name, seed = case
    results = run(module, build_name, seed)
    figure = BUILD_DIR / "figures" / build_name / f"{name}.txt"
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
