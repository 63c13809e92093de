# ============================================================================
# regress.py : random top-level tests over a seed range
# ============================================================================

import os
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from test_top import build, failure, run  # noqa: E402

# ============================================================================
# Cases
# ============================================================================
# First seed and count come from AGL_REGRESS_FIRST and AGL_REGRESS_SEEDS.

FIRST = int(os.environ.get("AGL_REGRESS_FIRST", "1001"))
SEEDS = int(os.environ.get("AGL_REGRESS_SEEDS", "50"))
BUILDS = ("small", "small_no_merge", "small_no_relaxed")
TESTS = (("tb_random", "test_random_mixed"),
         ("tb_random", "test_phantom_dirty_lines_random"),
         ("tb_faults", "test_fault_mix"),
         ("tb_faults", "test_fault_mix_dense"))

# Seeds run outermost, so a stopped run has covered every build and test alike
CASES = [(module, name, build_name, seed) for seed in range(FIRST, FIRST + SEEDS)
         for build_name in BUILDS for module, name in TESTS]


@pytest.mark.parametrize("case", CASES, ids=[f"{case[1]}-{case[2]}-{case[3]}" for case in CASES])
def test_regress(case):
    module, name, build_name, seed = case
    problem = failure(run(module, name, build_name, seed), name)
    if problem:
        pytest.fail(problem)


# Builds are made one after another before the parallel run, so no two workers build one tree
if __name__ == "__main__":
    for build_name in BUILDS:
        build(build_name)
