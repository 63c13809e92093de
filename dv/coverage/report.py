#!/usr/bin/env python3
# ============================================================================
# report.py : merge coverage data and check it against the goals
# ============================================================================

import argparse
import fnmatch
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COVERAGE_DIR = Path(__file__).resolve().parent
EXCLUSIONS = COVERAGE_DIR / "exclusions.tsv"
COVER_POINTS = COVERAGE_DIR / "cover_points.tsv"

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0


def table(path):
    """Rows of a tab-separated file, without comments and the header."""
    rows = [line.split("\t") for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")]
    return rows[1:]


def rtl_file(name):
    """Path relative to the tree for RTL sources, None for anything else."""
    parts = Path(name).parts
    if "rtl" not in parts:
        return None
    return "/".join(parts[len(parts) - 1 - parts[::-1].index("rtl"):])


def unit_of(path):
    return path.split("/")[1]


# ============================================================================
# Readers
# ============================================================================

def read_points(path):
    """(fields, count) for every point of a Verilator coverage data file."""
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        fields = {}
        for item in body.split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        yield fields, int(count)


def point_lines(fields):
    """Source lines of a point: its own line and its statement span."""
    numbers = {int(fields["l"])}
    for span in fields.get("S", "").split(","):
        first, _, last = span.partition("-")
        if first.isdigit():
            numbers |= set(range(int(first), int(last or first) + 1))
    return numbers


def excluded_lines(path, text):
    """Lines of a file whose text matches; a conditional line takes its whole block."""
    source = (ROOT / path).read_text().splitlines()
    found = set()
    index = 0
    while index < len(source):
        if source[index].strip() != text:
            index += 1
            continue
        first = index
        if text.startswith(("`ifdef", "`ifndef")):
            depth = 0
            while index < len(source):
                word = source[index].strip()
                depth += word.startswith(("`ifdef", "`ifndef")) - word.startswith("`endif")
                if depth == 0:
                    break
                index += 1
        found |= set(range(first + 1, index + 2))
        index += 1
    return found


# ============================================================================
# Report
# ============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("runs", nargs="*")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    problems = []

    data = sorted(str(path) for run in args.runs if Path(run).is_dir()
                  for path in Path(run).glob("*/coverage.dat"))
    if not data:
        sys.exit("coverage: no coverage data found; the test run writes it")
    print(f"coverage: merging {len(data)} runs")

    # Merge with the standard tool, and keep an lcov copy for viewers
    merged, info = out / "merged.dat", out / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)

    # A line is hit when any point spanning it is hit, in any instance
    lines = {}
    branches = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in read_points(merged):
        path = rtl_file(fields.get("f", ""))
        kind = fields.get("t")
        if kind == "user":
            module = fields.get("page", "").split("/")[-1].split("__")[0]
            covers[f"{module}.{fields.get('o')}"] += count
            continue
        if not path or kind not in ("line", "branch"):
            continue
        for number in point_lines(fields):
            lines[(path, number)] = max(lines.get((path, number), 0), count)
        if kind == "branch":
            # Instances of one source line count as one branch
            branches[(path, int(fields["l"]), fields.get("n"), fields.get("o"))] += count
    if not lines or not branches:
        sys.exit("coverage: the merged data holds no RTL lines or branches")

    # Exclusions, each matched by its exact source text
    excluded = set()
    files = sorted({key[0] for key in lines})
    for row in table(EXCLUSIONS):
        if len(row) != 3 or not row[2].strip():
            problems.append(f"exclusion without a reason: {row}")
            continue
        pattern, text, _ = row
        hits = {(path, number) for path in files if fnmatch.fnmatch(path, pattern)
                for number in excluded_lines(path, text.strip())} & set(lines)
        if not hits:
            problems.append(f"exclusion matches no measured line: {pattern}: {text}")
        excluded |= hits
    lines = {key: count for key, count in lines.items() if key not in excluded}
    branches = {key: count for key, count in branches.items() if key[:2] not in excluded}

    # Line and branch figures per unit
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        for name in (unit_of(path), "total"):
            totals[name][0] += count > 0
            totals[name][1] += 1
    for (path, *_), count in branches.items():
        for name in (unit_of(path), "total"):
            totals[name][2] += count > 0
            totals[name][3] += 1
    report = [f"{'unit':<8} {'lines':>16} {'branches':>16}"]
    for name in sorted(totals, key=lambda item: (item == "total", item)):
        hit, total, branch_hit, branch_total = totals[name]
        report.append(f"{name:<8} {hit:>5}/{total:<5} {100 * hit / total:5.1f}% "
                      f"{branch_hit:>5}/{branch_total:<5} {100 * branch_hit / max(branch_total, 1):5.1f}%")
    line_figure = 100 * totals["total"][0] / totals["total"][1]
    branch_figure = 100 * totals["total"][2] / totals["total"][3]
    if line_figure < LINE_GOAL:
        problems.append(f"line coverage {line_figure:.1f}% is below {LINE_GOAL:.0f}%")
    if branch_figure < BRANCH_GOAL:
        problems.append(f"branch coverage {branch_figure:.1f}% is below {BRANCH_GOAL:.0f}%")

    # Holes: runs of unhit lines, largest first
    missed = sorted(key for key, count in lines.items() if count == 0)
    for key, count in branches.items():
        if count == 0 and (key[0], key[1]) not in missed:
            missed.append((key[0], key[1]))
    missed.sort()
    holes = []
    for path, number in missed:
        if holes and holes[-1][0] == path and number - holes[-1][2] <= 2:
            holes[-1][2] = number
        else:
            holes.append([path, number, number])
    holes.sort(key=lambda hole: (hole[1] - hole[2], hole[0], hole[1]))
    hole_text = [f"{path}:{first}-{last}" if first != last else f"{path}:{first}"
                 for path, first, last in holes]
    (out / "holes.txt").write_text("\n".join(hole_text) + "\n")

    # Cover points of the test plan
    cover_report = []
    for row in table(COVER_POINTS):
        case, name = row[0], row[1]
        count = covers.get(name)
        if count is None:
            problems.append(f"cover point {name} ({case}) is not in the coverage data")
            cover_report.append(f"  {name:<48} missing  {case}")
        else:
            if count == 0:
                problems.append(f"cover point {name} ({case}) is not hit")
            cover_report.append(f"  {name:<48} {count:>8} {case}")
    other = [f"  {name:<48} {count:>8}" for name, count in sorted(covers.items())
             if name not in {row[1] for row in table(COVER_POINTS)}]

    text = "\n".join(
        report
        + ["", f"excluded lines: {len(excluded)} (dv/coverage/exclusions.tsv)",
           "", "test plan cover points:"] + cover_report
        + ["", "other cover properties:"] + other
        + ["", f"largest holes ({len(holes)} in all, every one in {out / 'holes.txt'}):"]
        + [f"  {hole}" for hole in hole_text[:20]])
    (out / "summary.txt").write_text(text + "\n")
    print(text)
    if problems:
        print("\n".join(f"coverage: {problem}" for problem in problems))
        sys.exit(1)
    print("coverage: goals met")


if __name__ == "__main__":
    main()
