# ============================================================================
# test_iommu.py : pytest runner for the IOMMU top-level cocotb tests
# ============================================================================

import functools
import json
import os
import sys
from pathlib import Path

import pytest

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
TB_DIR = ROOT / "dv" / "iommu"
BUILD_DIR = ROOT / "build" / "iommu"

# The result parser, build lock and file list reader are shared with the top-level runner
sys.path.insert(0, str(ROOT / "dv" / "tests"))
from test_top import BuildLock, failure, file_list  # noqa: E402

# RTL may be taken from another tree (a snapshot of a commit, for example)
RTL_ROOT = Path(os.environ.get("AGL_RTL_ROOT", ROOT))

# Compile jobs per build, two unless the caller has room for more
BUILD_JOBS = int(os.environ.get("AGL_BUILD_JOBS", "2"))
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# Line and cover-point coverage, written per run beside its log
COVERAGE = os.environ.get("AGL_COVERAGE", "0") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

CXX_OPT = os.environ.get("AGL_CXX_OPT", "")

# ============================================================================
# Builds
# ============================================================================

SMALL = {"TXQ_DEPTH": 4, "TLB_ENTRIES": 8, "WALKS": 2, "CTX_ENTRIES": 2, "S1W_ENTRIES": 2,
         "S2_ENTRIES": 4, "LOCAL_RSP": 2, "OUTSTANDING": 8, "FAULT_DEPTH": 4, "CONTAIN_ENTRIES": 2}

BUILDS = {
    "default": {},
    "small":   SMALL,
}

# ============================================================================
# Tests
# ============================================================================
# Each entry is (cocotb module, test name, build, seed).

FAULTS = [
    "test_device_range",
    "test_context_invalid",
    "test_context_malformed",
    "test_walk_error_context",
    "test_walk_error_stage1",
    "test_walk_error_stage2",
    "test_translation_pte_cases",
    "test_permission_cases",
    "test_access_cases",
    "test_address_size_stages",
    "test_address_size_bypass",
    "test_cross_4k",
    "test_disabled",
    "test_fault_queue_overflow",
    "test_suppressed_records",
]

TRANSLATION = [
    "test_translate_modes",
    "test_translate_master",
    "test_page_sizes",
    "test_attributes_pass_through",
    "test_registers",
    "test_downstream_errors_pass",
]

INVALIDATION = [
    "test_inv_all",
    "test_inv_vmid",
    "test_inv_device",
    "test_inv_device_iova",
    "test_inv_vmid_ipa",
    "test_inv_sync_drains",
    "test_inv_busy_rejects",
    "test_inv_reserved_command",
]

REVIEW = [
    "test_i1_interleaved_read_faults",
    "test_i2_fill_meets_hit",
    "test_i3_walk_ends_in_command_cycle",
    "test_i4_b_held_younger_fault",
    "test_i4_r_held_younger_fault",
    "test_i5_data_then_flag_strict",
    "test_i5_data_then_flag_relaxed",
    "test_i5_clear",
    "test_i5_table_full",
    "test_i6_permission_after_warm",
    "test_i6_suppressed_after_warm",
    "test_i6_upgrade_without_invalidation",
]

CONTROL = [
    "test_enable_under_traffic",
    "test_bypass_under_traffic",
    "test_abort_under_traffic",
    "test_full_queues",
    "test_walk_errors_under_traffic",
    "test_reset_under_traffic",
    "test_reset_with_local_responses",
    "test_access_first_cycle_after_reset",
    "test_two_misses_same_page",
    "test_read_behind_strict_write",
]

# Directed tests that also run at full size
FULL_SIZE_DIRECTED = (
    "test_translate_modes",
    "test_i2_fill_meets_hit",
    "test_full_queues",
    "test_reset_under_traffic",
    "test_reset_with_local_responses",
)

CASES = (
    [("tb_iommu_faults", name, "small", 3) for name in FAULTS]
    + [("tb_iommu_translate", name, "small", 4) for name in TRANSLATION]
    + [("tb_iommu_invalidate", name, "small", 5) for name in INVALIDATION]
    + [("tb_iommu_review", name, "small", 6) for name in REVIEW]
    + [("tb_iommu_control", name, "small", 7) for name in CONTROL]
    + [("tb_iommu_translate", name, "default", 8) for name in TRANSLATION if name in FULL_SIZE_DIRECTED]
    + [("tb_iommu_review", name, "default", 8) for name in REVIEW if name in FULL_SIZE_DIRECTED]
    + [("tb_iommu_control", name, "default", 8) for name in CONTROL if name in FULL_SIZE_DIRECTED]
    + [("tb_iommu_random", "test_random_mix", "small", seed) for seed in (21, 22, 23, 24)]
    + [("tb_iommu_random", "test_random_mix", "default", seed) for seed in (25,)]
    + [("tb_iommu_random", "test_random_mix", "small", seed) for seed in (42, 46, 47, 60)]
    + [("tb_iommu_random", "test_random_tables_under_traffic", "small", seed) for seed in (26, 27)]
    + [("tb_iommu_thrash", "test_tlb_thrash", "small", 41)]
    + [("tb_iommu_thrash", "test_tlb_thrash", "default", 43)]
    + [("tb_iommu_perf", name, "default", 31) for name in
       ("test_hit_throughput", "test_nested_write_bursts", "test_nested_read_bursts", "test_cold_nested_walk")]
)

# Failing cases that the project has accepted for now, each with its reason
KNOWN_ISSUES = {
    "test_cold_nested_walk-default-31": ("10 cycles pass from the upstream AR to the first walk read, over "
                                         "the 8 cycles per read of the target; the reads themselves are 5 "
                                         "apart"),
}


def build_dir(name):
    return BUILD_DIR / (f"{name}-cov" if COVERAGE else name)


TOPLEVEL = "agl_iommu_tb"


@functools.lru_cache(maxsize=None)
def build(name):
    os.environ["AGL_ROOT"] = str(RTL_ROOT)
    runner = get_runner("verilator")
    testbench = [TB_DIR / "agl_iommu_tb.sv"]
    filelist = RTL_ROOT / "rtl" / "agl_iommu.f"
    sources = file_list(filelist) + testbench
    folder = build_dir(name)
    binary = folder / TOPLEVEL
    stamp = folder / "sources.txt"
    listing = "\n".join(f"{path} {path.stat().st_mtime_ns}" for path in sources)
    listing += f"\nwaves {os.environ.get('WAVES', '0')}\ncoverage {int(COVERAGE)}\ncxx {CXX_OPT}\n"
    build_args = [
        "--assert",
        "--x-initial", "unique",
        "--x-assign", "unique",
        "-Wno-fatal",
        "-f", str(filelist),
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
            runner._set_verilog_sources(testbench)
            runner._set_vhdl_sources([])
            runner._set_sources([])
            return runner
        if stamp.exists():
            stamp.unlink()
        runner.build(
            sources=testbench,
            hdl_toplevel=TOPLEVEL,
            build_args=build_args,
            parameters=BUILDS[name],
            build_dir=folder,
            timescale=("1ns", "1ps"),
            log_file=folder.parent / f"{folder.name}.build.log",
        )
        stamp.write_text(listing)
    return runner


def run(module, testcase, build_name, seed):
    runner = build(build_name)

    # The bridge's runners put their own folders on the path, so this one goes first
    if str(TB_DIR) in sys.path:
        sys.path.remove(str(TB_DIR))
    sys.path.insert(0, str(TB_DIR))
    params = BUILDS[build_name]
    os.environ["AGL_BUILD_PARAMS"] = json.dumps(params)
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
    try:
        runner.test(
            test_module=module,
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=plusargs,
            extra_env={
                "AGL_RESULTS_DIR": str(BUILD_DIR),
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
    return results


def case_id(case):
    module, name, build_name, seed = case
    return f"{name}-{build_name}-{seed}"


@pytest.mark.parametrize("case", CASES, ids=[case_id(case) for case in CASES])
def test_iommu(case):
    module, name, build_name, seed = case
    figure = BUILD_DIR / "perf" / f"{name}.txt"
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
