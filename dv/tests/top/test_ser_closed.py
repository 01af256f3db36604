# =============================================================================
# test_ser_closed.py : lane SER with the clock and adaptation loops closed
# =============================================================================

from dataclasses import replace

import cocotb

from nt_floatrx import echo_channel
from nt_ref import MODE_MLSE
from nt_tb import N_SYM
from nt_tb_channel import (COLD_START_CYCLES, COLD_START_RUN, bring_up,
                           checker_failures, finish_figures, new_watch, record,
                           record_with_model, watch_until)
from nt_tb_echo import TRACK_WINDOW

RESULTS = "ser_closed.json"
SEED = 1301
SYMBOLS = 2_000_000
SER_RATIO_LIMIT = 1.2
SETTLE_AFTER_LINK = 4096
MODE_DELAY = 64             # MLSE mode in force to the first counted word
DFE_TAPS = 2                # DFE taps of the reference receiver in DFE mode
DRAIN_POLL = 64
DRAIN_VISIT = 64            # visit round of the update engine, per window
DRAIN_SPACING = TRACK_WINDOW + DRAIN_VISIT
DRAIN_PER_LSB = 2           # windows at most for every LSB of h2

# A pending switch steps h2 by one LSB at every visit but those on which it
# waits for T = c(m + 3), and it never waits twice in a row, so the drain
# takes between |h2| and 2 |h2| windows. Each window is allowed DRAIN_VISIT
# cycles for its visit round and settle, and the last read one poll more.


def drain_limit(h2):
    return DRAIN_PER_LSB * abs(h2) * DRAIN_SPACING + DRAIN_POLL


async def mlse_in_force(bench, result, live):
    """Commit the live set in MLSE mode; returns the cycle LIVE reads it.

    A set with h2 not zero runs in DFE mode while h2 drains, so LIVE is read
    until it shows MLSE mode. Returns None if it does not within the drain
    limit. The watchdog is moved on by the limit, which the cold-start
    budget does not hold.
    """
    regs = bench.regs
    await bench.commit_set(replace(live, mode=MODE_MLSE))
    result.commit_cycle = bench.cycle
    limit = bench.cycle + drain_limit(live.h2)
    bench.max_cycles += drain_limit(live.h2)
    while bench.cycle <= limit:
        word = await bench.read_now(regs.bank("LIVE", "CFG"))
        if regs.get("BANK_CFG", "MODE", word) == MODE_MLSE:
            result.drain_cycles = bench.cycle - result.commit_cycle
            result.drain_windows = round(result.drain_cycles / DRAIN_SPACING, 1)
            return bench.cycle
        await watch_until(bench, result, bench.cycle + DRAIN_POLL)
    return None


async def closed_run(dut, name, seed, mode, ppm=0.0, channel=None):
    """Cold start from the reset set, then SYMBOLS counted with the loops closed.

    h2 adapts from the start. In DFE mode the reference is the receiver
    with 24 FFE taps and DFE_TAPS DFE taps, and in MLSE mode the 1+aD
    Viterbi detector.
    """
    taps = DFE_TAPS if mode == "dfe" else 1
    bench, result = new_watch(dut, name, seed, ppm, mode=mode, dfe_taps=taps,
                              channel=channel,
                              max_cycles=COLD_START_RUN + SYMBOLS // N_SYM + 2000)
    result.channel = "echo" if channel is not None else "reference"
    await bring_up(bench, free_h2=True)

    # cold start, then the counted span once the budget has passed
    await watch_until(bench, result, COLD_START_RUN, check_delay=None,
                      stop=lambda: result.link_cycle is not None)
    if result.link_cycle is None:
        finish_figures(bench, result)
        record(RESULTS, name, result.summary())
        bench.fail(f"{mode.upper()} run at {ppm:+g} ppm: o_link_up within "
                   f"{COLD_START_RUN} cycles of reset (states {result.states})",
                   "link-up", "none")
    start = max(result.link_cycle + SETTLE_AFTER_LINK, COLD_START_CYCLES)
    await watch_until(bench, result, start)
    adapted = await bench.live_set()
    result.adapted = str(adapted)

    # MLSE: the adapted live set committed back with the detector mode changed
    failures = []
    if mode == "mlse":
        result.mlse_cycle = await mlse_in_force(bench, result, adapted)
        if result.mlse_cycle is None:
            failures.append(f"LIVE in MLSE mode within {drain_limit(adapted.h2)} "
                            f"cycles ({DRAIN_PER_LSB} x |h2| windows and a poll) "
                            f"of the commit in {result.commit_cycle} (h2 "
                            f"{adapted.h2}): still DFE mode")
        elif result.drain_cycles < abs(adapted.h2) * TRACK_WINDOW:
            failures.append(f"drain of h2 {adapted.h2} at least |h2| windows of "
                            f"{TRACK_WINDOW} words: MLSE mode read "
                            f"{result.drain_cycles} cycles after the commit")
    result.check_from = bench.cycle + MODE_DELAY
    end = bench.cycle + MODE_DELAY + SYMBOLS // N_SYM + 200
    await watch_until(bench, result, end, keep_adc=True,
                      stop=lambda: bench.stream.symbols >= SYMBOLS)
    live = await bench.live_set()
    result.live = str(live)
    finish_figures(bench, result)

    # double-precision receiver on the same samples
    record_with_model(bench, result, mode, RESULTS, name, dfe_taps=taps)

    failures += checker_failures(result, literal=False)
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
        reference = f"{taps} DFE taps" if mode == "dfe" else "the Viterbi detector"
        bench.fail(f"{mode.upper()} mode after a cold start at {ppm:+g} ppm on the "
                   f"{result.channel} channel, h2 free, noise {result.noise} TX units, "
                   f"counted from cycle {result.check_from}, receiver with {reference}",
                   "every criterion", "; ".join(failures))


@cocotb.test()
async def test_ser_closed_dfe(dut):
    await closed_run(dut, "test_ser_closed_dfe", SEED, "dfe")


@cocotb.test()
async def test_ser_closed_mlse(dut):
    await closed_run(dut, "test_ser_closed_mlse", SEED + 1, "mlse")


@cocotb.test()
async def test_ser_closed_dfe_plus_90ppm(dut):
    await closed_run(dut, "test_ser_closed_dfe_plus_90ppm", SEED + 2, "dfe", ppm=90.0)


@cocotb.test()
async def test_ser_closed_dfe_minus_90ppm(dut):
    await closed_run(dut, "test_ser_closed_dfe_minus_90ppm", SEED + 3, "dfe", ppm=-90.0)


@cocotb.test()
async def test_ser_closed_dfe_echo(dut):
    await closed_run(dut, "test_ser_closed_dfe_echo", SEED + 4, "dfe",
                     channel=echo_channel())
