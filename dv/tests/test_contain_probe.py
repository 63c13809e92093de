# ============================================================================
# test_contain_probe.py : pytest runner for the containment window probes
# ============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_top import failure, run  # noqa: E402

# ============================================================================
# Tests
# ============================================================================
# Each entry is (test name, build, seed).

CASES = [
    ("test_probe_read_across_two_windows", "small", 5),
    ("test_probe_read_across_two_clears", "small", 5),
]

# Failing cases accepted for now, each with its reason
KNOWN_ISSUES = {}


def case_id(case):
    name, build_name, seed = case
    return f"{name}-{build_name}-{seed}"


@pytest.mark.parametrize("case", CASES, ids=[case_id(case) for case in CASES])
def test_contain_probe(case):
    name, build_name, seed = case
    results = run("tb_contain_probe", name, build_name, seed)
    problem = failure(results, name)
    if problem is None:
        return
    reason = KNOWN_ISSUES.get(case_id(case))
    if reason:
        pytest.xfail(f"known issue: {reason}")
    pytest.fail(problem)
