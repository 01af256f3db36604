#!/usr/bin/env python3
# =============================================================================
# table.py : cells, area and slack of synthesis runs
# =============================================================================

import re
import sys
from pathlib import Path


def field(path, pattern):
    """First match of pattern in path, or exit naming what is missing."""
    if not path.is_file():
        sys.exit(f"table.py: {path} is missing")
    match = re.search(pattern, path.read_text(), re.M)
    if not match:
        sys.exit(f"table.py: no '{pattern}' in {path}")
    return match.group(1)


def slack(value):
    return f"{'no path':>8s}" if value == float("inf") else f"{value:+8.1f}"


def synthesis(run, boxes=()):
    """Cells, area, peak memory and time of one Yosys run, without the boxes."""
    stat = run / "stat.txt"
    cells = int(field(stat, r"^\s+(\d+)\s+\S+\s+cells$"))
    for box in boxes:
        match = re.search(rf"^\s+(\d+)\s+-\s+{box}$", stat.read_text(), re.M)
        cells -= int(match.group(1)) if match else 0
    return {
        "cells": cells,
        "area": float(field(stat, r"Chip area for module \S+: ([\d.]+)")),
        "peak": int(field(run / "usage.txt", r"^(\d+) kB peak")),
        "seconds": float(field(run / "usage.txt", r"kB peak, ([\d.]+) s$")),
    }


def row(run):
    config = field(run / "config.txt", r"^(.*)$").split(maxsplit=1)
    entry = {
        "unit": config[0],
        "params": config[1] if len(config) > 1 else "full size",
        "boxes": "own logic" if run.name.endswith("_own") else "",
        # INF where no path is constrained, as in the top level's own logic
        "slack": float(field(run / "wns.txt", r"worst slack max (-?[\d.]+|INF)")),
        "tns": float(field(run / "wns.txt", r"tns max (-?[\d.]+)")),
    }

    # A linked top level adds up its runs, and its peak and time are the timer's
    if (run / "runs.txt").is_file():
        runs = [row(Path(path)) for path in field(run / "runs.txt", r"(?s)^(.*)$").split()]
        entry["boxes"] = f"{len(runs) - 1} units linked"
        entry.update({key: sum(part[key] for part in runs) for key in ("cells", "area")})
        entry["peak"] = int(field(run / "sta_usage.txt", r"^(\d+) kB peak"))
        entry["seconds"] = float(field(run / "sta_usage.txt", r"kB peak, ([\d.]+) s$"))

    # A split unit adds up its modules, and its peak is the largest run
    elif (run / "parts.txt").is_file():
        parts = field(run / "parts.txt", r"(?s)^(.*)$").split()
        runs = [synthesis(run / part, parts) for part in parts]
        entry["boxes"] = f"{len(parts)} modules"
        entry.update({key: sum(part[key] for part in runs)
                      for key in ("cells", "area", "seconds")})
        entry["peak"] = max(part["peak"] for part in runs)
    else:
        entry.update(synthesis(run))
    return entry


def main():
    runs = [Path(arg) for arg in sys.argv[1:]]
    if not runs:
        sys.exit("table.py: no synthesis runs given")
    rows = [row(run) for run in runs]

    # Peak memory in GB and wall time in minutes
    header = f"{'Unit':10s} {'Configuration':22s} {'Cells':>10s} {'Area um2':>10s} " \
             f"{'WNS ps':>8s} {'TNS ps':>8s} {'GB':>5s} {'min':>5s}"
    print(header)
    print("-" * len(header))
    for entry in rows:
        config = " ".join(filter(None, (entry["params"], entry["boxes"])))
        print(f"{entry['unit']:10s} {config:22s} {entry['cells']:10,d} {entry['area']:10,.0f} "
              f"{slack(entry['slack'])} {entry['tns']:8.1f} {entry['peak'] / 2**20:5.1f} "
              f"{entry['seconds'] / 60:5.1f}")
    print("-" * len(header))
    # Runs overlap (a unit and the flattened top level), so no totals
    print(f"{'Worst slack':33s} {'':10s} {'':10s} {slack(min(e['slack'] for e in rows))}")
    if min(entry["slack"] for entry in rows) < 0:
        sys.exit("table.py: negative slack")


if __name__ == "__main__":
    main()
