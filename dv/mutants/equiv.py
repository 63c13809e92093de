#!/usr/bin/env python3
# ============================================================================
# equiv.py : sequential equivalence proof of a mutant row from reset
# ============================================================================

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

PROOFS  = Path(__file__).resolve().parent / "equiv"
INCLUDE = "rtl/include"

# Wall-clock limit of one proof; reaching it gives no verdict
PROOF_LIMIT_S = 1800

EXIT_EQUIVALENT = 0
EXIT_DIFFERENT  = 1
EXIT_UNDECIDED  = 2


# ============================================================================
# Table of proofs
# ============================================================================

def read_row(proofs, name):
    lines = [line for line in (proofs / "proofs.tsv").read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    for line in lines[1:]:
        values = line.split("\t")
        row = dict(zip(header, values + [""] * (len(header) - len(values))))
        if row["proof"] == name:
            return row
    raise ValueError(f"no proof {name} in {proofs / 'proofs.tsv'}")


# ============================================================================
# Job
# ============================================================================

def rename_module(text, module):
    """Rename the module on its header line only, so that it can sit beside the original."""
    header = re.compile(rf"^(\s*module\s+){re.escape(module)}\b", re.MULTILINE)
    renamed, count = header.subn(rf"\g<1>{module}_mut", text)
    if count != 1:
        raise ValueError(f"{count} header lines for module {module}")
    return renamed


def write_job(row, gold, gate, proofs, work):
    inputs = work / "input"
    shutil.rmtree(inputs, ignore_errors=True)
    inputs.mkdir(parents=True)

    # Sources in read order
    files = {path.name: path for path in sorted((gold / INCLUDE).glob("*.svh"))}
    order = []
    for relative in row["files"].split() + [row["file"]]:
        path = gold / relative
        files[path.name] = path
        order.append(path.name)
    mutant = inputs / f"{row['module']}_mut.sv"
    mutant.write_text(rename_module((gate / row["file"]).read_text(), row["module"]))
    miter = proofs / row["miter"]
    for path in (mutant, miter):
        files[path.name] = path
        order.append(path.name)
    for path in files.values():
        if not path.is_file():
            raise FileNotFoundError(f"missing {path}")

    # Job file
    top = Path(row["miter"]).stem
    params = "".join(f" -G {param}" for param in row["params"].split())
    job = work / f"{row['proof']}.sby"
    job.write_text("\n".join([
        "[options]",
        "mode prove",
    ] + ([f"depth {row['depth']}"] if row.get("depth") else []) + [
        "",
        "[engines]",
        row["engine"],
        "",
        "[script]",
        f"read_slang -D AGL_NO_ASSERT -I . {' '.join(order)} --top {top}{params}",
        "prep -auto-top",
        "async2sync",
        "",
        "[files]",
    ] + [f"{name} {path.resolve()}" for name, path in files.items()]) + "\n")
    return job


def run_job(job, limit):
    """PASS, FAIL, or the reason that sby gave no verdict."""
    with job.with_suffix(".log").open("w") as log:
        process = subprocess.Popen(["sby", "-f", job.name], cwd=job.parent, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"TIMEOUT ({limit} s)"

    status = job.with_suffix("") / "status"
    if not status.exists():
        return f"ERROR (no status, sby exit {code})"
    words = status.read_text().split()
    verdict = words[0] if words else "EMPTY"

    # sby exits 0 on PASS and 2 on FAIL, anything else is suspect
    if (verdict, code) not in (("PASS", 0), ("FAIL", 2)):
        return f"{verdict} (sby exit {code})"
    return verdict


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--proof", required=True)
    parser.add_argument("--gold", required=True, type=Path, help="tree with the original RTL")
    parser.add_argument("--gate", required=True, type=Path, help="tree with the mutated file")
    parser.add_argument("--work", required=True, type=Path)
    parser.add_argument("--proofs", type=Path, default=PROOFS, help="folder of proofs.tsv and the miters")
    parser.add_argument("--limit", type=int, default=PROOF_LIMIT_S, help="wall-clock seconds")
    args = parser.parse_args()

    start = time.monotonic()
    work = args.work.resolve() / args.proof
    try:
        proofs = args.proofs.resolve()
        row = read_row(proofs, args.proof)
        work.mkdir(parents=True, exist_ok=True)
        job = write_job(row, args.gold.resolve(), args.gate.resolve(), proofs, work)
        verdict = run_job(job, args.limit)
    except (OSError, ValueError, KeyError, IndexError) as error:
        verdict = f"ERROR ({error})"
    seconds = time.monotonic() - start

    print(f"{args.proof}\t{verdict}\t{seconds:.1f}", flush=True)
    if verdict == "PASS":
        sys.exit(EXIT_EQUIVALENT)
    if verdict == "FAIL":
        sys.exit(EXIT_DIFFERENT)
    sys.exit(EXIT_UNDECIDED)


if __name__ == "__main__":
    main()
