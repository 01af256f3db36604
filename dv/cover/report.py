#!/usr/bin/env python3
# =============================================================================
# report.py : merge coverage, apply exclusions, check targets
# =============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
COVER = ROOT / "dv" / "cover"
EXCLUSIONS = COVER / "exclusions.tsv"
TARGET = 90.0
KINDS = ("line", "branch", "both", "function")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
def case_dirs(build):
    """Every test case run on a coverage build, by its results file."""
    return sorted(path.parent for path in (build / "sim-cov").glob("*/run/*/*/results.xml"))


def read_exclusions():
    rows = []
    lines = EXCLUSIONS.read_text().splitlines()
    header = lines[0].split("\t")
    if header != ["file", "kind", "text", "reason"]:
        raise ReportError(f"{EXCLUSIONS.name}: unexpected header {header}")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or fields[1] not in KINDS or not fields[3].strip():
            raise ReportError(f"{EXCLUSIONS.name}:{number}: needs file, kind, text and a reason")
        rows.append(dict(zip(header, fields), number=number))
    return rows


def parse_info(path):
    """{file: ({line: count}, {(line, block, branch): count})} of an lcov file."""
    files = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        tag, _, value = line.partition(":")
        if line == "end_of_record":
            current = None
        elif tag == "SF":
            current = files.setdefault(os.path.realpath(value), ({}, {}))
        elif tag == "DA" and current is not None:
            line_no, count = value.split(",")[:2]
            current[0][int(line_no)] = current[0].get(int(line_no), 0) + int(count)
        elif tag == "BRDA" and current is not None:
            line_no, block, branch, count = value.split(",")
            key = (int(line_no), block, branch)
            hits = 0 if count == "-" else int(count)
            current[1][key] = current[1].get(key, 0) + hits
        elif tag in ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH") or not line:
            pass
        else:
            raise ReportError(f"{path.name}:{number}: unparsed line {line!r}")
    return files


def parse_points(path):
    """[(name, file, line, count)] of the user cover points of a coverage file."""
    points = []
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path.name}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], start=2):
        if not line.startswith("C '"):
            raise ReportError(f"{path.name}:{number}: unparsed line")
        body, _, count = line[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
        if fields.get("t") == "user":
            points.append((fields["o"], fields["f"], int(fields["l"]), int(count)))
    return points


# -----------------------------------------------------------------------------
# Line and branch figures
# -----------------------------------------------------------------------------
def apply_exclusions(files, exclusions):
    """Drop excluded points; returns the number of points each row removed."""
    removed = defaultdict(int)
    for row in exclusions:
        path = os.path.realpath(ROOT / row["file"])
        if path not in files:
            continue
        lines = Path(path).read_text().splitlines()
        numbers = {index + 1 for index, text in enumerate(lines) if text.strip() == row["text"].strip()}
        if row["kind"] == "function":
            # the whole body, from the header to its endfunction
            for start in sorted(numbers):
                end = start
                while end < len(lines) and not lines[end - 1].strip().startswith("endfunction"):
                    end += 1
                numbers = numbers | set(range(start, end + 1))
        line_hits, branch_hits = files[path]
        if row["kind"] in ("line", "both", "function"):
            for number in numbers & set(line_hits):
                del line_hits[number]
                removed[row["number"]] += 1
        if row["kind"] in ("branch", "both", "function"):
            for key in [key for key in branch_hits if key[0] in numbers]:
                del branch_hits[key]
                removed[row["number"]] += 1
    return removed


def figures(files):
    table = []
    for path in sorted(files):
        line_hits, branch_hits = files[path]
        table.append((
            os.path.relpath(path, ROOT),
            sum(count > 0 for count in line_hits.values()), len(line_hits),
            sum(count > 0 for count in branch_hits.values()), len(branch_hits),
        ))
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def known_misses():
    """Cover points named in the README's known-issues list as `cover:NAME`."""
    text = (ROOT / "README.md").read_text()
    match = re.search(r"^## Known issues\n(.*?)(^## |\Z)", text, re.S | re.M)
    if not match:
        return set()
    return set(re.findall(r"`cover:(\w+)`", match.group(1)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.environ.get("NT_BUILD", str(ROOT / "build")))
    args = parser.parse_args()
    build = Path(args.build).resolve()
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    problems = []

    # Every case must leave its coverage file
    cases = case_dirs(build)
    if not cases:
        raise ReportError(f"no test results under {build / 'sim-cov'}; run make test first")
    data = []
    for case in cases:
        if (case / "coverage.dat").is_file():
            data.append(case / "coverage.dat")
        else:
            problems.append(f"no coverage file from {case.relative_to(build)}")
    if not data:
        raise ReportError("no coverage files")

    merged = out / "merged.dat"
    info = out / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in data],
                   check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)
    shutil.rmtree(out / "annotated", ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)

    # Line and branch coverage of rtl/ only
    files = {path: hits for path, hits in parse_info(info).items()
             if Path(path).is_relative_to(os.path.realpath(RTL))}
    if not files:
        raise ReportError("no rtl/ file in the coverage data")
    exclusions = read_exclusions()
    removed = apply_exclusions(files, exclusions)
    for row in exclusions:
        if not removed.get(row["number"]):
            problems.append(f"exclusion on line {row['number']} matches no point: {row['file']} {row['text']!r}")

    table = figures(files)
    lines_hit = sum(row[1] for row in table)
    lines_all = sum(row[2] for row in table)
    branches_hit = sum(row[3] for row in table)
    branches_all = sum(row[4] for row in table)
    report = [f"{'file':32s} {'lines':>13s} {'branches':>13s}"]
    for name, lh, la, bh, ba in table:
        report.append(f"{name:32s} {lh:5d}/{la:<5d} {percent(lh, la):5.1f}% {bh:5d}/{ba:<5d} {percent(bh, ba):5.1f}%")
    line_pct = percent(lines_hit, lines_all)
    branch_pct = percent(branches_hit, branches_all)
    report.append(f"{'total':32s} {lines_hit:5d}/{lines_all:<5d} {line_pct:5.1f}% "
                  f"{branches_hit:5d}/{branches_all:<5d} {branch_pct:5.1f}%")
    report.append(f"coverage: {len(data)} test cases, {sum(removed.values())} points excluded by "
                  f"{len(exclusions)} rows")
    if line_pct < TARGET:
        problems.append(f"line coverage {line_pct:.1f}% below {TARGET:.0f}%")
    if branch_pct < TARGET:
        problems.append(f"branch coverage {branch_pct:.1f}% below {TARGET:.0f}%")

    # Cover points of dv/cover
    points = defaultdict(int)
    for name, path, _, count in parse_points(merged):
        if Path(os.path.realpath(path)).is_relative_to(os.path.realpath(COVER)):
            points[name] += count
    if not points:
        problems.append("no cover points in the coverage data")
    known = known_misses()
    missed = sorted(name for name, count in points.items() if count == 0 and name not in known)
    listed = sorted(name for name, count in points.items() if count == 0 and name in known)
    hit = sum(1 for count in points.values() if count)
    report.append(f"cover points: {hit} of {len(points)} hit, {len(listed)} misses listed as known issues")
    for name in sorted(points):
        label = "hit " if points[name] else ("KNOWN" if name in known else "MISS")
        report.append(f"  {label:5s} {name:40s} {points[name]}")
    for name in sorted(known - set(points)):
        problems.append(f"known-issue cover point {name} does not exist")

    for problem in problems:
        report.append(f"coverage: FAIL {problem}")
    if missed:
        report.append(f"coverage: FAIL {len(missed)} cover points not hit: {', '.join(missed)}")
    text = "\n".join(report)
    (out / "summary.txt").write_text(text + "\n")
    print(text)
    return 1 if problems or missed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, subprocess.CalledProcessError, OSError, ValueError, KeyError) as error:
        print(f"coverage: FAIL {error}")
        sys.exit(1)
