#!/usr/bin/env python3
# =============================================================================
# run.py : build simulations once, run test modules in parallel
# =============================================================================

import argparse
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from concurrent.futures import (FIRST_COMPLETED, ProcessPoolExecutor, ThreadPoolExecutor,
                                wait)
from pathlib import Path

import cocotb_tools.config
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[1]
BUILD_ROOT = Path(os.environ.get("NT_BUILD", ROOT / "build")).resolve()

# -----------------------------------------------------------------------------
# Simulation configurations
# -----------------------------------------------------------------------------
# The port word of a top build, for the models and the testbench
def top_env(port_sym):
    return {"NT_N_SYM": str(port_sym)}


CONFIGS = {
    # Full-size top, 320 symbols
    "top": {
        "top": "nt_top",
        "filelist": "rtl/nt_top.f",
        "params": {},
        "env": top_env(320),
        "tests": "dv/tests/top",
        "cover": True,
    },
    # Reduced top, 64 symbols, both rates legal; its R106 half is the
    # 32-symbol top of release 1.0
    "top64": {
        "top": "nt_top",
        "filelist": "rtl/nt_top.f",
        "params": {"N_SYM": 64},
        "env": top_env(64),
        "tests": "dv/tests/top",
        "cover": True,
    },
    "lbdfe": {
        "top": "nt_lbdfe_tb",
        "filelist": "dv/tests/unit/lbdfe/tb.f",
        "params": {},
        "tests": "dv/tests/unit/lbdfe",
    },
    # Layout form of the DFE: two segments of 6
    "lbdfe12": {
        "top": "nt_lbdfe_tb",
        "filelist": "dv/tests/unit/lbdfe/tb.f",
        "params": {"N_SYM": 12, "SEG": 6},
        "env": {"NT_N_SYM": "12"},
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
    # Proof harnesses run as simulations so their SVA run in Verilator too
    "txwords": {
        "top": "nt_tx_words_fv",
        "filelist": "dv/tests/unit/txwords/tb.f",
        "params": {},
        "tests": "dv/tests/unit/txwords",
    },
    "seam": {
        "top": "nt_dec_seam_fv",
        "filelist": "dv/tests/unit/seam/tb.f",
        "params": {},
        "tests": "dv/tests/unit/seam",
    },
    "commit": {
        "top": "nt_commit_fv",
        "filelist": "dv/tests/unit/commit/tb.f",
        "params": {},
        "tests": "dv/tests/unit/commit",
    },
    "rateseam": {
        "top": "nt_rate_seam_fv",
        "filelist": "dv/tests/unit/rateseam/tb.f",
        "params": {},
        "tests": "dv/tests/unit/rateseam",
    },
    "seqprog": {
        "top": "nt_seq_progress_fv",
        "filelist": "dv/tests/unit/seqprog/tb.f",
        "params": {},
        "tests": "dv/tests/unit/seqprog",
        # outputs and profile of the sequencer itself, for its model
        "access": ['public_flat_rd -module "nt_seq" -var "i_profile"\n',
                   'public_flat_rd -module "nt_seq" -var "o_*"\n'],
    },
    # Offset sweep of the closed timing loop, about 8 minutes, outside CI
    "cdrsweep": {
        "top": "nt_top",
        "filelist": "rtl/nt_top.f",
        "params": {},
        "env": top_env(320),
        "tests": "dv/tests/sweep",
        "build": "top",
        # The figure case reads the outcome of the point cases before it
        "whole_module": True,
    },
}
OUTSIDE_CI = {"cdrsweep"}

# -----------------------------------------------------------------------------
# Top-level cases by build in CI
# -----------------------------------------------------------------------------
# A full-size top cycle costs about twice a 64-symbol one, so CI runs on the
# full-size top only the modules that measure a figure, and the cases whose
# limits were set on 160-symbol words, and every other top-level case on the
# 64-symbol top. An entry is a module or module::case. Naming a
# configuration (dv/run.py top) or --whole-top runs every case of it.
FULL_SIZE = {
    # figures of the requirements and of the rate work
    "test_latency", "test_ser", "test_ser_closed", "test_cold_start",
    "test_fault_campaign_a", "test_fault_campaign_b", "test_fault_campaign_c",
    "test_fault_campaign_d", "test_fault_campaign_e", "test_fault_campaign_f",
    "test_rate_figures",
    # figures of the bring-up, tracking and link-up rules
    "test_bringup_ladder", "test_bringup_loss", "test_bringup_own",
    "test_bringup_retry", "test_tracking", "test_link_slip", "test_pi_wrap",
    # limits or stimulus set on 160-symbol words
    "test_burst", "test_mode_switch", "test_mse_snr", "test_prbs_checker",
    "test_sigdet", "test_slice_fields", "test_slice_offset",
    "test_adapt::test_adapt_converge_m0", "test_adapt::test_adapt_converge_m3",
    "test_adapt::test_adapt_converge_m7", "test_adapt::test_adapt_converge_mlse",
    "test_adapt::test_adapt_converge_mlse_m0", "test_adapt::test_adapt_guard_acquire",
    "test_adapt::test_adapt_h2_converge_mlse", "test_adapt::test_adapt_h2_echo",
    "test_adapt_gear::test_adapt_gear_slice_window",
    "test_adapt_gear::test_adapt_main_en_anchor",
    "test_apb::test_apb_int_status",
    "test_cdr_loop::test_lock_minus_50ppm", "test_cdr_loop::test_lock_minus_90ppm",
    "test_cdr_loop::test_lock_plus_50ppm", "test_cdr_loop::test_lock_plus_90ppm",
    "test_cdr_loop::test_lock_minus_200ppm", "test_cdr_loop::test_lock_plus_200ppm",
    "test_cdr_loop::test_wrap_start_90ppm",
    "test_commit::test_commit_h2_adapting",
    "test_counters::test_burst_count_saturates", "test_counters::test_rail_count_saturates",
    "test_eye::test_eye_reference_channel",
    "test_h2_drain::test_drain_paced",
    "test_irq::test_irq_adc_sat", "test_irq::test_irq_last_clear",
    "test_seq::test_seq_commit_rollback",
    "test_slice::test_slice_stuck",
    "test_probe::test_probe_adapt_exact", "test_probe::test_probe_adapt_frozen_levels",
    "test_probe::test_probe_adapt_h2", "test_probe::test_probe_adapt_h2_drain",
    "test_probe::test_probe_adapt_h2_mlse", "test_probe::test_probe_adapt_transfer_outward",
}


def full_size(module, case):
    return module in FULL_SIZE or f"{module}::{case}" in FULL_SIZE


def ci_split(name, module, case):
    """Whether a default (CI) run takes a case on configuration name."""
    if name == "top":
        return full_size(module, case)
    if name == "top64":
        return not full_size(module, case)
    return True

# Coverage builds add line and branch points and the cover points of dv/cover
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVER_FILELIST = "dv/cover/cover.f"

# Nets and counters that the top-level tests may force or preload, as listed
# in the interface specification, section Test access
TEST_ACCESS = [
    'forceable -module "nt_top" -var "snap"\n',
    'forceable -module "nt_top" -var "preset_load"\n',
    'forceable -module "nt_adapt" -var "step_valid"\n',
    'public_flat_rw -module "nt_adapt" -var "step_valid"\n',
    'forceable -module "nt_adapt" -var "step_up"\n',
    'public_flat_rw -module "nt_adapt" -var "step_up"\n',
    'forceable -module "nt_adapt" -var "step_down"\n',
    'public_flat_rw -module "nt_adapt" -var "step_down"\n',
    'public_flat_rw -module "nt_mon_chk" -var "err_bits_r"\n',
    'public_flat_rw -module "nt_mon_chk" -var "err_words_r"\n',
    'public_flat_rw -module "nt_mon_burst" -var "count_r"\n',
    'public_flat_rw -module "nt_rxfe" -var "sat_cnt_r"\n',
    'public_flat_rw -module "nt_tx" -var "underrun_cnt_r"\n',
]

# The nets of nt_top are read-only to VPI apart from its inputs and the forced
# nets. Verilator takes a net that VPI may write for an input, so with every
# net writable the logic behind them ran again in every evaluation of the
# model, and a closed-loop case took about half as long again.
TOP_PUBLIC = [
    'public_flat_rd -module "nt_top" -var "*"\n',
    'public_flat_rw -module "nt_top" -var "i_*"\n',
    'public_flat_rw -module "nt_top" -var "snap"\n',
    'public_flat_rw -module "nt_top" -var "preset_load"\n',
]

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
# No --threads: CI runs one simulation per core, and the worker threads of a
# threaded model spin while they wait, which on a busy machine made the
# full-size top twice as slow per cycle at two threads.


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
    # Only the names that open an item, before its reason, are failing tests,
    # so a passing test named inside a reason stays checked.
    names = set()
    for item in re.split(r"^- ", match.group(1), flags=re.M)[1:]:
        if "`:" not in item:
            continue
        head = item.split("`:", 1)[0]
        names.update(re.findall(r"`(test_\w+::test_\w+)", head))
    return names


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
def build_dir_of(name, coverage=False):
    return BUILD_ROOT / ("sim-cov" if coverage else "sim") / CONFIGS[name].get("build", name)


def build(name, coverage=False):
    config = CONFIGS[name]
    build_dir = build_dir_of(name, coverage)
    build_dir.mkdir(parents=True, exist_ok=True)
    control = build_dir / "public.vlt"
    top = config["top"] == "nt_top"
    control.write_text(
        "`verilator_config\n"
        + "".join(TOP_PUBLIC + TEST_ACCESS if top
                  else [f'public_flat_rw -module "{config["top"]}" -var "*"\n'])
        + "".join(config.get("access", []))
    )
    libs = cocotb_tools.config.libs_dir
    verilator_cpp = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    command = (
        ["verilator", "-cc", "--exe", "-Mdir", str(build_dir),
         "--top-module", config["top"], "--vpi", "--prefix", "Vtop",
         "-o", config["top"],
         "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator"]
        + VERILATOR_ARGS
        + (COVERAGE_ARGS if coverage else [])
        + [f"-G{key}={value}" for key, value in config["params"].items()]
        + [str(control), str(verilator_cpp)]
        + read_filelist(config["filelist"])
        + (read_filelist(COVER_FILELIST) if coverage and config.get("cover") else [])
    )
    subprocess.run(command, check=True, cwd=ROOT)
    jobs = os.environ.get("NT_BUILD_JOBS", str(os.cpu_count() or 2))
    env = dict(os.environ)
    cache = []
    if shutil.which("ccache"):
        # Mutant copies share one cache, so only the changed files recompile
        env["CCACHE_DIR"] = os.environ.get("NT_CCACHE_DIR", str(BUILD_ROOT / "ccache"))
        env["CCACHE_BASEDIR"] = str(ROOT)
        env["CCACHE_NOHASHDIR"] = "1"
        cache = ["OBJCACHE=ccache"]
    # The coverage build runs every test case, so its run time outweighs the
    # longer compile at -O2 (about a fifth less time per cycle). Other builds,
    # the mutant copies among them, run a few cases and stay at -O1.
    fast = "-O2" if coverage else "-O1"
    # make does not see a change of flags, and a header precompiled with the
    # old ones fails the build, so the objects of other flags are removed
    stamp = build_dir / "opt_fast.txt"
    if stamp.is_file() and stamp.read_text() != fast:
        for pattern in ("*.gch", "*.o", "*.a", config["top"]):
            for path in build_dir.glob(pattern):
                path.unlink()
    stamp.write_text(fast)
    subprocess.run(
        ["make", "-s", "-j", jobs, "-C", str(build_dir), "-f", "Vtop.mk",
         f"OPT_FAST={fast}", "OPT_SLOW=-O0", "VM_TRACE=0"] + cache,
        check=True, env=env,
    )


# -----------------------------------------------------------------------------
# Run one test case
# -----------------------------------------------------------------------------
# Each test case runs as its own simulation, so the long cases of one module
# spread over the jobs instead of running in turn.
# Further decorators match one line each, or under re.S one would run on
# into the next test and hide the tests between.
TEST_DEF = re.compile(r"^@cocotb\.test\b.*?\n(?:@[^\n]*\n)*async def (\w+)", re.M | re.S)
CLOCK_NS = 4

# Modules with the longest cases, in the order they start when the build has
# no timings yet (a clean clone): by the CPU time of the longest case of each
# in a full run, so that no long case starts last.
LONG_MODULES = [
    "test_tracking", "test_fault_campaign_a", "test_fault_campaign_d",
    "test_bringup_ladder", "test_fault_campaign_b", "test_bringup_retry",
    "test_fault_campaign_c", "test_fault_campaign_f", "test_cold_start",
    "test_visit_round",
    "test_bringup_loss", "test_bringup_own", "test_mode_switch", "test_faults",
    "test_probe", "test_ser_closed", "test_fault_campaign_e", "test_link_slip",
    "test_ser", "test_commit", "test_cdr_loop", "test_pi_wrap", "test_adapt",
    "test_seq",
]


def test_cases(name, module):
    text = (ROOT / CONFIGS[name]["tests"] / f"{module}.py").read_text()
    return TEST_DEF.findall(text)


def run_case(name, module, case, seed, coverage=False):
    config = CONFIGS[name]
    build_dir = build_dir_of(name, coverage)
    test_dir = build_dir / "run" / module / (case or "all")
    shutil.rmtree(test_dir, ignore_errors=True)
    test_dir.mkdir(parents=True)
    results = test_dir / "results.xml"
    log = test_dir / "log.txt"
    shared = [ROOT / "dv" / "model", ROOT / "dv" / "tests" / "top", ROOT / "dv" / "tests" / "unit"]
    python_path = os.pathsep.join(str(path) for path in [ROOT / config["tests"]] + shared)
    for path in reversed([ROOT / config["tests"]] + shared):
        if str(path) in sys.path:
            sys.path.remove(str(path))
        sys.path.insert(0, str(path))
    runner = get_runner("verilator")
    runner.build_dir = build_dir
    # each worker runs one case, so its children's CPU time is the case's
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    with open(log, "w") as log_file:
        stdout, stderr = sys.stdout, sys.stderr
        sys.stdout = sys.stderr = log_file
        try:
            runner.test(
                test_module=module,
                testcase=case,
                hdl_toplevel=config["top"],
                hdl_toplevel_lang="verilog",
                build_dir=build_dir,
                test_dir=test_dir,
                results_xml=str(results),
                extra_env={"PYTHONPATH": python_path, "NT_ROOT": str(ROOT),
                           **config.get("env", {})},
                plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
                + ([f"+verilator+coverage+file+{test_dir / 'coverage.dat'}"] if coverage else []),
                log_file=str(log),
            )
        except (SystemExit, RuntimeError):
            pass
        finally:
            sys.stdout, sys.stderr = stdout, stderr
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = (after.ru_utime + after.ru_stime) - (before.ru_utime + before.ru_stime)
    return [row + (cpu,) for row in parse_results(f"{module}::{case or '*'}", module, results)]


def parse_results(label, module, results):
    """[(test, status, detail, seconds, cycles)] of one results file."""
    if not results.is_file():
        return [(label, "crash", "no results file", 0.0, 0)]
    outcome = []
    root = ElementTree.parse(results).getroot()
    for case in root.iter("testcase"):
        test_name = f"{module}::{case.get('name')}"
        seconds = float(case.get("time", 0))
        cycles = 0
        for prop in case.iter("property"):
            if prop.get("name") == "sim_time_duration":
                cycles = int(float(prop.get("value")) / CLOCK_NS)
        failure = case.find("failure")
        error = case.find("error")
        if failure is not None or error is not None:
            node = failure if failure is not None else error
            outcome.append((test_name, "fail", (node.get("message") or "")[:300], seconds, cycles))
        elif case.find("skipped") is not None:
            outcome.append((test_name, "fail", "skipped", seconds, cycles))
        else:
            rate = cycles / seconds if seconds > 0 else 0.0
            outcome.append((test_name, "pass", f"{seconds:.1f} s, {cycles} cycles, {rate:.0f} per s",
                            seconds, cycles))
    if not outcome:
        outcome.append((label, "crash", "no test cases ran", 0.0, 0))
    return outcome


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("configs", nargs="*",
                        help="configurations, by default those of CI with the top-level "
                        "modules split between the two tops")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("-k", "--filter", default="", help="module name pattern")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-build", action="store_true")
    parser.add_argument("--build-only", action="store_true")
    parser.add_argument("--coverage", action="store_true",
                        help="run on the coverage build, one coverage.dat per test case")
    parser.add_argument("--first-fail", action="store_true",
                        help="stop at the first unexpected failure (mutant runs)")
    parser.add_argument("--whole-top", action="store_true",
                        help="without named configurations, every top-level module on "
                        "the full-size top instead of the CI split")
    args = parser.parse_args()
    split = not args.configs and not args.whole_top
    if not args.configs:
        args.configs = [name for name in CONFIGS if name not in OUTSIDE_CI
                        and not (args.whole_top and name == "top64")]

    work = []
    builds = []
    for name in args.configs:
        tests = sorted((ROOT / CONFIGS[name]["tests"]).glob("test_*.py"))
        modules = [path.stem for path in tests if args.filter in path.stem]
        found = []
        for module in modules:
            cases = test_cases(name, module)
            if not cases:
                print(f"run.py: no test cases found in {module}")
                return 1
            if split:
                cases = [case for case in cases if ci_split(name, module, case)]
            if not cases:
                continue
            if CONFIGS[name].get("whole_module"):
                found.append((name, module, None))
            else:
                found += [(name, module, case) for case in cases]
        if not found:
            continue
        work += found
        if all(build_dir_of(other) != build_dir_of(name) for other in builds):
            builds.append(name)

    if not work:
        print("run.py: no test modules found")
        return 1

    # Configurations build side by side, each with its share of the jobs
    if args.build_only:
        with ThreadPoolExecutor(max_workers=len(builds)) as pool:
            for future in [pool.submit(build, name, args.coverage) for name in builds]:
                future.result()
        return 0

    # Longest cases first, by the times of the last run, so the long cases do
    # not start last. A first-fail run takes the short cases first instead, to
    # find a failure soon; NT_TIMINGS can lend it the times of another build.
    timings_file = BUILD_ROOT / ("sim-cov" if args.coverage else "sim") / "timings.json"
    source = Path(os.environ.get("NT_TIMINGS", timings_file))
    try:
        timings = json.loads(source.read_text())
    except (OSError, ValueError):
        timings = {}
    def known(item):
        return timings.get(f"{item[1]}::{item[2]}")

    def rank(item):
        # without timings the long modules lead, then the rest in order
        module = item[1]
        return LONG_MODULES.index(module) if module in LONG_MODULES else len(LONG_MODULES)

    # cases without a time, new ones among them, lead in the order of a clean clone
    if args.first_fail:
        work.sort(key=lambda item: (known(item) is None, known(item) or 0.0))
    else:
        work.sort(key=lambda item: (known(item) is not None, -(known(item) or 0.0), rank(item)))

    expected = known_failures()
    outcome = []
    queue = list(work)
    with ThreadPoolExecutor(max_workers=len(builds)) as builder, \
            ProcessPoolExecutor(max_workers=args.jobs, max_tasks_per_child=1) as pool:
        # The cases of a configuration start as soon as its own build is
        # done, so the short builds do not wait for the longest one
        building = {} if args.no_build else {
            builder.submit(build, name, args.coverage): name for name in builds}
        built = set() if building else {build_dir_of(name) for name in builds}
        running = {}
        while queue or running or building:
            for future in [future for future in building if future.done()]:
                future.result()
                built.add(build_dir_of(building.pop(future)))
            for item in [item for item in queue if build_dir_of(item[0]) in built]:
                if len(running) == args.jobs:
                    break
                queue.remove(item)
                running[pool.submit(run_case, *item, args.seed, args.coverage)] = item[0]
            finished, _ = wait(list(running) + list(building), return_when=FIRST_COMPLETED)
            for future in [future for future in finished if future in running]:
                name = running.pop(future)
                rows = future.result()
                for test_name, status, detail, seconds, cycles, cpu in rows:
                    # a module run as a whole shares its CPU time among its cases
                    cpu /= len(rows)
                    if status == "pass":
                        detail += f", {cpu:.0f} s CPU"
                    outcome.append((name, test_name, status, detail, seconds, cycles, cpu))
                    timings[test_name] = seconds
                    if args.first_fail and status != "pass" and test_name not in expected:
                        queue.clear()
    timings_file.parent.mkdir(parents=True, exist_ok=True)
    partial = timings_file.with_suffix(".part")
    partial.write_text(json.dumps(timings, indent=1, sort_keys=True))
    partial.replace(timings_file)

    failed = 0
    order = {(name, f"{module}::{case}"): index for index, (name, module, case) in enumerate(sorted(work))}
    outcome.sort(key=lambda row: order.get((row[0], row[1]), len(order)))
    for name, test_name, status, detail, _, _, _ in outcome:
        if status == "pass":
            label = "PASS"
        elif test_name in expected:
            label = "KNOWN"
        else:
            label = "FAIL"
            failed += 1
        print(f"{label:6s}{name:7s}{test_name:55s}{detail}")
    for name in args.configs:
        seconds = sum(row[4] for row in outcome if row[0] == name)
        cycles = sum(row[5] for row in outcome if row[0] == name)
        cpu = sum(row[6] for row in outcome if row[0] == name)
        if seconds > 0:
            print(f"run.py: {name} simulated {cycles} cycles in {seconds:.0f} s of test time "
                  f"and {cpu:.0f} s of CPU time, {cycles / seconds:.0f} cycles per second")
    print(f"run.py: {len(outcome)} tests, {failed} unexpected failures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
