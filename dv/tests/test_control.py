# ============================================================================
# test_control.py : pytest runner for the control and error tests
# ============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_top import BUILDS, failure, run  # noqa: E402

# ============================================================================
# Tests
# ============================================================================
# Each entry is (test name, build, seed).

SMALL_TESTS = [
    "test_registers_access",
    "test_error_on_write_grant",
    "test_error_on_read",
    "test_comp_with_error",
    "test_poison_on_read_data",
    "test_poison_on_grant_data",
    "test_retry_limit_and_reissue",
    "test_late_response_after_timeout",
    "test_timeout_while_retried",
    "test_error_log_overflow",
    "test_error_log_same_cycle",
    "test_errors_under_traffic",
    "test_contain_clear_with_writes_waiting",
    "test_read_after_contain_clear",
    "test_contain_retried_line",
    "test_second_contain_window",
    "test_error_inside_burst",
    "test_snoop_meets_queued_cancel",
    "test_relaxed_fail_then_strict_flag",
    "test_rejected_bursts_then_read",
    "test_error_then_same_line_write",
    "test_quiesce_by_pin",
    "test_quiesce_by_register",
    "test_quiesce_with_aw_waiting",
    "test_reset_under_traffic",
    "test_reset_clears_contain_and_quiesce",
    "test_quiesce_request_meets_valid",
    "test_quiesce_ack_waits_for_inputs",
    "test_aw_ready_with_w_held",
]

CASES = (
    [(name, "small", 31) for name in SMALL_TESTS]
    + [("test_registers_access", build_name, 32)
       for build_name in ("default", "small_no_merge", "small_no_relaxed")]
    + [("test_error_on_write_grant", "small_no_relaxed", 33),
       ("test_retry_limit_and_reissue", "small_no_merge", 34),
       ("test_late_response_after_timeout", "small_no_merge", 36),
       ("test_reset_under_traffic", "default", 35),
       ("test_errors_under_traffic", "default", 37),
       ("test_link_up_waits_for_peer", "small", 38),
       ("test_read_timeout_stays_dead", "small", 39)]
    + [("test_snoop_while_quiesced", "small", 81),
       ("test_quiesce_ack_after_fabric_events", "small", 82),
       ("test_status_clear_race", "small", 83),
       ("test_err_log_push_pop_full", "small", 84)]
)

# Failing cases accepted for now, each with its reason
KNOWN_ISSUES = {
}


def case_id(case):
    name, build_name, seed = case
    return f"{name}-{build_name}-{seed}"


@pytest.mark.parametrize("case", CASES, ids=[case_id(case) for case in CASES])
def test_control(case):
    name, build_name, seed = case
    results = run("tb_control", name, build_name, seed)
    problem = failure(results, name)
    if problem is None:
        return
    reason = KNOWN_ISSUES.get(case_id(case))
    if reason:
        pytest.xfail(f"known issue: {reason}")
    pytest.fail(problem)
