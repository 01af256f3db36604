# =============================================================================
# test_mode_switch.py : detector mode switches with the second DFE tap
# =============================================================================

import cocotb

from nt_ref import DFE_DEPTH, LAT_DEC, MODE_DFE, MODE_MLSE, SEAM_D
from nt_tb_channel import record
from nt_tb_echo import (MODES, TRACK, TRACK_WINDOW, EchoBench, describe,
                        echo_start)
from nt_tb_link import LINK_ALLOWANCE

RESULTS = "mode_switch.json"
SEED = 2301
UP_LIMIT = 24000            # cycles from SEQ_EN to link-up on the echo channel
SETTLED = 2048              # link-up held before the first switch
BETWEEN = (1200, 1800)      # cycles between switches
H2_AWAY = 4                 # h2 moved from zero in the MLSE to DFE commit
FROZEN_HOLD = 3 * TRACK_WINDOW
POLL = 256                  # cycles between LIVE reads while h2 drains

# A pending switch takes one adaptation window of the gear in force for every
# LSB of h2 and one more for every window on which h2 waits for T = c(m + 3).
# h2 never waits twice in a row, so the drain takes at most DRAIN_PER_LSB
# windows for every LSB of h2. The test allows each window 64 cycles for the
# visit round and settle.
DRAIN_WINDOW = TRACK_WINDOW + 64
DRAIN_PER_LSB = 2

# Words dropped by a single seamless switch at word s, Detector mode change
DROPPED = {MODE_MLSE: 1, MODE_DFE: 2 * SEAM_D + 1}


def seam_cycles(applied):
    """Cycles with o_rx_valid low for a switch applied in cycle c.

    Word s = c + 1 is the first with the new set, and the last word before
    the seam leaves the decoder in cycle s - 1 + DFE_DEPTH + LAT_DEC.
    """
    first = applied + 1 + DFE_DEPTH + LAT_DEC
    return list(range(first, first + SEAM_D + 1))


def seam_failures(bench, label, start, end, mode, wanted=None):
    """Failure lines of one seamless switch between cycles start and end.

    wanted gives the seam cycles where the cycle of the switch is known.
    Otherwise the seam must be one run of SEAM_D + 1 cycles.
    """
    failures = []
    low = [cycle for cycle in range(start, end) if not bench.links[cycle]]
    if low:
        failures.append(f"{label}: o_link_up high through the switch: low in "
                        f"{low[:4]}")
    invalid = [cycle for cycle in range(start, end) if not bench.valids[cycle]]
    if wanted is None and invalid:
        wanted = list(range(invalid[0], invalid[0] + SEAM_D + 1))
    if wanted is None or invalid != wanted:
        failures.append(f"{label}: o_rx_valid low in exactly {SEAM_D + 1} "
                        f"consecutive seam cycles"
                        + (f" {wanted[0]} to {wanted[-1]}" if wanted else "")
                        + f": low in {invalid[:12]}")
        return failures
    steps = bench.far_word_steps(start, end)
    after = [number for number, (cycle, _) in enumerate(steps) if cycle > wanted[-1]]
    across = steps[after[0]][1] if after else None
    others = [step for number, step in enumerate(steps)
              if step[1] != 1 and not (after and number == after[0])]
    if across != 1 + DROPPED[mode]:
        failures.append(f"{label}: far-end words from the last valid word before "
                        f"the seam to the first after it {1 + DROPPED[mode]} "
                        f"({DROPPED[mode]} dropped): {across}")
    if others:
        failures.append(f"{label}: consecutive far-end words elsewhere: "
                        f"(cycle, step) {others[:4]}")
    return failures


def steady_failures(bench, label, start, end):
    """Failure lines of a stretch with no seam: link, valid and word order."""
    failures = []
    low = [cycle for cycle in range(start, end) if not bench.links[cycle]]
    invalid = [cycle for cycle in range(start, end) if not bench.valids[cycle]]
    steps = [step for step in bench.far_word_steps(start, end) if step[1] != 1]
    if low or invalid or steps:
        failures.append(f"{label}: o_link_up and o_rx_valid high and consecutive "
                        f"far-end words: link low in {low[:4]}, valid low in "
                        f"{invalid[:4]}, (cycle, step) {steps[:4]}")
    return failures


def common_failures(bench, since):
    failures = []
    wrong = bench.wrong_words(since)
    if wrong:
        failures.append(f"every host word error-free while o_link_up has been "
                        f"high for more than {LINK_ALLOWANCE} cycles: "
                        f"{len(wrong)} words not clean, first in {wrong[:6]}")
    if not bench.model_words:
        failures.append("host words compared with the closed lane model: none")
    return failures


async def settle_link(bench, enable):
    rise = await bench.wait_link(SETTLED, UP_LIMIT + SETTLED)
    if rise is None:
        bench.fail(f"o_link_up within {UP_LIMIT} cycles of SEQ_EN in cycle "
                   f"{enable} on the echo channel from {describe(bench.start_set)}, "
                   f"held {SETTLED} cycles", "link-up",
                   f"none (polled states {bench.state_trace()[-10:]})")
    return rise


def model_span(bench, first, last):
    """(modes, h2 values) of the closed lane model in cycles first to last."""
    states = bench.model_live[first:last + 1]
    return {mode for mode, _, _ in states}, {h2 for _, h2, _ in states}


def model_drain(bench, since, h2):
    """(switch cycle or None, windows on which h2 waited) of the model."""
    trace = bench.model_live
    switch = next((cycle for cycle in range(since, len(trace))
                   if trace[cycle][0] == MODE_MLSE), None)
    end = len(trace) - 1 if switch is None else switch
    return switch, trace[end][2] - trace[min(since, end)][2]


async def drain(bench, label, since, h2):
    """Poll LIVE while a pending switch drains h2; returns the failures.

    Every read must show DFE mode and an h2 between the committed one and
    zero, moving toward zero, and the mode and h2 of the closed lane model
    in one of the cycles of the read, until one read shows MLSE mode with
    h2 = 0 within 2 |h2| windows of since. The model's switch comes at least
    |h2| windows after since, and its h2 waits on at most |h2| windows.
    """
    failures = []
    bound = since + DRAIN_PER_LSB * abs(h2) * DRAIN_WINDOW
    bench.max_cycles += bound + POLL - since
    reads = []
    previous = h2
    while bench.cycle < bound + POLL:
        await bench.run_cycles(POLL)
        first = bench.cycle
        mode, value = await bench.bank_mode_h2("LIVE")
        reads.append((bench.cycle, mode, value))
        modes, values = model_span(bench, first, bench.cycle)
        if mode not in modes or value not in values:
            failures.append(f"{label}: LIVE (mode, h2) read in cycles {first} to "
                            f"{bench.cycle} against the closed lane model: modes "
                            f"{sorted(modes)}, h2 {sorted(values)}, read "
                            f"{(mode, value)}")
            break
        if mode == MODE_MLSE:
            if value != 0:
                failures.append(f"{label}: LIVE in MLSE mode only with h2 = 0: "
                                f"h2 {value} in cycle {bench.cycle}")
            break
        toward = abs(value) <= abs(previous) and value * h2 >= 0
        if not toward:
            failures.append(f"{label}: LIVE h2 from {h2} toward zero while the "
                            f"switch is pending: {previous} then {value} in cycle "
                            f"{bench.cycle}")
            break
        previous = value
    done = next((cycle for cycle, mode, _ in reads if mode == MODE_MLSE), None)
    switch, waits = model_drain(bench, since, h2)
    if done is None or switch is None or switch > bound:
        failures.append(f"{label}: LIVE and the model in MLSE mode by {bound} "
                        f"({DRAIN_PER_LSB} x |h2| = {DRAIN_PER_LSB * abs(h2)} "
                        f"windows of {DRAIN_WINDOW} cycles after cycle {since}): "
                        f"model switch {switch} after {waits} waits, reads "
                        f"(cycle, mode, h2) {reads[-4:]}")
    elif switch - since < abs(h2) * TRACK_WINDOW:
        failures.append(f"{label}: model switch at least |h2| = {abs(h2)} windows "
                        f"of {TRACK_WINDOW} words after cycle {since}: {switch}")
    if waits > abs(h2):
        failures.append(f"{label}: model h2 waits for T at most |h2| = {abs(h2)} "
                        f"times: {waits}")
    return failures, reads, done, (switch, waits)


def finish(bench, name, figures, failures):
    figures.update({"seed": bench.seed, "rate": round(bench.rate(), 1),
                    "model_words": bench.model_words,
                    "states": str(bench.state_trace()[-24:]),
                    "slips": str(bench.stream.slips[:12])})
    record(RESULTS, name, figures)
    bench.dut._log.info(f"{name}: {figures}")
    if failures:
        bench.fail(name, "every criterion", "; ".join(failures))


@cocotb.test()
async def test_mode_switch_h2_zero(dut):
    """h2 frozen at 0: DFE to MLSE and back twice, every switch seamless."""
    name = "test_mode_switch_h2_zero"
    bench = EchoBench(dut, name, SEED, 40000, two_tap=False)
    enable = await echo_start(bench, freeze_h2=True)
    rise = await settle_link(bench, enable)
    rollbacks = (await bench.seq_status())["ROLLBACKS"]

    switches = []
    for mode in (MODE_MLSE, MODE_DFE, MODE_MLSE, MODE_DFE):
        applied, coef = await bench.commit_mode(mode)
        switches.append((applied, mode, coef))
        await bench.run_cycles(int(bench.rng.integers(*BETWEEN)))
    status = await bench.seq_status()

    failures = []
    ends = [applied for applied, _, _ in switches[1:]] + [bench.cycle]
    for (applied, mode, coef), end in zip(switches, ends):
        if coef.h2 != 0:
            failures.append(f"switch in cycle {applied} with h2 = 0 in the "
                            f"committed set: {describe(coef)}")
        failures += seam_failures(bench, f"switch to {MODES[mode]} applied in "
                                  f"cycle {applied}", applied, end, mode,
                                  seam_cycles(applied))
    if status["STATE"] != TRACK or status["ROLLBACKS"] != rollbacks:
        failures.append(f"SEQ_STATUS after the switches in TRACK with "
                        f"{rollbacks} rollbacks: {status}")
    failures += common_failures(bench, rise)
    finish(bench, name, {"rise": rise, "switches": str([(applied, mode) for
                                                         applied, mode, _ in switches]),
                         "set": describe(switches[0][2])}, failures)


@cocotb.test()
async def test_mode_switch_h2_drain(dut):
    """Large h2: DFE to MLSE drains h2 in DFE mode, then switches seamlessly."""
    name = "test_mode_switch_h2_drain"
    bench = EchoBench(dut, name, SEED + 1, 64000, two_tap=True)
    enable = await echo_start(bench)
    rise = await settle_link(bench, enable)
    rollbacks = (await bench.seq_status())["ROLLBACKS"]
    failures = []

    # DFE to MLSE with the adapted h2 in the committed set
    applied, coef = await bench.commit_mode(MODE_MLSE)
    if coef.h2 == 0:
        bench.fail(f"{name}: live h2 before the switch in cycle {applied}",
                   "not zero", describe(coef))

    # a read shows the banks as they were in its setup cycle
    await bench.run_cycles(2)
    committed = await bench.bank_mode_h2("COMMITTED")
    live = await bench.bank_mode_h2("LIVE")
    if committed != (MODE_MLSE, coef.h2) or live[0] != MODE_DFE:
        failures.append(f"COMMITTED (mode, h2) {(MODE_MLSE, coef.h2)} and LIVE "
                        f"in DFE mode after the commit applied in {applied}: "
                        f"{committed} and {live}")
    label = f"pending switch to MLSE from cycle {applied}, h2 {coef.h2}"
    lines, reads, done, (switch, waits) = await drain(bench, label, applied,
                                                      coef.h2)
    failures += lines
    await bench.run_cycles(int(bench.rng.integers(*BETWEEN)))
    failures += seam_failures(bench, label, applied, bench.cycle, MODE_MLSE)

    # MLSE to DFE with h2 not zero, seamless
    returned, back_set = await bench.commit_mode(MODE_DFE, h2_away=H2_AWAY)
    await bench.run_cycles(int(bench.rng.integers(*BETWEEN)))
    failures += seam_failures(bench, f"switch to DFE with h2 {back_set.h2} applied "
                              f"in cycle {returned}", returned, bench.cycle,
                              MODE_DFE, seam_cycles(returned))
    status = await bench.seq_status()
    if status["STATE"] != TRACK or status["ROLLBACKS"] != rollbacks:
        failures.append(f"SEQ_STATUS after the switches in TRACK with "
                        f"{rollbacks} rollbacks: {status}")
    failures += common_failures(bench, rise)
    finish(bench, name, {"rise": rise, "commit": applied,
                         "commit_set": describe(coef), "mlse_from": done,
                         "drain_cycles": None if done is None else done - applied,
                         "model_switch": switch, "drain_waits": waits,
                         "reads": str(reads[::4][:24]), "dfe_switch": returned,
                         "dfe_set": describe(back_set)}, failures)


@cocotb.test()
async def test_mode_switch_h2_frozen(dut):
    """h2 frozen: a DFE to MLSE commit with h2 not zero stays in DFE mode."""
    name = "test_mode_switch_h2_frozen"
    bench = EchoBench(dut, name, SEED + 2, 64000, two_tap=True)
    enable = await echo_start(bench, freeze_h2=True)
    rise = await settle_link(bench, enable)
    regs = bench.regs
    failures = []

    applied, coef = await bench.commit_mode(MODE_MLSE)
    if coef.h2 == 0:
        bench.fail(f"{name}: live h2 before the switch in cycle {applied}",
                   "not zero", describe(coef))
    await bench.run_cycles(FROZEN_HOLD)
    live = await bench.bank_mode_h2("LIVE")
    if live != (MODE_DFE, coef.h2):
        failures.append(f"LIVE (mode, h2) {FROZEN_HOLD} cycles after the commit "
                        f"applied in {applied} with ADAPT_FREEZE.H2 set: "
                        f"{(MODE_DFE, coef.h2)}, seen {live}")
    failures += steady_failures(bench, "pending switch with h2 frozen", applied,
                                bench.cycle)

    # the freeze cleared: h2 drains and the switch follows
    released = (await bench.write(regs.addr("ADAPT_FREEZE"), 0)).access_cycle + 1
    label = f"pending switch to MLSE after ADAPT_FREEZE.H2 cleared in {released}"
    lines, reads, done, (switch, waits) = await drain(bench, label, released,
                                                      coef.h2)
    failures += lines
    await bench.run_cycles(int(bench.rng.integers(*BETWEEN)))
    failures += seam_failures(bench, label, released, bench.cycle, MODE_MLSE)
    failures += common_failures(bench, rise)
    finish(bench, name, {"rise": rise, "commit": applied,
                         "commit_set": describe(coef), "released": released,
                         "mlse_from": done,
                         "drain_cycles": None if done is None else done - released,
                         "model_switch": switch, "drain_waits": waits,
                         "reads": str(reads[::4][:24])}, failures)
