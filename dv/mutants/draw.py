#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines with shuf and pick their faults
# ============================================================================
"""Draws one-line RTL faults into mutants.tsv.

Lines are drawn once with shuf from a fixed random stream, a quota per unit,
half of them in control logic. Each drawn line gets the first fault of a fixed
operator list that applies to it. Later draws only append rows. The bridge and
the IOMMU (--block iommu) each have a table of their own.
"""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
TABLE_IOMMU = ROOT / "dv" / "mutants" / "mutants_iommu.tsv"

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

# IOMMU units, each a set of files in rtl/iommu, with their quotas
IOMMU_FILES = {
    "txq":    ("agl_mmu_txq.sv", "agl_mmu_txq_*.sv"),
    "tlb":    ("agl_mmu_tlb.sv", "agl_mmu_tlb_*.sv"),
    "walker": ("agl_mmu_walker.sv", "agl_mmu_walk_*.sv"),
    "wcache": ("agl_mmu_wcache.sv", "agl_mmu_wcache_*.sv"),
    "resp":   ("agl_mmu_resp.sv", "agl_mmu_resp_*.sv"),
    "wroute": ("agl_mmu_wroute.sv", "agl_mmu_wroute_*.sv"),
    "csr":    ("agl_mmu_csr.sv", "agl_mmu_csr_*.sv"),
}

QUOTA_IOMMU = {
    "txq":    (3, 2),
    "tlb":    (2, 2),
    "walker": (3, 3),
    "wcache": (1, 2),
    "resp":   (3, 2),
    "wroute": (1, 1),
    "csr":    (2, 3),
}

HEADER = ["id", "unit", "class", "file", "line", "operator", "old", "new",
          "catching_test", "result", "waiver", "proof", "known_issue"]

BLOCKS = {
    "iocb":  (TABLE, QUOTA),
    "iommu": (TABLE_IOMMU, QUOTA_IOMMU),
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


def unit_files(block, unit):
    """Source files of a unit; packages hold no logic to mutate."""
    if block == "iocb":
        return sorted((ROOT / "rtl" / unit).glob("*.sv"))
    found = {path for pattern in IOMMU_FILES[unit] for path in (ROOT / "rtl" / "iommu").glob(pattern)}
    return sorted(path for path in found if not path.name.endswith("_pkg.sv"))


def candidates(block, unit):
    rows = []
    for path in unit_files(block, unit):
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
    values = {"id": f"M{ident:02d}", "unit": unit, "class": kind, "file": file, "line": number,
              "operator": name, "old": text.strip(), "new": new.strip(), "result": "not run"}
    return "\t".join(values.get(column, "") for column in HEADER)


def append(block, unit, kind):
    """Add one row for a unit and class, drawn from lines not yet in the table."""
    table = BLOCKS[block][0]
    lines = table.read_text().splitlines()
    entries = [line.split("\t") for line in lines if line.strip() and not line.startswith(("#", "id\t"))]
    if lines and not any(line.split("\t") == HEADER for line in lines):
        sys.exit(f"{table.relative_to(ROOT)} has another header than {' '.join(HEADER)}")
    taken = {(entry[3], entry[6]) for entry in entries}
    ident = max(int(entry[0][1:]) for entry in entries) + 1
    rows = [row for row in candidates(block, unit) if row[2] == kind and (row[0], row[3].strip()) not in taken]
    key = shuf([f"{file}:{number}" for file, number, _, _ in rows], 1)[0]
    lines.append(table_row(ident, unit, kind, rows, key))
    table.write_text("\n".join(lines) + "\n")
    print(f"appended M{ident:02d} for {unit} {kind}")


def main():
    args = sys.argv[1:]
    block = "iocb"
    if args[:1] == ["--block"]:
        block, args = args[1], args[2:]
    table, quota = BLOCKS[block]
    if len(args) == 3 and args[0] == "--append":
        append(block, args[1], args[2])
        return
    if table.exists():
        sys.exit(f"{table.relative_to(ROOT)} exists; later draws only append rows (--append UNIT CLASS)")
    out = ["# Deliberate test bugs. Each row is applied only to a copy of the RTL "
           "under build/mutants, never to the product.",
           "\t".join(HEADER)]
    ident = 0
    for unit, (control, data) in quota.items():
        rows = candidates(block, unit)
        for kind, count in (("control", control), ("data", data)):
            pool = [f"{file}:{number}" for file, number, k, _ in rows if k == kind]
            for key in shuf(pool, count):
                ident += 1
                out.append(table_row(ident, unit, kind, rows, key))
    table.write_text("\n".join(out) + "\n")
    print(f"drew {ident} mutants into {table.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
