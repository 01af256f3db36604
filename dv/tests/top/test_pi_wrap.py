# =============================================================================
# test_pi_wrap.py : interpolator code wrapping while every loop adapts
# =============================================================================

import cocotb
import numpy as np

from nt_tb_channel import (CDR_NOISE, COLD_START_RUN, PI_CODES, bring_up,
                           checker_failures, finish_figures, new_watch, record,
                           watch_until)

RESULTS = "pi_wrap.json"
SEED = 1201
WRAP_RUN = 4096             # checked cycles, about 29 wraps at 90 ppm
WRAPS_NEEDED = 2
NEAR_WRAP = 24              # cycles from a wrap to the host word it can touch


async def wrap_run(dut, name, seed, ppm):
    bench, result = new_watch(dut, name, seed, ppm, noise=CDR_NOISE,
                              max_cycles=COLD_START_RUN + WRAP_RUN + 2000)
    await bring_up(bench, main_en=True)
    await watch_until(bench, result, COLD_START_RUN,
                      stop=lambda: result.link_cycle is not None)
    if result.link_cycle is not None:
        await watch_until(bench, result, result.check_from)
        first = await bench.live_set()
        await watch_until(bench, result, result.check_from + WRAP_RUN)
        last = await bench.live_set()
        result.stepped = sum(int(a != b) for a, b in zip(first.bank_words(),
                                                          last.bank_words()))
    finish_figures(bench, result)

    # host words with errors near a wrap in the checked span
    codes = np.asarray(bench.pi_codes)
    wraps = np.flatnonzero(np.abs(np.diff(codes)) == PI_CODES - 1) + 1
    near = [(cycle, count) for cycle, count in bench.stream.error_words
            if np.any(np.abs(wraps - cycle) <= NEAR_WRAP)]
    result.errors_near_wraps = len(near)
    summary = result.summary()
    record(RESULTS, name, summary)
    dut._log.info(f"{name}: {summary}")

    failures = []
    if result.link_cycle is None or result.link_rises != 1:
        failures.append(f"o_link_up rises once and stays high: link-up at "
                        f"{result.link_cycle}, {result.link_rises} rises "
                        f"(states {result.states})")
    else:
        wraps_with_drift = result.wraps_down if ppm > 0 else result.wraps_up
        direction = "0 to 127" if ppm > 0 else "127 to 0"
        if wraps_with_drift < WRAPS_NEEDED:
            failures.append(f"at least {WRAPS_NEEDED} wraps from {direction} after "
                            f"link-up: {wraps_with_drift}")
        failures += checker_failures(result, literal=True)
        if near:
            failures.append(f"no host word with errors within {NEAR_WRAP} cycles of a "
                            f"wrap: (cycle, errors) {near[:6]}")
    if result.diverged:
        failures.append(f"divergence guard quiet: set at {result.diverge_cycles}")
    if failures:
        bench.fail(f"every coefficient adapting at {ppm:+g} ppm, noise {result.noise} "
                   f"TX units, checked from cycle {result.check_from}",
                   "every criterion", "; ".join(failures))


@cocotb.test()
async def test_pi_wrap_plus_90ppm(dut):
    await wrap_run(dut, "test_pi_wrap_plus_90ppm", SEED, 90.0)


@cocotb.test()
async def test_pi_wrap_minus_90ppm(dut):
    await wrap_run(dut, "test_pi_wrap_minus_90ppm", SEED + 1, -90.0)
