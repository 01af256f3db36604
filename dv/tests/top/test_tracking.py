# =============================================================================
# test_tracking.py : long tracking run with the loops closed
# =============================================================================

import cocotb
import numpy as np

from nt_tb_channel import (CDR_NOISE, COLD_START_RUN, RESET_CYCLES, bring_up,
                           checker_failures, finish_figures,
                           new_watch, record, watch_until)

RESULTS = "tracking.json"
SEED = 1401
TRACK_CYCLES = 100_000      # from link-up
REFERENCE_DELAY = 4096      # link-up to the reference phase and set
REFERENCE_SPAN = 1024
READ_PERIOD = 2048
PHASE_BOUND = 8             # PI steps from the reference phase
TAP_BOUND = 16              # codes from the reference set
VGA_BOUND = 4
CODE_MIN, CODE_MAX = -512, 511
A_MAX = 255


def set_failures(reference, seen, cycle):
    failures = []
    if (seen.mode, seen.main_pos) != (reference.mode, reference.main_pos):
        failures.append(f"mode and m at cycle {cycle}: {seen.mode}, {seen.main_pos}")
    pairs = ([(f"c({k})", reference.ffe[k], seen.ffe[k]) for k in range(len(seen.ffe))]
             + [("h1", reference.h1, seen.h1), ("a", reference.a, seen.a)]
             + [(f"L({q})", reference.level[q], seen.level[q]) for q in range(4)])
    for name, old, new in pairs:
        if abs(new - old) > TAP_BOUND:
            failures.append(f"{name} at cycle {cycle}: {new} against {old} at the reference")
        if name != "a" and new in (CODE_MIN, CODE_MAX):
            failures.append(f"{name} at its clamp at cycle {cycle}: {new}")
    if seen.a == A_MAX:
        failures.append(f"a at its clamp at cycle {cycle}")
    if abs(seen.vga - reference.vga) > VGA_BOUND:
        failures.append(f"VGA code at cycle {cycle}: {seen.vga} against {reference.vga}")
    return failures


async def tracking_run(dut, name, seed, ppm):
    bench, result = new_watch(dut, name, seed, ppm, noise=CDR_NOISE,
                              max_cycles=COLD_START_RUN + TRACK_CYCLES + 4000,
                              follow=True)
    regs = bench.regs
    await bring_up(bench, main_en=True)
    await watch_until(bench, result, COLD_START_RUN,
                      stop=lambda: result.link_cycle is not None)
    failures = []
    sets = []
    seq_start = None
    if result.link_cycle is not None:
        end = result.link_cycle + TRACK_CYCLES
        await watch_until(bench, result, result.link_cycle + REFERENCE_DELAY)
        seq_start = await bench.read_now(regs.addr("SEQ_STATUS"))
        while bench.cycle < end:
            sets.append((bench.cycle, await bench.live_set()))
            await watch_until(bench, result, min(end, bench.cycle + READ_PERIOD))
        sets.append((bench.cycle, await bench.live_set()))
        seq_end = await bench.read_now(regs.addr("SEQ_STATUS"))
    finish_figures(bench, result)

    if result.link_cycle is not None:
        # sampling phase against the far-end symbols, per ADC word
        reference_cycle = result.link_cycle + REFERENCE_DELAY
        relative = np.asarray(bench.relative[reference_cycle + RESET_CYCLES:])
        centre = float(np.mean(relative[:REFERENCE_SPAN]))
        excursion = np.abs(relative - centre)
        worst = int(np.argmax(excursion))
        result.phase_centre = round(centre, 2)
        result.phase_excursion = round(float(excursion[worst]), 2)
        if excursion[worst] > PHASE_BOUND:
            failures.append(f"sampling phase within {PHASE_BOUND} PI steps of "
                            f"{centre:.1f}: {relative[worst]:.1f} at cycle "
                            f"{reference_cycle + worst}")
        for cycle, seen in sets[1:]:
            failures += set_failures(sets[0][1], seen, cycle)
        result.reference_set = str(sets[0][1])
        result.final_set = str(sets[-1][1])
        moved = {}
        for field in ("ROLLBACKS", "FALLBACKS", "TIMEOUTS"):
            moved[field] = (regs.get("SEQ_STATUS", field, seq_end)
                            - regs.get("SEQ_STATUS", field, seq_start))
        result.sequencer_events = str(moved)
        if any(moved.values()):
            failures.append(f"no rollback, fallback or timeout in tracking: {moved}")
        if result.link_rises != 1:
            failures.append(f"o_link_up stays high: {result.link_rises} rises")
        if bench.cycle - result.link_cycle < TRACK_CYCLES:
            failures.append(f"{TRACK_CYCLES} cycles from link-up: {bench.cycle - result.link_cycle}")
        failures += checker_failures(result, literal=True)
    else:
        failures.append(f"o_link_up within {COLD_START_RUN} cycles: none "
                        f"(states {result.states})")
    if result.diverged:
        failures.append(f"divergence guard quiet: set at {result.diverge_cycles}")
    summary = result.summary()
    record(RESULTS, name, summary)
    dut._log.info(f"{name}: {summary}")
    if failures:
        bench.fail(f"tracking at {ppm:+g} ppm, noise {result.noise} TX units, every "
                   f"coefficient but c(m-1) adapting, link-up at {result.link_cycle}",
                   "every criterion", "; ".join(failures[:12]))


@cocotb.test()
async def test_tracking_plus_90ppm(dut):
    await tracking_run(dut, "test_tracking_plus_90ppm", SEED, 90.0)


@cocotb.test()
async def test_tracking_minus_90ppm(dut):
    await tracking_run(dut, "test_tracking_minus_90ppm", SEED + 1, -90.0)
