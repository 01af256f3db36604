#!/usr/bin/env python3
# =============================================================================
# netlist.py : cocotb tests on the synthesized top level
# =============================================================================

import argparse
import os
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[1]
CELLS = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--n-sym", type=int, required=True)
    parser.add_argument("--module", required=True, help="test module")
    parser.add_argument("--test", default=None, help="test name filter")
    parser.add_argument("--build", type=Path, required=True)
    args = parser.parse_args()

    if not args.netlist.is_file():
        sys.exit(f"netlist.py: {args.netlist} is missing")
    cells = sorted(CELLS.glob("*RVT*.v")) + [CELLS / "empty.v"]
    if len(cells) < 2:
        sys.exit(f"netlist.py: no cell models in {CELLS}")

    # Every register starts at X in Icarus, because the netlist has no
    # initial values and the cell models start their flops unknown
    build = args.build.resolve()
    runner = get_runner("icarus")
    runner.build(sources=[args.netlist.resolve()] + cells, hdl_toplevel="nt_top",
                 build_dir=build, timescale=("1ns", "1ps"),
                 log_file=build / "build.log")

    tests = [ROOT / "dv" / "tests" / "netlist", ROOT / "dv" / "tests" / "top",
             ROOT / "dv" / "model"]
    sys.path[:0] = [str(path) for path in tests]
    results = build / f"{args.module}.xml"
    results.unlink(missing_ok=True)
    runner.test(test_module=args.module, hdl_toplevel="nt_top",
                hdl_toplevel_lang="verilog", build_dir=build, test_dir=build,
                results_xml=str(results), test_filter=args.test,
                extra_env={"PYTHONPATH": os.pathsep.join(map(str, tests)),
                           "NT_N_SYM": str(args.n_sym), "NT_ROOT": str(ROOT)},
                log_file=build / f"{args.module}.log")

    # Pass only with at least one test case and no failure
    if not results.is_file():
        sys.exit(f"netlist.py: no results from {args.module}")
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None
              or case.find("skipped") is not None]
    for case in cases:
        status = "FAIL" if case.get("name") in failed else "PASS"
        duration = {prop.get("name"): prop.get("value") for prop in case.iter("property")}
        print(f"{status:6s}{args.module}::{case.get('name')}  "
              f"{float(duration.get('sim_time_duration', 0)):.0f} ns simulated "
              f"in {float(case.get('time', 0)):.0f} s")
    if not cases or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
