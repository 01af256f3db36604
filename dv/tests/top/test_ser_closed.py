# =============================================================================
# test_ser_closed.py : lane SER with the clock and adaptation loops closed
# =============================================================================

from dataclasses import replace

import cocotb

from nt_ref import MODE_MLSE, N_SYM
from nt_tb_channel import (COLD_START_CYCLES, COLD_START_RUN, bring_up,
                           checker_failures, finish_figures, new_watch, record,
                           record_with_model, watch_until)

RESULTS = "ser_closed.json"
SEED = 1301
SYMBOLS = 2_000_000
SER_RATIO_LIMIT = 1.2
SETTLE_AFTER_LINK = 4096
MODE_DELAY = 64             # commit to the first counted word


async def closed_run(dut, name, seed, mode):
    bench, result = new_watch(dut, name, seed, 0.0, mode=mode,
                              max_cycles=COLD_START_RUN + SYMBOLS // N_SYM + 2000)
    regs = bench.regs
    await bring_up(bench)

    # cold start, then the counted span once the budget has passed
    await watch_until(bench, result, COLD_START_RUN, check_delay=None,
                      stop=lambda: result.link_cycle is not None)
    if result.link_cycle is None:
        finish_figures(bench, result)
        record(RESULTS, name, result.summary())
        bench.fail(f"{mode.upper()} run at 0 ppm: o_link_up within {COLD_START_RUN} "
                   f"cycles of reset (states {result.states})", "link-up", "none")
    start = max(result.link_cycle + SETTLE_AFTER_LINK, COLD_START_CYCLES)
    await watch_until(bench, result, start)

    # MLSE: the adapted live set committed back with the detector mode changed
    if mode == "mlse":
        live = await bench.live_set()
        await bench.commit_set(replace(live, mode=MODE_MLSE))
    result.check_from = bench.cycle + MODE_DELAY
    end = bench.cycle + MODE_DELAY + SYMBOLS // N_SYM + 200
    await watch_until(bench, result, end, keep_adc=True,
                      stop=lambda: bench.stream.symbols >= SYMBOLS)
    live = await bench.live_set()
    result.live = str(live)
    finish_figures(bench, result)

    # double-precision receiver with the same tap counts on the same samples
    record_with_model(bench, result, mode, RESULTS, name)

    failures = checker_failures(result, literal=False)
    if result.symbols < SYMBOLS:
        failures.append(f"{SYMBOLS} host symbols counted: {result.symbols}")
    if result.diverged:
        failures.append(f"divergence guard quiet: set at {result.diverge_cycles}")
    if result.link_rises != 1:
        failures.append(f"o_link_up rises once and stays high: {result.link_rises} rises")
    if result.model_errors is None or result.model_errors == 0:
        failures.append(f"double-precision {mode.upper()} errors on the counted "
                        f"samples, for a ratio: {result.model_errors}")
    elif result.ratio is None or result.ratio > SER_RATIO_LIMIT:
        failures.append(f"hardware SER at most {SER_RATIO_LIMIT} times the model: "
                        f"{result.errors} against {result.model_errors} errors "
                        f"(ratio {result.ratio})")
    if failures:
        bench.fail(f"{mode.upper()} mode after a cold start at 0 ppm, noise "
                   f"{result.noise} TX units, counted from cycle {result.check_from}",
                   "every criterion", "; ".join(failures))


@cocotb.test()
async def test_ser_closed_dfe(dut):
    await closed_run(dut, "test_ser_closed_dfe", SEED, "dfe")


@cocotb.test()
async def test_ser_closed_mlse(dut):
    await closed_run(dut, "test_ser_closed_mlse", SEED + 1, "mlse")
