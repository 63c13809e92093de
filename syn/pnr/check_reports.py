#!/usr/bin/env python3
# ============================================================================
# check_reports.py : pass or fail one routed unit
# ============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def fail(message):
    print(f"pnr check: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text(errors="replace")


def number(text, pattern, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        fail(f"no {what} line in the report")
    return match.group(1)


def main():
    if len(sys.argv) != 3:
        fail("usage: check_reports.py WORK_HOME UNIT")
    work, unit = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"

    figures = read(logs / "agl_pnr_report.log")
    cells = int(number(figures, r"^cells (\d+)$", "cell count"))
    macros = int(number(figures, r"^macros (\d+)$", "macro count"))
    unrouted = int(number(figures, r"^unrouted nets (\d+)$", "unrouted net"))
    parasitics = number(figures, r"^parasitics (\S+)$", "parasitics")

    # Detailed-route violations. The router logs a count after every pass,
    # and its report lists what is left (the report may be absent when the
    # last pass is clean).
    route_log = read(logs / "5_2_route.log")
    if "Complete detail routing" not in route_log:
        fail("the detailed-route log does not end its routing")
    counts = re.findall(r"Number of violations\s*=\s*(\d+)", route_log)
    if not counts:
        fail("no violation count in the detailed-route log")
    logged = int(counts[-1])
    drc_report = reports / "5_route_drc.rpt"
    drc = 0
    if drc_report.is_file():
        drc = len(re.findall(r"^\s*violation type", read(drc_report), re.MULTILINE | re.IGNORECASE))

    timing = {}
    for corner in CORNERS:
        for check in CHECKS:
            line = rf"^timing {corner} {check} wns (-?[\d.]+) tns (-?[\d.]+) failing (\d+) endpoints (\d+)$"
            match = re.search(line, figures, re.MULTILINE)
            if not match:
                fail(f"no {check} timing at corner {corner} in the report")
            timing[corner, check] = (float(match.group(1)), float(match.group(2)), int(match.group(3)))

    elapsed = 0.0
    for log in sorted(logs.glob("[1-6]_*.log")):
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", log.read_text(errors="replace"))
        if match:
            hours = int(match.group(1) or 0)
            elapsed += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))

    print(f"unit {unit}: {cells} cells ({macros} macros), unrouted nets {unrouted}, "
          f"DRC {drc} (router log {logged}), parasitics {parasitics}, flow time {elapsed / 60:.0f} min")
    for (corner, check), (wns, tns, failing) in timing.items():
        print(f"  {corner} {check:5s} WNS {wns:9.1f} ps  TNS {tns:11.1f} ps  failing endpoints {failing}")

    problems = []
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")
    if drc or logged:
        problems.append(f"{max(drc, logged)} DRC violations")
    # The report rounds slack to 0.1 ps, so a slack just below zero prints
    # as -0.0 and only the failing endpoint count shows it
    for (corner, check), (wns, _, failing) in timing.items():
        if wns < 0 or failing or str(wns).startswith("-"):
            problems.append(f"negative {check} slack at {corner}")
    if problems:
        fail(f"{unit} fails: " + ", ".join(problems))
    print(f"pnr check: {unit} passes")


if __name__ == "__main__":
    main()
