#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines with shuf and pick their faults
# ============================================================================
"""Draws one-line RTL faults into mutants.tsv.

Lines are drawn once with shuf from a fixed random stream, a quota per unit,
half of them in control logic. Each drawn line gets the first fault of a fixed
operator list that applies to it. Later draws only append rows.
"""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# ============================================================================
# Quotas
# ============================================================================
# (control, data) lines per unit, 15 and 15 in all

QUOTA = {
    "front":  (2, 2),
    "order":  (3, 2),
    "snoop":  (3, 3),
    "read":   (2, 3),
    "fabric": (2, 2),
    "merge":  (1, 1),
    "buffer": (0, 1),
    "csr":    (2, 1),
}

# ============================================================================
# Fault operators, in order of preference
# ============================================================================

OPERATORS = [
    ("eq-to-ne",     re.compile(r"=="), "!="),
    ("ne-to-eq",     re.compile(r"!="), "=="),
    ("and-to-or",    re.compile(r"&&"), "||"),
    ("or-to-and",    re.compile(r"\|\|"), "&&"),
    ("lt-to-le",     re.compile(r"(?<=\s)<(?=\s)"), "<="),
    ("gt-to-ge",     re.compile(r"(?<=\s)>(?=\s)"), ">="),
    ("plus-to-minus", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    ("minus-to-plus", re.compile(r"(?<=\s)-(?=\s)"), "+"),
    ("one-to-zero",  re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one",  re.compile(r"1'b0"), "1'b1"),
    ("drop-not",     re.compile(r"!(?=[\w(])"), ""),
    ("drop-invert",  re.compile(r"~(?=[\w(])"), ""),
    ("bitand-to-or", re.compile(r"(?<=\s)&(?=\s)"), "|"),
    ("bitor-to-and", re.compile(r"(?<=\s)\|(?=\s)"), "&"),
]

CONTROL = re.compile(
    r"\b(if|case)\b|valid|ready|state|pop|push|fire|avail|busy|full|empty|"
    r"grant|head|pend|done|_we\b|_re\b|hit|wake|lock|force|drop|select"
)
SKIP = re.compile(
    r"^\s*(//|`|import|module|endmodule|input|output|localparam|parameter|"
    r"typedef|function|endfunction|logic|wire|assert|cover|\$error)"
    r"|AGL_ASSERT|AGL_COVER|\$display|\$error|\bfor\s*\(|rst_ni"
)


ASSERTION = re.compile(r"AGL_ASSERT|AGL_COVER|\bassert\b|\bcover\b|`ifndef SYNTHESIS")


def design_lines(path):
    """Lines of design logic, leaving out assertion macros and checker blocks."""
    depth = 0
    checker = 0
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//", 1)[0]
        if checker or "`ifndef SYNTHESIS" in code:
            checker += code.count("`ifndef") + code.count("`ifdef") - code.count("`endif")
            continue
        if depth or ASSERTION.search(code):
            depth += code.count("(") - code.count(")")
            if depth < 0:
                depth = 0
            continue
        yield number, text


def candidates(unit):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        for number, text in design_lines(path):
            if SKIP.search(text) or not text.strip() or re.search(r"\|->|\|=>|\$past|\$stable", text):
                continue
            code = text.split("//", 1)[0]
            if not any(pattern.search(code) for _, pattern, _ in OPERATORS):
                continue
            kind = "control" if CONTROL.search(code) else "data"
            rows.append((str(path.relative_to(ROOT)), number, kind, text))
    return rows


def shuf(lines, count):
    """Draw count lines with shuf from a fixed random stream."""
    if count == 0 or not lines:
        return []
    stream = ROOT / "build" / "mutants" / "random_source"
    stream.parent.mkdir(parents=True, exist_ok=True)
    stream.write_bytes(bytes(range(256)) * 4096)
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={stream}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def fault(text):
    code = text.split("//", 1)[0]
    for name, pattern, replacement in OPERATORS:
        match = pattern.search(code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return name, new + text[len(code):]
    return None


def table_row(ident, unit, kind, rows, key):
    """A not-yet-run table row for the drawn line key (file:number)."""
    file, number = key.rsplit(":", 1)
    text = next(t for f, n, _, t in rows if f == file and n == int(number))
    name, new = fault(text)
    return "\t".join([f"M{ident:02d}", unit, kind, file, number, name,
                      text.strip(), new.strip(), "", "not run", ""])


def append(unit, kind):
    """Add one row for a unit and class, drawn from lines not yet in the table."""
    lines = TABLE.read_text().splitlines()
    taken = {(line.split("\t")[3], line.split("\t")[6]) for line in lines[2:]}
    ident = max(int(line.split("\t")[0][1:]) for line in lines[2:]) + 1
    rows = [row for row in candidates(unit) if row[2] == kind and (row[0], row[3].strip()) not in taken]
    key = shuf([f"{file}:{number}" for file, number, _, _ in rows], 1)[0]
    lines.append(table_row(ident, unit, kind, rows, key))
    TABLE.write_text("\n".join(lines) + "\n")
    print(f"appended M{ident:02d} for {unit} {kind}")


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "--append":
        append(sys.argv[2], sys.argv[3])
        return
    if TABLE.exists():
        sys.exit(f"{TABLE.relative_to(ROOT)} exists; later draws only append rows (--append UNIT CLASS)")
    out = ["# Deliberate test bugs. Each row is applied only to a copy of the RTL "
           "under build/mutants, never to the product.",
           "id\tunit\tclass\tfile\tline\toperator\told\tnew\tcatching_test\tresult\twaiver"]
    ident = 0
    for unit, (control, data) in QUOTA.items():
        rows = candidates(unit)
        for kind, count in (("control", control), ("data", data)):
            pool = [f"{file}:{number}" for file, number, k, _ in rows if k == kind]
            for key in shuf(pool, count):
                ident += 1
                out.append(table_row(ident, unit, kind, rows, key))
    TABLE.write_text("\n".join(out) + "\n")
    print(f"drew {ident} mutants into {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
