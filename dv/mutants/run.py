#!/usr/bin/env python3
# ============================================================================
# run.py : apply each drawn mutant to a copy and run its catching test
# ============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
RESULTS = WORK / "results.tsv"

# The bridge's table, or the IOMMU's with --block iommu: table, work folder,
# file list and top that a mutated copy must still elaborate
BLOCKS = {
    "iocb":  ("mutants.tsv", "mutants", "rtl/agl_iocb.f", "agl_iocb"),
    "iommu": ("mutants_iommu.tsv", "mutants_iommu", "rtl/agl_iommu.f", "agl_iommu"),
}
FILELIST = "rtl/agl_iocb.f"
TOP = "agl_iocb"

# One revision for the baseline and every mutant of a run
REVISION = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout.strip()

ROWS_REQUIRED = 30
WAIVERS_ALLOWED = 2

# Wall-clock limit of one test run; reaching it is no kill
RUN_LIMIT_S = 1200

# Compile jobs per mutant build
BUILD_JOBS = 2

# ============================================================================
# Tests per unit, cheapest first, for rows without a catching test yet
# ============================================================================

TOP_SMALL = "dv/tests/test_top.py -k 'small-4 or random_mixed-small-12'"
CONTROL = "dv/tests/test_control.py -k 'small-3'"

UNIT_TESTS = {
    "order":  ["dv/unit/test_units.py -k order", TOP_SMALL],
    "snoop":  ["dv/unit/test_units.py -k snoop", TOP_SMALL],
    "read":   ["dv/unit/test_units.py -k rob", TOP_SMALL, CONTROL],
    "front":  [TOP_SMALL],
    "fabric": [TOP_SMALL, CONTROL],
    "merge":  [TOP_SMALL],
    "buffer": [TOP_SMALL],
    "csr":    [CONTROL],
}

IOMMU_SMALL = "dv/iommu/test_iommu.py -k small"
WALKER_BENCH = "dv/iommu/unit/test_iommu_units.py -k 'walker and not tiny and not full'"
RESP_BENCH = "dv/iommu/unit/test_iommu_units.py -k 'resp and not full'"
IOMMU_UNIT_TESTS = {
    "txq":    [IOMMU_SMALL],
    "tlb":    [IOMMU_SMALL],
    "walker": [WALKER_BENCH, IOMMU_SMALL],
    "wcache": [WALKER_BENCH, IOMMU_SMALL],
    "resp":   [RESP_BENCH, IOMMU_SMALL],
    "wroute": [IOMMU_SMALL],
    "csr":    [IOMMU_SMALL],
}

# A run is a kill only when a check fails: a reference or testbench check, an
# expected or unexpected PSLVERR seen by the APB host, an RTL assertion, or
# the cycle watchdog. A crash, a testbench error or a time-out is not.
CHECK_FAILURES = re.compile(r"\b(AssertionError|CheckFailure|CheckError|PortError|HomeError|APBSlvErr)\b|watchdog|"
                            r"Assertion failed|"
                            r"%Error: \S+\.sv:\d+: \S+: \w+")
TOP_ID = re.compile(r"test_(top|control)\[.*-(small[a-z_]*|default)-\d+\]")
UNIT_ID = re.compile(r"test_unit\[([a-z_]+)-")
IOMMU_ID = re.compile(r"test_iommu\[.*-(small[a-z_]*|default)-\d+\]")
IOMMU_UNIT_ID = re.compile(r"test_iommu_unit\[([a-z_]+)-")


# ============================================================================
# Table
# ============================================================================

def read_table():
    lines = TABLE.read_text().splitlines()
    notes = [line for line in lines if line.startswith("#")]
    lines = [line for line in lines if not line.startswith("#")]
    header = lines[0].split("\t")
    rows = []
    for line in lines[1:]:
        values = line.split("\t")
        rows.append(dict(zip(header, values + [""] * (len(header) - len(values)))))
    return notes, header, rows


def write_table(path, notes, header, rows):
    out = notes + ["\t".join(header)] + ["\t".join(row[key] for key in header) for row in rows]
    path.write_text("\n".join(out) + "\n")


# ============================================================================
# Copies
# ============================================================================

def fresh_copy(name):
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    # The committed tree, so that work in progress never leaks into a run
    archive = subprocess.run(["git", "archive", REVISION, "rtl", "dv", "sw"], cwd=ROOT,
                             capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(copy)], input=archive.stdout, check=True)
    return copy


def apply(row, copy):
    """Replace the row's line; a line that moved is followed by its exact text."""
    path = copy / row["file"]
    if not path.exists():
        return False
    text = path.read_text().splitlines()
    number = int(row["line"]) - 1
    places = [index for index, line in enumerate(text) if line.strip() == row["old"]]
    if not places:
        return False
    index = min(places, key=lambda place: abs(place - number))
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"]
    path.write_text("\n".join(text) + "\n")
    return True


def environment(copy):
    env = {key: value for key, value in os.environ.items() if not key.startswith(("AGL_", "PYTEST"))}
    env.update({"AGL_ROOT": str(copy), "AGL_CXX_OPT": "-O0", "AGL_BUILD_JOBS": str(BUILD_JOBS),
                "TMPDIR": os.environ.get("TMPDIR", "/tmp")})
    return env


def command(copy, args, log, limit=None):
    """Run a command in a copy; returns its exit code, or None at the time limit."""
    with log.open("a") as handle:
        handle.write(f"\n$ {' '.join(args)}\n")
        handle.flush()
        process = subprocess.Popen(args, cwd=copy, env=environment(copy), stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


# ============================================================================
# One test run
# ============================================================================

def builds_of(test):
    """Builds that a test id or selection needs, as build_all.py names them."""
    iommu = IOMMU_ID.search(test)
    if iommu:
        return [f"iommu:{iommu.group(1)}"]
    iommu_unit = IOMMU_UNIT_ID.search(test)
    if iommu_unit:
        return [f"iommu_unit:{iommu_unit.group(1)}"]
    if "test_iommu_units.py" in test:
        return ["iommu_unit:walker"] if "walker" in test else ["iommu_unit:resp"]
    if "test_iommu.py" in test:
        return ["iommu:small"]
    top = TOP_ID.search(test)
    if top:
        return [f"top:{top.group(2)}"]
    unit = UNIT_ID.search(test)
    if unit:
        return [f"unit:{unit.group(1)}"]
    if "test_units.py" in test:
        # The order selection also picks the order build without merge
        name = test.split(" -k ", 1)[1].strip(" '")
        return ["unit:order", "unit:order_nomerge"] if name == "order" else [f"unit:{name}"]
    return ["top:small"]


def selection_args(test):
    """pytest arguments for a test id or a 'file -k expression' selection."""
    if " -k " not in test:
        return [test]
    path, expression = test.split(" -k ", 1)
    return [path, "-k", expression.strip("'")]


def shrink(copy):
    """Drop the compiled objects of a finished copy, keeping its logs."""
    for pattern in ("*.o", "*.a", "*.cpp", "*.h", "*.d", "agl_*_tb", "agl_*_unit"):
        for path in (copy / "build").rglob(pattern):
            if path.is_file():
                path.unlink()


def verdict(copy, report):
    """Classify a failing pytest run from its report and the simulation logs."""
    if not report.exists():
        return "crashed", ""
    tree = ElementTree.parse(report)
    for case in tree.iter("testcase"):
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        if problem is None:
            continue
        test = f"{case.get('file') or ''}::{case.get('name')}"
        message = (problem.get("message") or "") + (problem.text or "")
        logs = re.findall(r"see (\S+sim\.log)", message)
        text = message + "".join(Path(log).read_text(errors="replace") for log in logs if Path(log).exists())
        if CHECK_FAILURES.search(text):
            return "killed", test
        return "crashed", test
    return "crashed", ""


def run_test(row, copy, test, log):
    """'killed', 'passed', 'does not build', 'timed out', 'crashed' or 'no such test', and the test."""
    builds = builds_of(test)
    code = command(copy, [sys.executable, "dv/build_all.py", "--jobs", str(BUILD_JOBS)] + builds, log)
    if code != 0:
        return "does not build", ""
    report = copy / "build" / "mutant_report.xml"
    if report.exists():
        report.unlink()
    code = command(copy, [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
                          f"--junitxml={report}", "-o", "junit_family=xunit1"] + selection_args(test),
                   log, limit=RUN_LIMIT_S)
    if code is None:
        return "timed out", ""
    if code == 0:
        return "passed", ""
    if code in (4, 5):
        return "no such test", test
    return verdict(copy, report)


def run_one(row):
    copy = fresh_copy(row["id"])
    log = copy / "mutant.log"
    if not apply(row, copy):
        return row["id"], "line gone", ""
    lint = command(copy, ["verilator", "--lint-only", "-Wno-fatal", "-f", FILELIST,
                          "--top-module", TOP], log)
    if lint != 0:
        return row["id"], "does not build", ""
    # A catching test that no longer fails leaves the search to the unit's tests
    tests = ([row["catching_test"]] if row["catching_test"] else []) + UNIT_TESTS[row["unit"]]
    outcome = (row["id"], "survived", "")
    for test in tests:
        if test != row["catching_test"] and not passes_unmutated(test):
            return row["id"], "crashed", f"{test} fails on the unmutated tree"
        result, name = run_test(row, copy, test, log)
        if result != "passed":
            outcome = (row["id"], result, name or test)
            break
    shrink(copy)
    return outcome


CHECKED = {}
CHECKED_LOCK = threading.Lock()


def passes_unmutated(test):
    """Whether a selection passes on the unmutated tree, run once per selection."""
    with CHECKED_LOCK:
        if test not in CHECKED:
            copy = WORK / "baseline"
            log = copy / "baseline.log"
            code = command(copy, [sys.executable, "dv/build_all.py", "--jobs", str(BUILD_JOBS)]
                           + builds_of(test), log)
            if code == 0:
                code = command(copy, [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider"]
                               + selection_args(test), log, limit=RUN_LIMIT_S)
            CHECKED[test] = code == 0
        return CHECKED[test]


def baseline(tests, jobs):
    """Every test used must pass on the unmutated tree, or no kill means anything."""
    copy = fresh_copy("baseline")
    log = copy / "baseline.log"
    builds = sorted({build for test in tests for build in builds_of(test)})
    if command(copy, [sys.executable, "dv/build_all.py", "--jobs", str(jobs)] + builds, log) != 0:
        sys.exit(f"mutants: the unmutated tree does not build, see {log}")
    ids = [test for test in tests if " -k " not in test]
    runs = [["-n", str(jobs), "--dist", "loadgroup"] + ids] if ids else []
    runs += [["-n", str(jobs), "--dist", "loadgroup"] + selection_args(test) for test in tests if " -k " in test]
    for args in runs:
        code = command(copy, [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider"] + args,
                       log, limit=RUN_LIMIT_S)
        if code != 0:
            sys.exit(f"mutants: a test fails on the unmutated tree, see {log}")
    CHECKED.update({test: True for test in tests})
    print(f"baseline: {len(tests)} tests pass on the unmutated tree", flush=True)


# ============================================================================
# Main
# ============================================================================

def select_block(block):
    """Point the table, work folder, file list and unit tests at one block."""
    global TABLE, WORK, RESULTS, FILELIST, TOP, UNIT_TESTS
    table, work, FILELIST, TOP = BLOCKS[block]
    TABLE = ROOT / "dv" / "mutants" / table
    WORK = ROOT / "build" / work
    RESULTS = WORK / "results.tsv"
    if block == "iommu":
        UNIT_TESTS = IOMMU_UNIT_TESTS


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="iocb")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--update", action="store_true", help="write the results into the table")
    parser.add_argument("--search", action="store_true", help="ignore catching tests and search again")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    select_block(args.block)
    notes, header, rows = read_table()
    chosen = [row for row in rows if not args.ids or row["id"] in args.ids]
    if args.search:
        for row in chosen:
            row["catching_test"] = ""
    tests = sorted({test for row in chosen
                    for test in ([row["catching_test"]] if row["catching_test"] else UNIT_TESTS[row["unit"]])})
    WORK.mkdir(parents=True, exist_ok=True)
    if chosen:
        baseline(tests, args.jobs)

    workers = max(1, args.jobs // BUILD_JOBS)
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        for ident, result, test in pool.map(run_one, chosen):
            row = next(row for row in rows if row["id"] == ident)
            row["result"] = result
            if result == "killed":
                row["catching_test"] = test
            print(f"{ident}: {result} {test}", flush=True)
    write_table(RESULTS, notes, header, rows)
    if args.update:
        write_table(TABLE, notes, header, rows)

    # The table's rules
    problems = []
    for row in chosen:
        if row["result"] in ("does not build", "line gone"):
            problems.append(f"{row['id']} {row['result']}: it leaves the table and draw.py draws a replacement")
        elif row["result"] == "survived" and not row["waiver"]:
            problems.append(f"{row['id']} survived without a waiver")
        elif row["result"] in ("timed out", "crashed", "no such test"):
            problems.append(f"{row['id']} {row['result']}, which is no kill")
    if not args.ids:
        if len(rows) != ROWS_REQUIRED:
            problems.append(f"the table has {len(rows)} rows, not {ROWS_REQUIRED}")
        waived = [row["id"] for row in rows if row["waiver"]]
        if len(waived) > WAIVERS_ALLOWED:
            problems.append(f"{len(waived)} waivers, more than {WAIVERS_ALLOWED}")
    killed = sum(row["result"] == "killed" for row in chosen)
    print(f"mutants: {killed} of {len(chosen)} killed, results in {RESULTS.relative_to(ROOT)}")
    for problem in problems:
        print(f"mutants: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
