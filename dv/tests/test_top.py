# ============================================================================
# test_top.py : pytest runner for the top-level cocotb tests
# ============================================================================

import fcntl
import functools
import json
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
TB_DIR = ROOT / "dv" / "tb"
TEST_DIR = ROOT / "dv" / "tests"
BUILD_DIR = ROOT / "build" / "dv"
COVER_BIND = ROOT / "dv" / "coverage" / "agl_iocb_cover.sv"

# RTL may be taken from another tree (a snapshot of a commit, for example)
RTL_ROOT = Path(os.environ.get("AGL_RTL_ROOT", ROOT))

# Compile jobs per build, two unless the caller has room for more
BUILD_JOBS = int(os.environ.get("AGL_BUILD_JOBS", "2"))
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# Line and cover-point coverage, written per run beside its log
COVERAGE = os.environ.get("AGL_COVERAGE", "0") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# C++ optimisation; the mutant runner compiles at -O0 because its runs are short
CXX_OPT = os.environ.get("AGL_CXX_OPT", "")

# ============================================================================
# Builds
# ============================================================================

SMALL = {"WR_TRACKERS": 32, "RD_TRACKERS": 32, "LINE_RECORDS": 64, "B_SLOTS": 64, "AR_QUEUE": 32}

# The full-size build compiles slowly, so most tests run on reduced sizes
BUILDS = {
    "default":          {"MERGE_EN": 1, "RELAXED_EN": 1},
    "small":            {**SMALL, "MERGE_EN": 1, "RELAXED_EN": 1},
    "small_no_merge":   {**SMALL, "MERGE_EN": 0, "RELAXED_EN": 1},
    "small_no_relaxed": {**SMALL, "MERGE_EN": 1, "RELAXED_EN": 0},
    "small_two":        {**SMALL, "MERGE_EN": 1, "RELAXED_EN": 1},
}

# Builds whose top is the two-bridge wrapper
TWO_BRIDGE = {"small_two"}

# Every directed test runs at reduced sizes. These also run at full size, as
# a sweep of sizes, bursts, backpressure and snoops over the full index widths.
FULL_SIZE_DIRECTED = (
    "test_axsize_sweep",
    "test_bursts_4k",
    "test_same_line_chain",
    "test_response_order_with_backpressure",
    "test_snoop_same_cycle_as_grant",
    "test_read_behind_strict_under_snoops",
)

# ============================================================================
# Tests
# ============================================================================
# Each entry is (cocotb module, test name, build, seed).

DIRECTED = [
    "test_incr_full_lines",
    "test_axsize_sweep",
    "test_unaligned_first_beats",
    "test_wrap_bursts",
    "test_wrap_returns_to_first_line",
    "test_fixed_burst_slverr",
    "test_illegal_wrap_length_slverr",
    "test_fixed_write_then_read",
    "test_rejected_read_slverr",
    "test_strobe_patterns",
    "test_bursts_4k",
    "test_same_line_chain",
    "test_same_line_write_meets_comp",
    "test_full_empty_full_same_line",
    "test_read_behind_strict_write",
    "test_relaxed_passes_strict",
    "test_strict_never_passes",
    "test_exclusive_access_okay",
    "test_response_order_with_backpressure",
    "test_registers_id_scratch",
    "test_grant_and_grant_data_same_cycle",
    "test_snoop_same_cycle_as_grant",
    "test_snoop_rsps_starved",
    "test_read_behind_strict_under_snoops",
]

CASES = (
    [("tb_directed", name, "default", 1) for name in DIRECTED if name in FULL_SIZE_DIRECTED]
    + [("tb_directed", name, "small", 4) for name in DIRECTED]
    + [("tb_directed", name, "small_no_merge", 2) for name in
       ("test_strobe_patterns", "test_axsize_sweep", "test_same_line_chain", "test_read_behind_strict_write",
        "test_unaligned_first_beats", "test_wrap_bursts")]
    + [("tb_directed", name, "small_no_relaxed", 3) for name in
       ("test_relaxed_passes_strict", "test_strict_never_passes", "test_read_behind_strict_write")]
    + [("tb_random", "test_random_mixed", "default", 11),
       ("tb_random", "test_random_mixed", "small", 12),
       ("tb_random", "test_random_mixed", "small_no_merge", 13),
       ("tb_random", "test_random_mixed", "small_no_relaxed", 14),
       ("tb_random", "test_phantom_dirty_lines_random", "small", 15),
       ("tb_random", "test_phantom_dirty_lines_random", "small_no_merge", 16)]
    + [("tb_corner", name, "small", 41) for name in
       ("test_reset_skew_credits", "test_reset_skew_home_late", "test_reset_skew_link_late",
        "test_reset_skew_home_first")]
    + [("tb_corner", name, build_name, 42) for build_name in ("small", "small_no_merge") for name in
       ("test_head_retry_with_younger_grants", "test_head_retry_resource_reclaim",
        "test_wrap_aliases_partial_write",
        "test_phantom_dirty_cancelled_grant", "test_read_same_line_races_commit",
        "test_lookup_hit_ends_in_second_cycle", "test_rerequest_overtakes_cancelled",
        "test_two_commits_queued_on_dato")]
    + [("tb_perf", "test_write_throughput", "default", 21),
       ("tb_perf", "test_read_throughput", "default", 22),
       ("tb_perf", "test_mix_throughput_bursts", "default", 23),
       ("tb_perf", "test_mix_throughput_single", "default", 24)]
    + [("tb_two_bridge", name, "small_two", 51) for name in
       ("test_snoop_drops_queued_cancel", "test_contained_retry_ends_record",
        "test_both_heads_retried_resources_held")]
    + [("tb_two_bridge", "test_two_bridge_random", "small_two", seed) for seed in (61, 62)]
)

# Random fault mix, one fixed seed per shipped reduced-size build
CASES += [("tb_faults", "test_fault_mix", build_name, seed) for build_name, seed in
          (("small", 51), ("small_no_merge", 52), ("small_no_relaxed", 53))]
# Seeds from make regress: a reopened window (small 1007 and 1010, small_no_merge 1006), the
# AW count of an unaligned write split by the AXI master (small 1011), a merge assertion
# (small 1015), and a reset in the mix (small_no_relaxed 1010, whose reopened window the earlier
# reset now avoids)
REGRESS_SEEDS = (("small", 1007), ("small", 1010), ("small", 1011), ("small", 1015),
                 ("small_no_merge", 1006), ("small_no_relaxed", 1010))
CASES += [("tb_faults", "test_fault_mix", build_name, seed) for build_name, seed in REGRESS_SEEDS]
CASES += [("tb_faults", "test_timeout_after_contain_clear", "small", 54)]
CASES += [("tb_faults", "test_contain_meets_merge", "small", 58)]
CASES += [("tb_faults", "test_partial_regranted_after_snoops", "small", 59)]
CASES += [("tb_faults", name, "small", 60) for name in
          ("test_partial_takes_failed_record", "test_partial_snooped_with_grant_data")]
CASES += [("tb_faults", name, build_name, 57) for build_name in ("small", "small_no_merge") for name in
          ("test_error_right_after_clear", "test_timeout_right_after_clear", "test_error_after_clear_and_write")]
CASES += [("tb_head", "test_head_grant_pair_snoop", build_name, 56)
          for build_name in ("small", "small_no_merge")]
CASES += [("tb_budget", "test_mix_throughput_single_long_comp", "default", 25)]
CASES += [("tb_faults", name, build_name, 55) for build_name in ("small", "default") for name in
          ("test_read_waits_across_two_windows", "test_read_waits_across_two_clears")]
CASES += [("tb_review", name, "small", 61) for name in
          ("test_read_held_across_three_clears", "test_read_waits_across_sequence_wrap",
           "test_failure_while_window_open", "test_error_after_clear")]
CASES += [("tb_review", "test_window_opens_with_clear", build_name, 62)
          for build_name in ("small", "small_no_merge", "small_no_relaxed")]
CASES += [("tb_review", "test_read_held_past_clear_relaxed_fail", build_name, 62)
          for build_name in ("small", "small_no_merge")]
CASES += [("tb_review", name, "small", 63) for name in
          ("test_long_open_window", "test_aw_ready_with_room_in_window")]
CASES += [("tb_head", "test_head_merge_snoop", build_name, 56)
          for build_name in ("small", "small_no_relaxed")]
CASES += [("tb_faults", "test_retry_waits_across_age_wrap", "small", 63)]
CASES += [("tb_phantom", "test_grant_with_phantom_shared_copy", build_name, 64)
          for build_name in ("small", "small_no_merge")]
CASES += [("tb_age", name, "small", 64) for name in
          ("test_age_hold_read_behind_strict", "test_age_hold_unanswered_write", "test_age_hold_chained_write")]
CASES += [("tb_resources", "test_resource_limit_random_retries", build_name, seed)
          for build_name, seed in (("small", 81), ("small_no_merge", 82), ("small", 83))]

# Dense fault mix: overlapping windows, clears under traffic, faults on shared lines. Seeds from
# make regress: a quiesce acknowledged with a snoop in flight to a line whose CANCEL had left
# (small_no_relaxed 1019), and the merge assertion with a window open (small 1029,
# small_no_relaxed 1007)
CASES += [("tb_faults", "test_fault_mix_dense", build_name, seed) for build_name, seed in
          (("small", 71), ("small", 72), ("small_no_relaxed", 73), ("small_no_relaxed", 74),
           ("small_no_relaxed", 1019), ("small", 1029), ("small_no_relaxed", 1007))]

# Snoop answer bound from SNP arrival, and credited reissue order after retry
CASES += [("tb_snoop_bound", "test_snoop_bound_full_fifo", build_name, 94)
          for build_name in ("small", "small_no_merge")]
CASES += [("tb_snoop_bound", "test_snoop_bound_random", build_name, seed)
          for build_name, seed in (("small", 95), ("small_no_merge", 96))]
CASES += [("tb_snoop_bound", "test_snoop_bound_after_rsps_lack", build_name, 97)
          for build_name in ("default", "small")]
CASES += [("tb_snoop_bound", "test_snoop_bound_lack_random", build_name, seed)
          for build_name, seed in (("small", 97), ("small_no_merge", 98), ("small", 99))]
CASES += [("tb_snoop_bound", "test_snoop_bound_scarce_dato", build_name, 100)
          for build_name in ("small", "small_no_merge")]
CASES += [("tb_snoop_bound", "test_snoop_bound_queued_forced", build_name, 101)
          for build_name in ("default", "small")]
CASES += [("tb_snoop_bound", "test_snoop_bound_queued_random", build_name, seed)
          for build_name, seed in (("small", 102), ("small_no_merge", 103))]
CASES += [("tb_reissue_order", name, "small", 91) for name in
          ("test_reissue_order_writes", "test_reissue_order_reads", "test_reissue_order_equal_ages")]
CASES += [("tb_reissue_order", "test_reissue_order_random", build_name, seed)
          for build_name, seed in (("small", 92), ("small_no_merge", 93))]

# Head retirement while forced commits compete for DAT.O credits
CASES += [("tb_head_credit", name, build_name, 97) for build_name in ("default", "small") for name in
          ("test_empty_head_forced_commits", "test_failed_head_forced_commits", "test_data_head_forced_commits")]
CASES += [("tb_head_credit", "test_empty_head_forced_random", "small_no_merge", seed) for seed in (98, 99)]

# Timeout window of every wait: many waits expiring on one tick, a head under a COMP stream,
# and answers around both ends of the window
CASES += [("tb_timeouts", "test_timeouts_expire_together", build_name, 91) for build_name in ("default", "small")]
CASES += [("tb_timeouts", "test_timeout_under_comp_stream", "small", 92)]
CASES += [("tb_timeouts", "test_timeouts_random_edges", "small", seed) for seed in (93, 94)]

# Failing cases that the project has accepted for now, each with its reason
KNOWN_ISSUES = {}


def file_list(path):
    """Every source named by a Verilator file list, nested lists included."""
    files = [path]
    for line in path.read_text().split():
        word = line.replace("${AGL_ROOT}", str(RTL_ROOT))
        if word.startswith("+incdir+"):
            folder = Path(word[len("+incdir+"):])
            files += sorted(folder.glob("*.svh"))
        elif word.endswith(".f"):
            files += file_list(Path(word))
        elif word.endswith((".sv", ".svh", ".v")):
            files.append(Path(word))
    return files


def build_dir(name):
    return BUILD_DIR / (f"{name}-cov" if COVERAGE else name)


class BuildLock:
    """Holds one build folder while it is checked and built.

    pytest-xdist workers and parallel make jobs share builds, and a Verilator
    build must never be written by two processes at once.
    """

    def __init__(self, folder):
        self.path = folder.parent / f"{folder.name}.lock"

    def __enter__(self):
        self.path.parent.mkdir(parents=True, exist_ok=True)
        self.handle = self.path.open("w")
        fcntl.flock(self.handle, fcntl.LOCK_EX)
        return self

    def __exit__(self, *exc):
        fcntl.flock(self.handle, fcntl.LOCK_UN)
        self.handle.close()


def toplevel(name):
    return "agl_iocb_tb2" if name in TWO_BRIDGE else "agl_iocb_tb"


def wrappers(name):
    tops = [TB_DIR / "agl_iocb_tb.sv"]
    if name in TWO_BRIDGE:
        tops.append(TB_DIR / "agl_iocb_tb2.sv")
    return tops


@functools.lru_cache(maxsize=None)
def build(name):
    os.environ["AGL_ROOT"] = str(RTL_ROOT)
    runner = get_runner("verilator")
    testbench = wrappers(name) + ([COVER_BIND] if COVERAGE else [])
    sources = file_list(RTL_ROOT / "rtl" / "agl_iocb.f") + testbench
    folder = build_dir(name)
    binary = folder / toplevel(name)
    stamp = folder / "sources.txt"
    listing = "\n".join(f"{path} {path.stat().st_mtime_ns}" for path in sources)
    listing += f"\nwaves {os.environ.get('WAVES', '0')}\ncoverage {int(COVERAGE)}\ncxx {CXX_OPT}\n"
    build_args = [
        "--assert",
        "--x-initial", "unique",
        "--x-assign", "unique",
        "-Wno-fatal",
        "-f", str(RTL_ROOT / "rtl" / "agl_iocb.f"),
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
            hdl_toplevel=toplevel(name),
            build_args=build_args,
            parameters=BUILDS[name],
            build_dir=folder,
            timescale=("1ns", "1ps"),
            log_file=folder.parent / f"{folder.name}.build.log",
        )
        stamp.write_text(listing)
    return runner


def needed_builds():
    return sorted({case[2] for case in CASES})


def run(module, testcase, build_name, seed):
    runner = build(build_name)
    for path in (str(TB_DIR), str(TEST_DIR)):
        if path not in sys.path:
            sys.path.insert(0, path)
    params = BUILDS[build_name]

    # The simulator inherits this process's copy, which another runner may have set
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
            hdl_toplevel=toplevel(build_name),
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=plusargs,
            extra_env={
                "AGL_MERGE_EN": str(params["MERGE_EN"]),
                "AGL_RELAXED_EN": str(params["RELAXED_EN"]),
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


def failure(results, testcase):
    """Reason the run failed, or None when it passed."""
    if not results.exists():
        return f"{testcase}: the simulation left no results file, see {results.parent / 'sim.log'}"
    tree = ElementTree.parse(results)
    cases = [case for case in tree.iter("testcase") if case.get("name", "").endswith(testcase)]
    if not cases:
        return f"{testcase}: the test did not run"
    for case in cases:
        if case.find("failure") is not None or case.find("error") is not None:
            return f"{testcase}: failed, see {results.parent / 'sim.log'}"
    return None


def case_id(case):
    module, name, build_name, seed = case
    return f"{name}-{build_name}-{seed}"


@pytest.mark.parametrize("case", CASES, ids=[case_id(case) for case in CASES])
def test_top(case):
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
