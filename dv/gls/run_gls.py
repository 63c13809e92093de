#!/usr/bin/env python3
# ============================================================================
# run_gls.py : top-level cocotb tests on the netlist in Icarus
# ============================================================================

import json
import os
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
TB_DIR = ROOT / "dv" / "tb"
TEST_DIR = ROOT / "dv" / "tests"

# Directed tests with writes and reads checked through the home model and
# the reference model, as (cocotb module, test, seed)
TESTS = [
    ("tb_directed", "test_incr_full_lines", 4),
    ("tb_directed", "test_read_behind_strict_write", 4),
]


def outcome(results, testcase):
    if not results.exists():
        return "no results file"
    cases = [case for case in ElementTree.parse(results).iter("testcase")
             if case.get("name", "").endswith(testcase)]
    if not cases:
        return "did not run"
    for case in cases:
        if case.find("failure") is not None or case.find("error") is not None:
            return "failed"
    return None


def main():
    work = Path(sys.argv[1])
    words = sys.argv[2].split()
    sources = [Path(path) for path in sys.argv[3:]]
    sizes = {words[i]: int(words[i + 1]) for i in range(0, len(words), 2)}
    params = {**sizes, "MERGE_EN": 1, "RELAXED_EN": 1}

    for path in (str(TB_DIR), str(TEST_DIR)):
        if path not in sys.path:
            sys.path.insert(0, path)

    runner = get_runner("icarus")
    start = time.monotonic()
    runner.build(
        sources=sources + [TB_DIR / "agl_iocb_tb.sv"],
        hdl_toplevel="agl_iocb_tb",
        build_args=["-gno-specify"],
        defines={f"AGL_NETLIST_{name}": value for name, value in sizes.items()},
        parameters=params,
        build_dir=work / "sim",
        timescale=("1ns", "1ps"),
        always=True,
        log_file=work / "sim.build.log",
    )
    print(f"gls: netlist simulation build took {time.monotonic() - start:.0f} s")

    failed = []
    for module, testcase, seed in TESTS:
        test_dir = work / "runs" / testcase
        results = test_dir / "results.xml"
        if results.exists():
            results.unlink()
        start = time.monotonic()
        try:
            runner.test(
                test_module=module,
                hdl_toplevel="agl_iocb_tb",
                hdl_toplevel_lang="verilog",
                testcase=testcase,
                seed=seed,
                extra_env={
                    "AGL_MERGE_EN": "1",
                    "AGL_RELAXED_EN": "1",
                    "AGL_RESULTS_DIR": str(work),
                    "AGL_TRACE": "0",
                    "AGL_BUILD_PARAMS": json.dumps(params),
                },
                build_dir=work / "sim",
                test_dir=test_dir,
                results_xml=str(results),
                log_file=test_dir / "sim.log",
            )
        except (SystemExit, RuntimeError):
            pass
        problem = outcome(results, testcase)
        print(f"gls: {testcase} {'passed' if problem is None else problem} "
              f"in {time.monotonic() - start:.0f} s")
        if problem is not None:
            failed.append(testcase)

    if failed:
        print(f"gls: failed {', '.join(failed)}", file=sys.stderr)
        sys.exit(1)
    print("gls: every netlist test passed")


if __name__ == "__main__":
    main()
