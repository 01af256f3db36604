#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its catching test
# =============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
UNITS = ROOT / "dv" / "mutants" / "units.txt"
BUILD = Path(os.environ.get("NT_BUILD", ROOT / "build")).resolve() / "mutants"
TIME_LIMIT = 1200
MAX_WAIVED = 2
JOBS_PER_ROW = 2
# Test times of the last coverage run order each row's cases shortest first
TIMINGS = BUILD.parent / "sim-cov" / "timings.json"


def rows():
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def active_units():
    return {line.split("#")[0].strip() for line in UNITS.read_text().splitlines()} - {""}


def run_row(row):
    work = BUILD / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for part in ["rtl", "dv", "sw"]:
        shutil.copytree(ROOT / part, work / part, ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy(ROOT / "README.md", work / "README.md")

    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # A line that only moved is followed; a line whose text is gone leaves
        matches = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    config, module = row["test"].split(":")
    env = dict(os.environ, NT_BUILD=str(work / "build"), NT_BUILD_JOBS=str(JOBS_PER_ROW),
               NT_TIMINGS=str(TIMINGS),
               NT_CCACHE_DIR=os.environ.get("NT_CCACHE_DIR", str(BUILD.parent / "ccache")))
    command = [sys.executable, "dv/run.py", config, "-k", module, "-j", str(JOBS_PER_ROW), "--first-fail"]
    try:
        built = subprocess.run(command + ["--build-only"], cwd=work, env=env,
                               capture_output=True, timeout=TIME_LIMIT)
        if built.returncode != 0:
            return row, "build error (no kill)"
        ran = subprocess.run(command + ["--no-build"], cwd=work, env=env,
                             capture_output=True, text=True, timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return row, "time-out (no kill)"
    (work / "result.txt").write_text(ran.stdout + ran.stderr)
    # Only a failing test kills; a crash of the runner itself is no kill
    summary = re.search(r"^run\.py: \d+ tests, (\d+) unexpected failures$", ran.stdout, re.M)
    if summary is None:
        return row, "run error (no kill)"
    if int(summary.group(1)) > 0:
        return row, "killed"
    return row, "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--all", action="store_true", help="also the rows of units not yet in CI")
    parser.add_argument("ids", nargs="*", help="run only these rows")
    args = parser.parse_args()

    table = rows()
    waivers = [row["id"] for row in table if row.get("waiver", "").strip()]
    if len(waivers) > MAX_WAIVED:
        print(f"mutants: {len(waivers)} rows waived ({', '.join(waivers)}), at most {MAX_WAIVED} allowed")
        return 1
    selected = [row for row in table if args.all or row["unit"] in active_units()]
    if args.ids:
        selected = [row for row in selected if row["id"] in args.ids]
    if not selected:
        print("mutants: no rows for the active units")
        return 1
    jobs = max(1, args.jobs // JOBS_PER_ROW)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(run_row, selected))

    bad = 0
    for row, outcome in results:
        waived = bool(row.get("waiver", "").strip())
        if outcome != "killed" and not (outcome == "survived" and waived):
            bad += 1
        note = f" waived: {row['waiver']}" if waived and outcome == "survived" else ""
        print(f"{row['id']}  {row['unit']:9s} {outcome:22s} {row['test']:24s} {row['file']}:{row['line']}{note}")
    gone = sum(outcome == "line gone" for _, outcome in results)
    survived = sum(outcome == "survived" for _, outcome in results)
    waived = sum(outcome == "survived" and bool(row.get("waiver", "").strip()) for row, outcome in results)
    print(f"mutants: {len(results)} run, {sum(o == 'killed' for _, o in results)} killed, "
          f"{survived} survived ({waived} waived), {gone} with their line gone, {bad} not accepted")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
