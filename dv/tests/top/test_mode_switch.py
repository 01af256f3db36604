# =============================================================================
# test_mode_switch.py : detector mode switches with the second DFE tap
# =============================================================================

import cocotb

from nt_ref import DFE_DEPTH, LAT_DEC, MODE_DFE, MODE_MLSE, SEAM_D
from nt_tb_channel import record
from nt_tb_echo import (MODES, STAGE1, STAGE_DWELL, STAGE_TIMEOUT, TRACK,
                        EchoBench, describe, echo_start)
from nt_tb_link import LINK_ALLOWANCE

RESULTS = "mode_switch.json"
SEED = 2301
UP_LIMIT = 24000            # cycles from SEQ_EN to link-up on the echo channel
SETTLED = 2048              # link-up held before the first switch
BETWEEN = (1200, 1800)      # cycles between switches

# After a reacquire in cycle c, o_link_up is low from c + 1 to c + G and high
# again by c + T_A + 1, G the stage dwell and T_A the stage timeout of the
# active profile (nt_seq Start-up and Recovery, section Reacquire)
RETURN_EARLIEST = STAGE_DWELL + 1
RETURN_LATEST = STAGE_TIMEOUT + 1

H2_AWAY = 4                 # h2 moved from zero in the MLSE to DFE commit
STAGE1_INTO = 600           # cycles of STAGE1 before the reacquiring commit
STAGE1_H2 = 2               # h2 of that commit, which MLSE mode does not use

# Words dropped by a single seamless switch at word s, Detector mode change
DROPPED = {MODE_MLSE: 1, MODE_DFE: 2 * SEAM_D + 1}


def seam_cycles(applied):
    """Cycles with o_rx_valid low for a switch applied in cycle c.

    Word s = c + 1 is the first with the new set, and the last word before
    the seam leaves the decoder in cycle s - 1 + DFE_DEPTH + LAT_DEC.
    """
    first = applied + 1 + DFE_DEPTH + LAT_DEC
    return list(range(first, first + SEAM_D + 1))


def seamless_failures(bench, applied, mode, end):
    """Failure lines of one seamless switch applied in cycle applied."""
    failures = []
    label = f"switch to {MODES[mode]} applied in cycle {applied}"
    low = [cycle for cycle in range(applied, end) if not bench.links[cycle]]
    if low:
        failures.append(f"{label}: o_link_up high through the switch: low in "
                        f"{low[:4]}")
    invalid = [cycle for cycle in range(applied, end) if not bench.valids[cycle]]
    wanted = seam_cycles(applied)
    if invalid != wanted:
        failures.append(f"{label}: o_rx_valid low exactly in the {SEAM_D + 1} "
                        f"seam cycles {wanted[0]} to {wanted[-1]}: low in "
                        f"{invalid[:12]}")
    steps = bench.far_word_steps(applied, end)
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
        failures += seamless_failures(bench, applied, mode, end)
    if status["STATE"] != TRACK or status["ROLLBACKS"] != rollbacks:
        failures.append(f"SEQ_STATUS after the switches in TRACK with "
                        f"{rollbacks} rollbacks: {status}")
    failures += common_failures(bench, rise)
    finish(bench, name, {"rise": rise, "switches": str([(applied, mode) for
                                                         applied, mode, _ in switches]),
                         "set": describe(switches[0][2])}, failures)


@cocotb.test()
async def test_mode_switch_h2_reacquire(dut):
    """Large h2: DFE to MLSE reacquires in STAGE1, MLSE to DFE is seamless."""
    name = "test_mode_switch_h2_reacquire"
    bench = EchoBench(dut, name, SEED + 1, 64000, two_tap=True)
    enable = await echo_start(bench)
    rise = await settle_link(bench, enable)
    failures = []

    # DFE to MLSE with the adapted h2 in the committed set
    applied, coef = await bench.commit_mode(MODE_MLSE)
    if coef.h2 == 0:
        bench.fail(f"{name}: live h2 before the switch in cycle {applied}",
                   "not zero", describe(coef))
    await bench.run_cycles(2)
    state = await bench.read_state()
    if bench.links[applied] != 1 or any(bench.links[applied + 1:bench.cycle + 1]):
        failures.append(f"o_link_up high in the cycle c = {applied} in which the "
                        f"commit is applied and low from c + 1: "
                        f"{bench.links[applied - 1:applied + 6]} from c - 1")
    if state != STAGE1:
        failures.append(f"SEQ_STATUS.STATE read after the commit applied in "
                        f"{applied}: {STAGE1} (STAGE1), seen {state}")

    # o_link_up back within the bound of the reacquire
    back = await bench.wait_link(1, applied + RETURN_LATEST - bench.cycle)
    if back is None or not (applied + RETURN_EARLIEST <= back
                            <= applied + RETURN_LATEST):
        failures.append(f"o_link_up low from c + 1 to c + {STAGE_DWELL} (STAGE1 "
                        f"dwell) and high again by c + {RETURN_LATEST} (STAGE1 "
                        f"timeout {STAGE_TIMEOUT} + 1), c = {applied}: back in "
                        f"{back}")
        finish(bench, name, {"rise": rise, "reacquire": applied, "back": back,
                             "set": describe(coef)},
               failures + common_failures(bench, rise))
        return
    await bench.run_cycles(int(bench.rng.integers(*BETWEEN)) + SETTLED)

    # MLSE to DFE with h2 not zero, seamless. In MLSE mode the FFE has taken
    # over the second post-cursor and h2 adapts toward zero, so the commit
    # moves it away by a few codes, which leaves the eye open.
    returned, back_set = await bench.commit_mode(MODE_DFE, h2_away=H2_AWAY)
    if back_set.h2 == 0:
        failures.append(f"MLSE to DFE switch in cycle {returned} with h2 not "
                        f"zero in the committed set: {describe(back_set)}")
    await bench.run_cycles(int(bench.rng.integers(*BETWEEN)))
    failures += seamless_failures(bench, returned, MODE_DFE, bench.cycle)
    status = await bench.seq_status()
    if status["STATE"] != TRACK:
        failures.append(f"SEQ_STATUS.STATE after the MLSE to DFE switch: "
                        f"TRACK, seen {status}")
    failures += common_failures(bench, rise)
    finish(bench, name, {"rise": rise, "reacquire": applied,
                         "reacquire_set": describe(coef), "back": back,
                         "return_cycles": back - applied - 1,
                         "dfe_switch": returned,
                         "dfe_set": describe(back_set)}, failures)


@cocotb.test()
async def test_mode_switch_h2_reacquire_stage1(dut):
    """DFE to MLSE with h2 not zero during the STAGE1 of bring-up.

    The one-tap set suits MLSE mode, so the lane could leave STAGE1 at the
    end of its first dwell, and only the restarted dwell keeps o_link_up low
    up to c + G.
    """
    name = "test_mode_switch_h2_reacquire_stage1"
    bench = EchoBench(dut, name, SEED + 2, 48000, two_tap=False)
    enable = await echo_start(bench, freeze_h2=True)
    failures = []

    entered = await bench.wait_state({STAGE1}, UP_LIMIT)
    if entered is None:
        bench.fail(f"{name}: STAGE1 within {UP_LIMIT} cycles of SEQ_EN in cycle "
                   f"{enable}", "STAGE1", f"none ({bench.state_trace()[-10:]})")
    await bench.run_cycles(STAGE1_INTO)
    before = await bench.seq_status()
    applied, coef = await bench.commit_mode(MODE_MLSE, h2_away=STAGE1_H2)
    if before["STATE"] != STAGE1 or coef.h2 == 0:
        bench.fail(f"{name}: state and live h2 before the commit applied in "
                   f"{applied}", "STAGE1 and h2 not zero",
                   f"{before}, {describe(coef)}")
    await bench.run_cycles(2)
    state = await bench.read_state()
    if state != STAGE1:
        failures.append(f"SEQ_STATUS.STATE read after the commit applied in "
                        f"{applied}: {STAGE1} (STAGE1), seen {state}")

    # the dwell runs again from c + 1, so no link-up before c + G + 1
    back = await bench.wait_link(1, applied + RETURN_LATEST - bench.cycle)
    early = [cycle for cycle in range(applied, applied + RETURN_EARLIEST)
             if cycle < len(bench.links) and bench.links[cycle]]
    if early or back is None or back > applied + RETURN_LATEST:
        failures.append(f"o_link_up low from c + 1 to c + {STAGE_DWELL} (STAGE1 "
                        f"dwell run again) and high by c + {RETURN_LATEST}, "
                        f"c = {applied}: high in {early[:4]}, back in {back}")
    if back is not None:
        await bench.run_cycles(SETTLED)
    status = await bench.seq_status()
    if status["ROLLBACKS"] != before["ROLLBACKS"] or status["TIMEOUTS"] != before["TIMEOUTS"]:
        failures.append(f"SEQ_STATUS counts unchanged by the reacquire: "
                        f"{before} before, {status} after")
    failures += common_failures(bench, 0)
    finish(bench, name, {"stage1": entered, "reacquire": applied,
                         "reacquire_set": describe(coef), "back": back,
                         "return_cycles": None if back is None else back - applied - 1},
           failures)
