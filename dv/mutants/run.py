#!/usr/bin/env python3
# ============================================================================
# run.py : apply each drawn mutant to a copy and run its tests
# ============================================================================
"""Runs the rows of mutants.tsv.

Each mutant is applied to a copy of rtl/, dv/ and sw/ under build/mutants/,
then the unit's tests run there in order until one fails. A failing test,
including a cycle-watchdog failure, kills the mutant. A copy that does not
build leaves the table, as does a row whose line is gone.
"""

import argparse
import concurrent.futures
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"

# One revision for the baseline and every mutant of a run
REVISION = subprocess.run(["git", "rev-parse", "HEAD"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout.strip()

# ============================================================================
# Tests per unit, cheapest first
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


def read_table():
    lines = TABLE.read_text().splitlines()
    notes = [line for line in lines if line.startswith("#")]
    lines = [line for line in lines if not line.startswith("#")]
    header = lines[0].split("\t")
    return notes, header, [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def write_table(notes, header, rows):
    out = notes + ["\t".join(header)] + ["\t".join(row[key] for key in header) for row in rows]
    TABLE.write_text("\n".join(out) + "\n")


def apply(row, copy):
    path = copy / row["file"]
    text = path.read_text().splitlines()
    number = int(row["line"]) - 1
    # The line may have moved since the draw; look nearby for its text
    for offset in sorted(range(-200, 201), key=abs):
        index = number + offset
        if 0 <= index < len(text) and text[index].strip() == row["old"]:
            indent = text[index][:len(text[index]) - len(text[index].lstrip())]
            text[index] = indent + row["new"]
            path.write_text("\n".join(text) + "\n")
            return True
    return False


def fresh_copy(name):
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    # The committed tree, so that work in progress never leaks into a run
    archive = subprocess.run(["git", "archive", REVISION, "rtl", "dv", "sw"], cwd=ROOT,
                             capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(copy)], input=archive.stdout, check=True)
    return copy


def environment(copy):
    return {"AGL_ROOT": str(copy),
            "PATH": str(Path(sys.executable).parent) + ":/usr/local/bin:/usr/bin:/bin"}


def baseline(selections):
    """Every selection must pass on the unmutated tree, or no kill means anything."""
    copy = fresh_copy("baseline")
    for selection in selections:
        result = subprocess.run(f"{sys.executable} -m pytest -q {selection}", shell=True,
                                cwd=copy, env=environment(copy), capture_output=True, text=True)
        (copy / "baseline.log").open("a").write(result.stdout + result.stderr)
        print(f"baseline {selection}: {'pass' if result.returncode == 0 else 'FAIL'}", flush=True)
        if result.returncode != 0:
            sys.exit(f"baseline fails for {selection}, see {copy / 'baseline.log'}")


def run_one(row):
    copy = fresh_copy(row["id"])
    if not apply(row, copy):
        return row["id"], "line gone", ""
    env = environment(copy)
    lint = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-f", "rtl/agl_iocb.f", "--top-module", "agl_iocb"],
        cwd=copy, env=env, capture_output=True, text=True)
    if lint.returncode != 0:
        return row["id"], "build error", ""
    for selection in UNIT_TESTS[row["unit"]]:
        command = f"{sys.executable} -m pytest -q -x {selection}"
        result = subprocess.run(command, shell=True, cwd=copy, env=env,
                                capture_output=True, text=True)
        log = result.stdout + result.stderr
        (copy / "mutant.log").open("a").write(log)
        if result.returncode != 0:
            failed = [line for line in log.splitlines() if line.startswith("FAILED")]
            name = failed[0].split(" ")[1] if failed else selection
            return row["id"], "killed", name
    return row["id"], "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    notes, header, rows = read_table()
    chosen = [row for row in rows if not args.ids or row["id"] in args.ids]
    baseline(sorted({selection for row in chosen for selection in UNIT_TESTS[row["unit"]]}))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for ident, result, test in pool.map(run_one, chosen):
            for row in rows:
                if row["id"] == ident:
                    row["result"] = result
                    row["catching_test"] = test
            print(f"{ident}: {result} {test}", flush=True)
    write_table(notes, header, rows)
    survivors = [row["id"] for row in rows if row["result"] == "survived"]
    print(f"{len(survivors)} survivors: {' '.join(survivors)}")


if __name__ == "__main__":
    main()
