#!/usr/bin/env python3
"""Pass or fail one layout run from the metrics of the flow's route and final report."""
import json
import sys
from pathlib import Path


def metric(path, key):
    if not path.is_file():
        sys.exit(f"FAIL  {path} is missing")
    data = json.loads(path.read_text())
    if key not in data:
        sys.exit(f"FAIL  {key} is not in {path}")
    return float(data[key])


logs = Path(sys.argv[1])
drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
setup = metric(logs / "6_report.json", "finish__timing__setup__ws")
hold = metric(logs / "6_report.json", "finish__timing__hold__ws")
print(f"router DRC violations {drc:.0f}, worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
if drc > 0 or setup < 0 or hold < 0:
    sys.exit("FAIL  the layout misses a sign-off criterion")
print("layout meets routing and timing at both corners")
