#!/usr/bin/env python3
# =============================================================================
# run.py : build simulations once, run test modules in parallel
# =============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ProcessPoolExecutor, ThreadPoolExecutor
from pathlib import Path

import cocotb_tools.config
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[1]
BUILD = Path(os.environ.get("NT_BUILD", ROOT / "build")).resolve() / "sim"

# -----------------------------------------------------------------------------
# Simulation configurations
# -----------------------------------------------------------------------------
CONFIGS = {
    "top": {
        "top": "nt_top",
        "filelist": "rtl/nt_top.f",
        "params": {},
        "tests": "dv/tests/top",
    },
    "lbdfe": {
        "top": "nt_lbdfe_tb",
        "filelist": "dv/tests/unit/lbdfe/tb.f",
        "params": {},
        "tests": "dv/tests/unit/lbdfe",
    },
    "mlse": {
        "top": "nt_mlse",
        "filelist": "rtl/nt_mlse.f",
        "params": {},
        "tests": "dv/tests/unit/mlse",
    },
    "cdr": {
        "top": "nt_cdr",
        "filelist": "rtl/nt_cdr.f",
        "params": {},
        "tests": "dv/tests/unit/cdr",
    },
    # Offset sweep of the closed timing loop, about 8 minutes, outside CI
    "cdrsweep": {
        "top": "nt_top",
        "filelist": "rtl/nt_top.f",
        "params": {},
        "tests": "dv/tests/sweep",
        "build": "top",
    },
    # Reduced word that the synthesized netlist is checked at, outside CI
    "top32": {
        "top": "nt_top",
        "filelist": "rtl/nt_top.f",
        "params": {"N_SYM": 32},
        "env": {"NT_N_SYM": "32"},
        "tests": "dv/tests/top",
    },
}
OUTSIDE_CI = {"cdrsweep", "top32"}

# Verilator warnings are the lint target's business
VERILATOR_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign", "unique",
    "--x-initial", "unique",
    # Loops over 160 symbols stay loops; unrolling them made 130 MB of C++
    "--unroll-stmts", "100",
]


def read_filelist(path):
    sources = []
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            sources.append(str((ROOT / path).parent / line))
    return sources


def known_failures():
    """Test names listed in the README's known-issues section."""
    text = (ROOT / "README.md").read_text()
    match = re.search(r"^## Known issues\n(.*?)(^## |\Z)", text, re.S | re.M)
    if not match:
        return set()
    return set(re.findall(r"`(test_\w+::test_\w+)`", match.group(1)))


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
def build_dir_of(name):
    return BUILD / CONFIGS[name].get("build", name)


def build(name):
    config = CONFIGS[name]
    build_dir = build_dir_of(name)
    build_dir.mkdir(parents=True, exist_ok=True)
    control = build_dir / "public.vlt"
    control.write_text(
        "`verilator_config\n"
        f'public_flat_rw -module "{config["top"]}" -var "*"\n'
    )
    libs = cocotb_tools.config.libs_dir
    verilator_cpp = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    command = (
        ["verilator", "-cc", "--exe", "-Mdir", str(build_dir),
         "--top-module", config["top"], "--vpi", "--prefix", "Vtop",
         "-o", config["top"],
         "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
        + VERILATOR_ARGS
        + [f"-G{key}={value}" for key, value in config["params"].items()]
        + [str(control), str(verilator_cpp)]
        + read_filelist(config["filelist"])
    )
    subprocess.run(command, check=True, cwd=ROOT)
    jobs = os.environ.get("NT_BUILD_JOBS", str(os.cpu_count() or 2))
    env = dict(os.environ)
    cache = []
    if shutil.which("ccache"):
        # Mutant copies share one cache, so only the changed files recompile
        env["CCACHE_DIR"] = os.environ.get("NT_CCACHE_DIR", str(BUILD.parent / "ccache"))
        env["CCACHE_BASEDIR"] = str(ROOT)
        env["CCACHE_NOHASHDIR"] = "1"
        cache = ["OBJCACHE=ccache"]
    subprocess.run(
        ["make", "-s", "-j", jobs, "-C", str(build_dir), "-f", "Vtop.mk",
         "OPT_FAST=-O1", "OPT_SLOW=-O0", "VM_TRACE=0"] + cache,
        check=True, env=env,
    )


# -----------------------------------------------------------------------------
# Run one test module
# -----------------------------------------------------------------------------
def run_module(name, module, seed):
    config = CONFIGS[name]
    build_dir = build_dir_of(name)
    test_dir = build_dir / "run" / module
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    log = test_dir / "log.txt"
    python_path = os.pathsep.join(
        [str(ROOT / config["tests"]), str(ROOT / "dv" / "model"), str(ROOT / "dv" / "tests" / "top")]
    )
    for path in (ROOT / "dv" / "tests" / "top", ROOT / "dv" / "model", ROOT / config["tests"]):
        if str(path) in sys.path:
            sys.path.remove(str(path))
        sys.path.insert(0, str(path))
    runner = get_runner("verilator")
    runner.build_dir = build_dir
    with open(log, "w") as log_file:
        stdout, stderr = sys.stdout, sys.stderr
        sys.stdout = sys.stderr = log_file
        try:
            runner.test(
                test_module=module,
                hdl_toplevel=config["top"],
                hdl_toplevel_lang="verilog",
                build_dir=build_dir,
                test_dir=test_dir,
                results_xml=str(results),
                extra_env={"PYTHONPATH": python_path, "NT_ROOT": str(ROOT),
                           **config.get("env", {})},
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                log_file=str(log),
            )
        except (SystemExit, RuntimeError):
            pass
        finally:
            sys.stdout, sys.stderr = stdout, stderr
    return parse_results(module, results)


def parse_results(module, results):
    if not results.is_file():
        return [(f"{module}::<module>", "crash", "no results file")]
    outcome = []
    root = ElementTree.parse(results).getroot()
    for case in root.iter("testcase"):
        test_name = f"{module}::{case.get('name')}"
        failure = case.find("failure")
        error = case.find("error")
        if failure is not None or error is not None:
            node = failure if failure is not None else error
            outcome.append((test_name, "fail", (node.get("message") or "")[:300]))
        elif case.find("skipped") is not None:
            outcome.append((test_name, "fail", "skipped"))
        else:
            outcome.append((test_name, "pass", f"{float(case.get('time', 0)):.1f} s"))
    if not outcome:
        outcome.append((f"{module}::<module>", "crash", "no test cases ran"))
    return outcome


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("configs", nargs="*", default=[name for name in CONFIGS if name not in OUTSIDE_CI])
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("-k", "--filter", default="", help="module name pattern")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--build-only", action="store_true")
    args = parser.parse_args()

    work = []
    builds = []
    for name in args.configs:
        tests = sorted((ROOT / CONFIGS[name]["tests"]).glob("test_*.py"))
        modules = [path.stem for path in tests if args.filter in path.stem]
        if not modules:
            continue
        if all(build_dir_of(other) != build_dir_of(name) for other in builds):
            builds.append(name)
        work += [(name, module) for module in modules]

    # Configurations build side by side, each with its share of the jobs
    if builds and not args.no_build:
        with ThreadPoolExecutor(max_workers=len(builds)) as pool:
            for future in [pool.submit(build, name) for name in builds]:
                future.result()

    if not work:
        print("run.py: no test modules found")
        return 1
    if args.build_only:
        return 0

    expected = known_failures()
    outcome = []
    with ProcessPoolExecutor(max_workers=args.jobs, max_tasks_per_child=1) as pool:
        futures = [pool.submit(run_module, name, module, args.seed) for name, module in work]
        for (name, module), future in zip(work, futures):
            for test_name, status, detail in future.result():
                outcome.append((name, test_name, status, detail))

    failed = 0
    for name, test_name, status, detail in outcome:
        if status == "pass":
            label = "PASS"
        elif test_name in expected:
            label = "KNOWN"
        else:
            label = "FAIL"
            failed += 1
        print(f"{label:6s}{name:7s}{test_name:55s}{detail}")
    print(f"run.py: {len(outcome)} tests, {failed} unexpected failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
