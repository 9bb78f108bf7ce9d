#!/usr/bin/env python3
"""Pass or fail one layout run from its router metrics and the sign-off figures of syn/signoff.tcl.

Usage: bly_pnr_check.py LOG_DIR REPORT_DIR
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")


def metric(path, key):
    if not path.is_file():
        sys.exit(f"FAIL  {path} is missing")
    data = json.loads(path.read_text())
    if key not in data:
        sys.exit(f"FAIL  {key} is not in {path}")
    try:
        return float(data[key])
    except (TypeError, ValueError):
        sys.exit(f"FAIL  {key} in {path} is not a number: {data[key]}")


def signoff(path):
    if not path.is_file():
        sys.exit(f"FAIL  {path} is missing")
    figures = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\S+) (\S+) (-?[0-9]+(?:\.[0-9]+)?|none)", line.strip())
        if not match:
            sys.exit(f"FAIL  unparsed line in {path}: {line}")
        if (match[1], match[2]) in figures:
            sys.exit(f"FAIL  {match[1]} {match[2]} is given twice in {path}")
        figures[(match[1], match[2])] = match[3]
    return figures


if len(sys.argv) != 3:
    sys.exit(__doc__)
logs = Path(sys.argv[1])
reports = Path(sys.argv[2])
missed = []

# CELLS
cells = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
macros = metric(logs / "6_report.json", "finish__design__instance__count__macros")
print(f"standard cells {cells:.0f}, macros {macros:.0f}")

# ROUTING
figures = signoff(reports / "6_signoff.txt")
drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
unrouted = figures.get(("unrouted", "nets"))
if unrouted is None:
    sys.exit("FAIL  no count of unrouted nets")
print(f"router DRC violations {drc:.0f}, unrouted nets {unrouted}")
if drc > 0:
    missed.append(f"router DRC violations {drc:.0f}")
if unrouted != "0":
    missed.append(f"unrouted nets {unrouted}")

# TIMING
endpoints = figures.get(("recovery", "endpoints"))
if endpoints is None:
    sys.exit("FAIL  no count of recovery endpoints")
print(f"recovery and removal checks at {endpoints} clear pins")
for corner in CORNERS:
    for check in CHECKS:
        value = figures.get((corner, check))
        if value is None:
            sys.exit(f"FAIL  no {check} figure at {corner}")
        # A corner without recovery checks is legal only in a design without clear pins.
        if value == "none":
            if check in ("setup", "hold") or endpoints != "0":
                sys.exit(f"FAIL  no {check} path at {corner}")
            print(f"{corner} {check}: no check")
            continue
        print(f"{corner} worst {check} slack {float(value):.1f} ps")
        # A slack rounded to -0.0 is still negative.
        if value.startswith("-"):
            missed.append(f"{corner} {check} slack {value} ps")

# VERDICT
# A miss is printed only once every figure has been read, so that a known issue naming it never
# excuses a figure that is missing.
if missed:
    for item in missed:
        print(f"MISSED {item}")
    sys.exit("FAIL  the layout misses a sign-off criterion")
print("layout meets routing and timing at both corners")
