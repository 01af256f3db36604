#!/usr/bin/env python3
# =============================================================================
# report.py : layout figures of one unit from the flow's reports
# =============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SIDES = ("input", "output")


def fail(message):
    sys.exit(f"report.py: {message}")


def metric(path, key):
    if not path.is_file():
        fail(f"{path} is missing")
    values = json.loads(path.read_text())
    if key not in values:
        fail(f"no {key} in {path}")
    return values[key]


def corner_report(path):
    """Nets and slack lines written by corners.tcl at the end of the flow."""
    if not path.is_file():
        fail(f"{path} is missing")
    text = path.read_text()
    match = re.search(r"^stage (\S+) parasitics (\S+)$", text, re.M)
    if not match or match.groups() != ("6_final", "spef"):
        fail(f"{path} is not from the routed design with extracted parasitics")
    match = re.search(r"^nets (\d+) routed (\d+)$", text, re.M)
    if not match:
        fail(f"no net count in {path}")
    nets, routed = map(int, match.groups())
    slack = {}
    for corner in CORNERS:
        for check in CHECKS:
            match = re.search(rf"^corner {corner} {check} (-?[\d.]+) endpoint (\S+)$",
                              text, re.M)
            if not match:
                fail(f"no {check} slack at corner {corner} in {path}")
            slack[corner, check] = (float(match.group(1)), match.group(2))
    ports = {}
    for corner in CORNERS:
        for side in SIDES:
            match = re.search(rf"^corner {corner} {side} hold (none|-?[\d.]+)(?: endpoint (\S+))?$",
                              text, re.M)
            if not match:
                fail(f"no {side} port hold slack at corner {corner} in {path}")
            ports[corner, side] = match.groups()
    return nets, routed, slack, ports


def main():
    if len(sys.argv) != 3:
        fail("usage: report.py WORK_HOME DESIGN_NICKNAME")
    work, name = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / name / "base"
    reports = work / "reports" / "asap7" / name / "base"

    nets, routed, slack, ports = corner_report(reports / "6_corners.rpt")
    drc = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    cells = int(metric(logs / "6_report.json", "finish__design__instance__count__stdcell"))
    area = float(metric(logs / "6_report.json", "finish__design__instance__area__stdcell"))

    misses = []
    print(f"{name}")
    print(f"  routed nets      {routed:,d} of {nets:,d}")
    if routed != nets:
        misses.append("unrouted nets")
    print(f"  router DRC       {drc}")
    if drc:
        misses.append("router DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            value, endpoint = slack[corner, check]
            print(f"  {check:5s} {corner}         {value:+9.1f} ps  {endpoint}")
            if value < 0:
                misses.append(f"negative {check} slack at {corner}")
    # Port hold against each corner's own neighbour figures, for information;
    # the checks above hold the ports to the bound of both corners
    for corner in CORNERS:
        for side in SIDES:
            value, endpoint = ports[corner, side]
            figure = "none" if value == "none" else f"{float(value):+9.1f} ps  {endpoint}"
            print(f"  {side:6s} {corner} own   {figure}")
    print(f"  cells            {cells:,d}")
    print(f"  area             {area:,.1f} um2")
    if misses:
        fail(f"{name}: {', '.join(misses)}")


if __name__ == "__main__":
    main()
