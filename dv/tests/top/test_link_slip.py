# =============================================================================
# test_link_slip.py : a locked lane made to slip after link-up
# =============================================================================

import cocotb

from nt_tb_adapt import (CAMPAIGN_MSE_LIMIT, RECOVERY_BOUND, SETTLE_CYCLES,
                         await_recovery, state_trace)
from nt_tb_channel import CLEAN_WORDS, LOCK_WINDOW, record, sequencer_start
from nt_tb_link import LINK_ALLOWANCE, SlipBench

RESULTS = "link_slip.json"
# o_link_up low by s + 2^(n+1) + 20 once one of the first two lock windows
# that count the fault's words is bad, n = CDR_LOCK1.WIN + 4. Every fault
# below closes the eye or saturates the votes for longer than a 16-cycle
# block inside those two windows, so the bound applies to each of them.
FALL_BOUND = 2 ** (LOCK_WINDOW + 4 + 1) + 20
UP_LIMIT = 24000            # cycles from SEQ_EN to a clean link-up
TRACK_BEFORE = 1024         # clean tracking before the fault
STEP_PPM = 150.0            # past the one-step limit of 97.7 ppm
STEP_CYCLES = 6000
JUMP_UI = {"jump": 0.5, "quarter": 0.25}
HOLD_AFTER = 2048           # tracking checked after the recovery
NEEDED = CLEAN_WORDS + SETTLE_CYCLES


def spans(bench, since):
    """(rise, fall) times of o_link_up from since."""
    out = []
    rise = None
    for when, link in zip(bench.times, bench.links):
        if when < since:
            continue
        if link and rise is None:
            rise = when
        elif not link and rise is not None:
            out.append((rise, when))
            rise = None
    if rise is not None:
        out.append((rise, None))
    return out


def offset_changes(bench, exempt, allowance=LINK_ALLOWANCE):
    """Link-ups whose checked words do not keep one far-end offset."""
    changes = []
    age = bench.link_age()
    low, high = exempt
    seen = None
    for position, when in enumerate(bench.times):
        if age[position] == 0:
            seen = None
            continue
        if age[position] <= allowance or low <= when <= high:
            continue
        offset = bench.offsets[position]
        if seen is None:
            seen = offset
        elif offset != seen:
            changes.append((when, seen, offset))
            seen = offset
    return changes


async def slip_run(dut, name, seed, fault):
    budget = (UP_LIMIT + NEEDED + TRACK_BEFORE + STEP_CYCLES + RECOVERY_BOUND
              + NEEDED + HOLD_AFTER + 1000)
    bench = SlipBench(dut, name, seed, budget)
    enable = await sequencer_start(bench, CAMPAIGN_MSE_LIMIT)

    # clean link-up, then some tracking
    up = await await_recovery(bench, enable, UP_LIMIT)
    if up is None:
        bench.fail(f"{name}: o_link_up with {NEEDED} error-free cycles within "
                   f"{UP_LIMIT} cycles of SEQ_EN (states {state_trace(bench)})",
                   "a clean link-up", "none")
    await bench.wait_for(lambda bench: bench.time >= up + NEEDED + TRACK_BEFORE,
                         NEEDED + TRACK_BEFORE)

    # fault
    start = bench.time + 1
    if fault == "step":
        bench.adc.ppm = STEP_PPM
        await bench.wait_for(lambda bench: bench.time >= start + STEP_CYCLES - 1,
                             STEP_CYCLES)
        bench.adc.ppm = 0.0
        end = bench.time + 1
    else:
        bench.adc.phase += JUMP_UI[fault]
        end = start

    # link down within the bound of the specification
    await bench.wait_for(lambda bench: bench.time >= start + FALL_BOUND,
                         FALL_BOUND + 1)
    fall = next((when for when, link in zip(bench.times, bench.links)
                 if when >= start and not link), None)
    dropped = fall is not None and fall <= start + FALL_BOUND
    recovered = await await_recovery(bench, end, RECOVERY_BOUND)
    if recovered is not None:
        await bench.wait_for(
            lambda bench: bench.time >= recovered + NEEDED + HOLD_AFTER,
            NEEDED + HOLD_AFTER + 1)

    # invariant outside the detection allowance of the fault
    exempt = (start, start + FALL_BOUND)
    bad = bench.bad_link_cycles(exempt=[exempt])
    moved = offset_changes(bench, exempt)
    during = [when for when in bench.bad_link_cycles(allowance=0)
              if start <= when <= start + FALL_BOUND]
    kept = [when for when, link in zip(bench.times, bench.links)
            if recovered is not None and when >= recovered and not link]
    failures = []
    if not dropped:
        failures.append(f"o_link_up low by s + 2^(n+1) + 20 = {start} + "
                        f"{FALL_BOUND} (n = {LOCK_WINDOW + 4}) after the {fault} "
                        f"at s = {start}: first low at {fall}")
    if recovered is None:
        failures.append(f"o_link_up with {NEEDED} error-free cycles within "
                        f"{RECOVERY_BOUND} cycles of the fault's end at {end}: none")
    if kept:
        failures.append(f"o_link_up high from the recovery at {recovered} to the end "
                        f"of the run at {bench.time}: low from {kept[0]}")
    if bad:
        failures.append(f"every host word error-free while o_link_up has been high "
                        f"for more than {LINK_ALLOWANCE} cycles, outside {exempt}: "
                        f"{len(bad)} cycles not clean, first {bad[:6]}")
    if moved:
        failures.append(f"one far-end offset per link-up (a slip drops o_link_up): "
                        f"(time, old, new) {moved[:4]}")
    if not bench.model_words:
        failures.append("host words compared with the closed lane model: none")

    figures = {"seed": seed, "fault": fault, "start": start, "end": end,
               "bound": FALL_BOUND, "up": up, "fall": fall, "dropped": dropped,
               "recovered": recovered,
               "recovery": None if recovered is None else recovered - end,
               "link_spans": str(spans(bench, up)[:12]),
               "bad_cycles": len(bad), "first_bad": bad[:4],
               "bad_in_bound": len(during),
               "bad_in_bound_span": [during[0], during[-1]] if during else None,
               "slips": str(bench.stream.slips[:8]),
               "states": str(state_trace(bench, since=start - 100)),
               "counts": bench.samples[-1][2:] if bench.samples else None,
               "integrator": {"before": bench.integrator_at(start - 1),
                              "fault_end": bench.integrator_at(end),
                              "recovered": (bench.integrator_at(recovered)
                                            if recovered is not None else None),
                              "end": bench.integrator_at(bench.time)},
               "integrator_after_fault": str([read for read in bench.integ
                                              if read[0] >= end][::8][:40]),
               "rate": round(bench.rate(), 1),
               "model_words": bench.model_words}
    record(RESULTS, name, figures)
    dut._log.info(f"{name}: {figures}")
    if failures:
        bench.fail(f"{name}: {fault} at {start}", "every criterion",
                   "; ".join(failures))


@cocotb.test()
async def test_link_slip_freq_step(dut):
    await slip_run(dut, "test_link_slip_freq_step", 1601, "step")


@cocotb.test()
async def test_link_slip_phase_jump(dut):
    await slip_run(dut, "test_link_slip_phase_jump", 1602, "jump")


@cocotb.test()
async def test_link_slip_phase_quarter(dut):
    await slip_run(dut, "test_link_slip_phase_quarter", 1603, "quarter")
