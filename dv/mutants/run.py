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
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
RESULTS = WORK / "results.tsv"
BLOCK = "iocb"

# Equivalence proofs of surviving rows, read from the working tree like the tables
EQUIV = ROOT / "dv" / "mutants" / "equiv.py"
PROOFS = ROOT / "dv" / "mutants" / "equiv" / "proofs.tsv"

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

# Rows that came back after leaving the table unrun, on top of the 30 drawn.
# M07 lost its line to the select rework before its first run, and it returns
# with its original fault on the line that took over its job (merge_take).
RESTORED = {
    "iocb":  ["M07"],
    "iommu": [],
}

# Wall-clock limit of one test run or proof; reaching it is no kill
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

def read_table(path=None):
    lines = (path or TABLE).read_text().splitlines()
    notes = [line for line in lines if line.startswith("#")]
    lines = [line for line in lines if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    rows = []
    for line in lines[1:]:
        values = line.split("\t")
        if len(values) > len(header):
            sys.exit(f"mutants: {path or TABLE} has a line with more fields than its header: {line}")
        rows.append(dict(zip(header, values + [""] * (len(header) - len(values)))))
    return notes, header, rows


def read_proofs():
    """Proofs by name, or None when the table of proofs is missing."""
    if not PROOFS.exists():
        return None
    _, header, rows = read_table(PROOFS)
    missing = {"proof", "block", "rows", "control"} - set(header)
    if missing:
        sys.exit(f"mutants: {PROOFS.relative_to(ROOT)} lacks the columns {', '.join(sorted(missing))}")
    return {row["proof"]: row for row in rows}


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
    # A unit's whole selection runs on the copy's two jobs, to stay inside the time limit
    workers = ["-n", str(BUILD_JOBS), "--dist", "loadgroup"] if " -k " in test else []
    code = command(copy, [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider",
                          f"--junitxml={report}", "-o", "junit_family=xunit1"] + workers + selection_args(test),
                   log, limit=RUN_LIMIT_S)
    if code is None:
        return "timed out", ""
    if code == 0:
        return "passed", ""
    if code in (4, 5):
        return "no such test", test
    return verdict(copy, report)


def mutated_copy(row, name):
    """A fresh copy with the row applied, or the outcome that stops it."""
    copy = fresh_copy(name)
    log = copy / "mutant.log"
    if not apply(row, copy):
        return copy, log, "line gone"
    lint = command(copy, ["verilator", "--lint-only", "-Wno-fatal", "-f", FILELIST,
                          "--top-module", TOP], log)
    if lint != 0:
        return copy, log, "does not build"
    return copy, log, None


def run_one(row):
    if row["proof"]:
        return run_proof(row)
    copy, log, stop = mutated_copy(row, row["id"])
    if stop:
        return row["id"], stop, ""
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


# ============================================================================
# Equivalence proofs
# ============================================================================

def prove(name, gate, log):
    """Run one proof of the gold copy against a mutated copy; only exit 0 is equivalent."""
    if not EQUIV.exists():
        return "proof not run", f"{EQUIV.relative_to(ROOT)} is missing"
    work = gate / "equiv"
    shutil.rmtree(work, ignore_errors=True)
    output = gate / f"equiv-{name}.log"
    output.unlink(missing_ok=True)
    code = command(gate, [sys.executable, str(EQUIV), "--proof", name, "--gold", str(WORK / "gold"),
                          "--gate", str(gate), "--work", str(work)], output, limit=RUN_LIMIT_S)
    with log.open("a") as handle:
        handle.write(output.read_text(errors="replace"))
    if code is None:
        return "timed out", name

    # A crash of the script also exits 1, so a verdict counts only beside its own line
    said = re.findall(rf"^{re.escape(name)}\t(PASS|FAIL)\t", output.read_text(errors="replace"), re.MULTILINE)
    if code == 0 and said == ["PASS"]:
        return "equivalent", name
    if code == 1 and said == ["FAIL"]:
        return "not equivalent", name
    return "undecided", name


def names(text):
    """The entries of a comma-separated list, as the proof and rows columns hold them."""
    return [name for name in text.replace(" ", "").split(",") if name]


def proof_names(row):
    return names(row["proof"])


def run_proof(row):
    """A row that proofs hold equivalent: prove it instead of running tests.

    A module placed with different parameters has a proof per placement, and
    the row is equivalent only when every one of them passes."""
    for name in proof_names(row):
        proof = PROOF_TABLE.get(name) if PROOF_TABLE is not None else None
        if proof is None:
            return row["id"], "proof not run", f"no proof {name} in {PROOFS.relative_to(ROOT)}"
        if proof["block"] != BLOCK or row["id"] not in names(proof["rows"]):
            return row["id"], "proof not run", f"proof {name} does not name {BLOCK} row {row['id']}"
    copy, log, stop = mutated_copy(row, row["id"])
    if stop:
        return row["id"], stop, ""
    for name in proof_names(row):
        result, _ = prove(name, copy, log)
        if result != "equivalent":
            return row["id"], result, name
    return row["id"], "equivalent", row["proof"]


def run_control(name, rows):
    """The proof's control row, which tests kill, must come out not equivalent."""
    proof = PROOF_TABLE[name]
    control = next((row for row in rows if row["id"] == proof["control"]), None)
    if control is None:
        return name, proof["control"], "no such row"
    copy, log, stop = mutated_copy(control, f"control-{name}")
    if stop:
        return name, proof["control"], stop
    return name, proof["control"], prove(name, copy, log)[0]


CHECKED = {}
CHECKED_LOCK = threading.Lock()
PROOF_TABLE = None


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
    global BLOCK, TABLE, WORK, RESULTS, FILELIST, TOP, UNIT_TESTS
    BLOCK = block
    table, work, FILELIST, TOP = BLOCKS[block]
    TABLE = ROOT / "dv" / "mutants" / table
    WORK = ROOT / "build" / work
    RESULTS = WORK / "results.tsv"
    if block == "iommu":
        UNIT_TESTS = IOMMU_UNIT_TESTS


def outcome(row):
    """A row's result, with a survivor split by how the table handles it."""
    if row["result"] == "survived":
        if row["waiver"]:
            return "survived and waived"
        if row["known_issue"]:
            return "survived and known"
        return "survived unhandled"
    if row["result"] == "equivalent":
        return "proved equivalent"
    return row["result"]


def row_problems(row):
    result = row["result"]
    if len([key for key in ("waiver", "proof", "known_issue") if row[key]]) > 1:
        yield f"{row['id']} has more than one of waiver, proof and known issue"
    if result in ("does not build", "line gone"):
        yield f"{row['id']} {result}: it leaves the table and draw.py draws a replacement"
    elif result == "survived" and not row["waiver"] and not row["known_issue"]:
        yield f"{row['id']} survived without a waiver, proof or known issue"
    elif result in ("timed out", "crashed", "no such test"):
        yield f"{row['id']} {result}, which is no kill"
    elif result == "not equivalent":
        yield f"{row['id']} is not equivalent: proof {row['proof']} found a difference"
    elif result == "undecided":
        yield f"{row['id']} is undecided by proof {row['proof']}, which is no proof"
    elif result == "proof not run":
        yield f"{row['id']}: proof {row['proof']} did not run"


def main():
    global PROOF_TABLE
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="iocb")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--update", action="store_true", help="write the results into the table")
    parser.add_argument("--search", action="store_true", help="ignore catching tests and search again")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    started = time.monotonic()
    select_block(args.block)
    notes, header, rows = read_table()
    missing = [column for column in ("proof", "known_issue") if column not in header]
    if missing:
        sys.exit(f"mutants: {TABLE.relative_to(ROOT)} has no {' or '.join(missing)} column")
    unknown = sorted(set(args.ids) - {row["id"] for row in rows})
    if unknown:
        sys.exit(f"mutants: no rows {', '.join(unknown)} in {TABLE.relative_to(ROOT)}")
    chosen = [row for row in rows if not args.ids or row["id"] in args.ids]
    if args.search:
        for row in chosen:
            row["catching_test"] = ""

    # Proofs and their controls
    PROOF_TABLE = read_proofs()
    own_proofs = {name: proof for name, proof in (PROOF_TABLE or {}).items() if proof["block"] == BLOCK}
    if args.ids:
        controls = sorted({name for row in chosen for name in proof_names(row) if name in own_proofs})
    else:
        controls = sorted(own_proofs)

    tests = sorted({test for row in chosen if not row["proof"]
                    for test in ([row["catching_test"]] if row["catching_test"] else UNIT_TESTS[row["unit"]])})
    WORK.mkdir(parents=True, exist_ok=True)
    if tests:
        baseline(tests, args.jobs)
    if controls or any(row["proof"] for row in chosen):
        fresh_copy("gold")

    workers = max(1, args.jobs // BUILD_JOBS)
    checks = []
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        row_jobs = [pool.submit(run_one, row) for row in chosen]
        control_jobs = [pool.submit(run_control, name, rows) for name in controls]
        for job in row_jobs:
            ident, result, test = job.result()
            row = next(row for row in rows if row["id"] == ident)
            row["result"] = result
            if result == "killed":
                row["catching_test"] = test
            print(f"{ident}: {outcome(row)} {test}", flush=True)
        for job in control_jobs:
            name, control, result = job.result()
            checks.append((name, control, result))
            print(f"{name}: control {control} {result}", flush=True)
    write_table(RESULTS, notes, header, rows)
    if args.update:
        write_table(TABLE, notes, header, rows)

    # The table's rules
    problems = [problem for row in chosen for problem in row_problems(row)]
    by_id = {row["id"]: row for row in rows}
    for name, control, result in checks:
        if result != "not equivalent":
            problems.append(f"proof {name} cannot see a difference: its control {control} gave '{result}'")
        elif by_id[control]["result"] != "killed":
            problems.append(f"control {control} of proof {name} is not killed by a test "
                            f"(result '{by_id[control]['result']}')")
    restored = [ident for ident in RESTORED[BLOCK] if ident in by_id]
    if not args.ids:
        for ident in sorted(set(RESTORED[BLOCK]) - set(restored)):
            problems.append(f"restored row {ident} is missing from the table")
        drawn = len(rows) - len(restored)
        if drawn != ROWS_REQUIRED:
            problems.append(f"the table has {drawn} drawn rows, not {ROWS_REQUIRED}")
        waived = [row["id"] for row in rows if row["waiver"]]
        if len(waived) > WAIVERS_ALLOWED:
            problems.append(f"{len(waived)} waivers, more than {WAIVERS_ALLOWED}")
        for name, proof in own_proofs.items():
            for ident in names(proof["rows"]):
                if name not in proof_names(by_id.get(ident, {"proof": ""})):
                    problems.append(f"proof {name} proves {ident}, but the table does not name it there")
    if PROOF_TABLE is None and any(row["proof"] for row in chosen):
        problems.append(f"{PROOFS.relative_to(ROOT)} is missing")

    # Summary
    counts = {}
    for row in chosen:
        counts[outcome(row)] = counts.get(outcome(row), 0) + 1
    chosen_restored = sum(row["id"] in RESTORED[BLOCK] for row in chosen)
    print(f"{BLOCK} mutants: results in {RESULTS.relative_to(ROOT)}, "
          f"{(time.monotonic() - started) / 60:.0f} minutes")
    print(f"{BLOCK} mutants: {'rows':<22}{len(chosen):>3} "
          f"({len(chosen) - chosen_restored} drawn, {chosen_restored} restored)")
    for label in ("killed", "proved equivalent", "survived and waived", "survived and known"):
        print(f"{BLOCK} mutants: {label:<22}{counts.pop(label, 0):>3}")
    for label, count in sorted(counts.items()):
        print(f"{BLOCK} mutants: {label:<22}{count:>3}")
    for problem in problems:
        print(f"{BLOCK} mutants: problem: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
