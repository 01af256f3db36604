# =============================================================================
# test_faults.py : snapshots under faults, recurring faults and restarts
# =============================================================================

import cocotb

from nt_ref import RESET_SET
from nt_regmap import PROFILE_RESET
from nt_tb_adapt import (CAMPAIGN_MSE_LIMIT, COLD_START_LIMIT, LATE_WAIT,
                         RECOVERY_BOUND, STATE_NAME, AdaptBench, amplitude_drop,
                         await_recovery, bring_up, configure_sequencer,
                         recover, signal_loss, stuck_slice)
from nt_tb_channel import RESET_CYCLES, SequencerBench, sequencer_start
from nt_tb_loops import STATE_CODE

SEED = 907
# the ADC phase does not follow the PI code in the campaign of three, so its
# channel has no ISI and the CDR votes balance
FIR = {"pre": 0, "main": 21, "post1": 0, "post2": 0}
MSE_LIMIT = 1024
SNAP_INTERVAL = 4           # 1024 cycles
SNAP_CLEAN = 1              # 256 cycles
MSE_WIN = 2
FAULT_CYCLES = 2000
CAMPAIGN = 3

# Snapshot timing of the channel tests
SIGDET_WIN = 4              # reset SIGDET.WIN
LOCK_WIN = 2                # CDR_LOCK1.WIN written by sequencer_start
PIPE_DEPTH = 32
LEAD = 8                    # fault start before the predicted capture
DROP = 0.25
DROP_CYCLES = 400
LOSS_CYCLES = 600

# Recurring faults
MAX_ROLLBACK = 4
RECUR_DELAY = 64            # fault start after the link comes up
RECUR_LOSS = 600            # two signal detect windows and more
RESET_SET_WORDS = RESET_SET.bank_words()
RESTART_LEAD = 150          # the reads before a restart take about 75 cycles
VGA_WORD = 30


# =============================================================================
# Helpers
# =============================================================================
def snap_registers(regs):
    """Short capture interval and clean period on the fast profile."""
    snap = SNAP_INTERVAL | SNAP_CLEAN << 8
    monitor = regs.put("MON_CTRL", "MSE_WIN", MSE_WIN)
    monitor = regs.put("MON_CTRL", "EYE_DWELL", 4, monitor)
    return [(regs.addr("PROF_SNAP", 1), snap), (regs.addr("MON_CTRL"), monitor)]


def snap_timing(snap_interval=SNAP_INTERVAL, snap_clean=SNAP_CLEAN,
                mse_win=MSE_WIN):
    """Capture interval and clean period P of the sequencer rules."""
    slowest = max(mse_win, LOCK_WIN, SIGDET_WIN)
    return (snap_interval * 256,
            max(snap_clean * 256, 2 ** (slowest + 5) + PIPE_DEPTH))


def coef_words(bank):
    """Bank words without the VGA and CTLE word, which adapts before STAGE0."""
    return [word for index, word in enumerate(bank) if index != VGA_WORD]


def differing(seen, wanted):
    return {index: (hex(wanted[index]), hex(seen[index]))
            for index in range(len(wanted)) if seen[index] != wanted[index]}


async def wait_link(bench, limit, what):
    """Run until o_link_up rises; returns the time of its first cycle."""
    rises = len(bench.link_rises)
    reached = await bench.wait_for(
        lambda bench: len(bench.link_rises) > rises, limit)
    if reached is None:
        bench.fail(f"{what}: o_link_up within {limit} cycles (states "
                   f"{named(bench.state_trace())})", "high", "low")
    return bench.link_rises[-1]


def named(trace):
    return [(when, STATE_NAME.get(state, state)) for when, state in trace]


async def stable_lastgood(bench, wanted, until, what):
    """LASTGOOD equals wanted now and again at time until."""
    while True:
        seen = await bench.read_bank("LASTGOOD")
        bench.expect(seen == wanted, f"{what} at {bench.time} (states "
                     f"{named(bench.state_trace(bench.time - 3000))})",
                     "the set promoted before the fault",
                     f"(word, expected, seen) {differing(seen, wanted)}")
        if bench.time >= until:
            return
        await bench.wait_for(lambda bench: bench.time >= until,
                             until - bench.time)


async def first_promotion(bench, up, interval, clean):
    """LASTGOOD after the first promotion of a TRACK entry at time up."""
    await bench.wait_for(lambda bench: bench.time >= up + interval + clean + 8,
                         interval + clean + 8)
    committed = await bench.read_bank("COMMITTED")
    promoted = await bench.read_bank("LASTGOOD")
    bench.expect(promoted != committed and bench.link_rises[-1] == up,
                 f"LASTGOOD after the promotion due at "
                 f"{up + interval + clean} (link up at {up})",
                 "different from COMMITTED, TRACK held",
                 f"equal {promoted == committed}, link rises "
                 f"{bench.link_rises[-3:]}")
    return promoted


async def late_link(bench, what, misses):
    """Link up within the bound, or noted as a miss and waited for longer."""
    rises = len(bench.link_rises)
    since = bench.time
    reached = await bench.wait_for(
        lambda bench: len(bench.link_rises) > rises, RECOVERY_BOUND)
    if reached is None:
        misses.append(f"{what}: o_link_up within {RECOVERY_BOUND} cycles of "
                      f"{since}, none (states "
                      f"{named(bench.state_trace(since - 64))}, PI code every "
                      f"1,024 cycles {pi_trace(bench, since)})")
        reached = await bench.wait_for(
            lambda bench: len(bench.link_rises) > rises, LATE_WAIT)
    if reached is None:
        bench.fail(f"{what}: o_link_up within {RECOVERY_BOUND + LATE_WAIT} "
                   f"cycles (earlier: {misses})", "high", "low")
    return bench.link_rises[-1]


def pi_trace(bench, since):
    first = since - bench.time + len(bench.pi_codes)
    return bench.pi_codes[max(first, 0)::1024]


async def amplitude_drop_for(bench, cycles):
    """ADC amplitude cut to DROP from the next cycle for a number of cycles."""
    saved = bench.adc.gain.copy()

    def begin(bench):
        bench.forces.pop("drop")
        bench.adc.gain = saved * DROP

    def end(bench):
        bench.forces.pop("drop")
        bench.adc.gain = saved

    bench.forces["drop"] = begin
    await bench.run(cycles)
    bench.forces["drop"] = end
    await bench.step()


async def signal_loss_for(bench, cycles):
    def begin(bench):
        bench.forces.pop("loss")
        bench.adc.signal_on = False

    def end(bench):
        bench.forces.pop("loss")
        bench.adc.signal_on = True

    bench.forces["loss"] = begin
    await bench.run(cycles)
    bench.forces["loss"] = end
    await bench.step()


# =============================================================================
# Divergence that begins just before a capture
# =============================================================================
@cocotb.test()
async def test_fault_before_capture(dut):
    """A candidate captured after the fault began is never promoted."""
    bench = SequencerBench(dut, "test_fault_before_capture", SEED,
                           max_cycles=150000)
    regs = bench.regs
    # the tracking gear off, so that the live set keeps moving between
    # captures and a wrong promotion shows in LASTGOOD
    adapt = PROFILE_RESET[1]["PROF_ADAPT"]
    for field in ("TRK_WIN", "TRK_DZ", "TRK_SLICE"):
        adapt = regs.put("PROF_ADAPT", field, 0, adapt)
    extra = snap_registers(regs) + [(regs.addr("PROF_ADAPT", 1), adapt)]
    await sequencer_start(bench, CAMPAIGN_MSE_LIMIT, extra=extra)
    interval, clean = snap_timing()
    start = await wait_link(bench, COLD_START_LIMIT, "cold start")
    promoted = await first_promotion(bench, start, interval, clean)
    misses = []

    # a signal loss that starts inside the clean period of the next candidate
    capture = start + 2 * interval
    await stable_lastgood(bench, promoted, capture - 70, "LASTGOOD before the "
                          "fault")
    await bench.wait_for(lambda bench: bench.time >= capture + clean // 2 - 1,
                         interval + clean)
    inside = bench.time + 1
    await signal_loss_for(bench, LOSS_CYCLES)
    stimulus = (f"signal loss from {inside} for {LOSS_CYCLES} cycles, inside "
                f"the clean period of the capture due at {capture}, promotion "
                f"due at {capture + clean}")
    bench.expect(bench.link_rises[-1] == start,
                 f"{stimulus}: TRACK held from {start} up to the fault",
                 "one TRACK entry", bench.link_rises)
    await stable_lastgood(bench, promoted, bench.time, f"{stimulus}: LASTGOOD")

    # back up, a new promotion, then the fault LEAD cycles before a capture
    back = await late_link(bench, stimulus, misses)
    promoted = await first_promotion(bench, back, interval, clean)
    capture = back + 2 * interval
    live = await bench.read_bank("LIVE")
    bench.expect(coef_words(live) != coef_words(promoted),
                 "LIVE before the second capture", "moved from LASTGOOD",
                 "equal, so a wrong promotion would not show")
    await stable_lastgood(bench, promoted, capture - LEAD - 70,
                          "LASTGOOD before the fault")
    status = await bench.seq_status()
    await bench.wait_for(lambda bench: bench.time >= capture - LEAD - 1,
                         interval)
    fault_start = bench.time + 1
    await amplitude_drop_for(bench, DROP_CYCLES)
    stimulus = (f"signal cut to a quarter from {fault_start} for "
                f"{DROP_CYCLES} cycles, capture due at {capture}")
    bench.expect(bench.link_rises[-1] == back,
                 f"{stimulus}: TRACK held from {back} up to the fault",
                 "one TRACK entry", bench.link_rises)
    after = await bench.seq_status()
    bench.expect(after["ROLLBACKS"] + after["FALLBACKS"]
                 > status["ROLLBACKS"] + status["FALLBACKS"],
                 f"{stimulus}: rollback (states "
                 f"{named(bench.state_trace(fault_start - 64))})",
                 f"more than {status['ROLLBACKS']}", after["ROLLBACKS"])
    await bench.wait_for(lambda bench: bench.time >= capture + clean + 8,
                         clean)
    await stable_lastgood(bench, promoted, bench.time, f"{stimulus}: LASTGOOD")

    # and the lane recovers
    recovered = await await_recovery(bench, bench.time, RECOVERY_BOUND)
    if recovered is None:
        misses.append(f"{stimulus}: link up and error-free within "
                      f"{RECOVERY_BOUND} cycles, none (states "
                      f"{named(bench.state_trace(fault_start - 64))}, PI code "
                      f"every 1,024 cycles from the fault "
                      f"{pi_trace(bench, fault_start)})")
    bench.expect(not misses, "recovery after each fault", "within "
                 f"{RECOVERY_BOUND} cycles", "; ".join(misses))


# =============================================================================
# Fault campaign
# =============================================================================
@cocotb.test()
async def test_fault_campaign(dut):
    """Signal loss, a stuck slice and an amplitude drop, in random order."""
    bench = AdaptBench(dut, "test_fault_campaign", SEED + 1,
                       max_cycles=40000)
    await bench.start()
    await bench.commit_loopback_set()
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT)
    await bring_up(bench, 5000, "start-up")
    await bench.run(600)

    kinds = ["signal loss", "stuck slice", "amplitude drop"]
    order = [kinds[index] for index in bench.rng.permutation(len(kinds))]
    results = []
    for number, kind in enumerate(order[:CAMPAIGN]):
        if kind == "signal loss":
            fault = signal_loss
        elif kind == "stuck slice":
            slice_index = int(bench.rng.integers(0, 32))
            code = int(bench.rng.integers(-128, 128))
            kind = f"slice {slice_index} stuck at {code}"
            fault = stuck_slice(slice_index, code)
        else:
            fault = amplitude_drop
        start = bench.cycle + 1
        bench.fault = fault
        await bench.watch(FAULT_CYCLES)
        bench.fault = None
        label = (f"injection {number} ({kind}, cycles {start} to "
                 f"{bench.cycle})")
        track, clean = await recover(bench, start, label)
        results.append((kind, start, track, clean, clean - start))
        dut._log.info(f"{label}: TRACK polled at {track}, error-free window "
                      f"from {clean}, {clean - start} cycles after the start")
        await bench.run(200)

    status = await bench.seq_status()
    dut._log.info(f"campaign {results}, final {status}")
    bench.expect(status["STATE"] == STATE_CODE["TRACK"],
                 "state after the campaign", "TRACK", status)


# =============================================================================
# Recurring faults end in a fallback
# =============================================================================
@cocotb.test()
async def test_recurring_fault_fallback(dut):
    """A loss of signal just after every TRACK entry ends in a fallback."""
    bench = SequencerBench(dut, "test_recurring_fault_fallback", SEED + 2,
                           max_cycles=160000)
    regs = bench.regs
    await sequencer_start(bench, CAMPAIGN_MSE_LIMIT, max_rollback=MAX_ROLLBACK)
    interval, clean = snap_timing(8, 16, 6)
    start = await bench.seq_status()
    history = []

    # the same fault after every TRACK entry until the fallback
    for number in range(MAX_ROLLBACK + 1):
        up = await wait_link(bench, COLD_START_LIMIT if number == 0
                             else RECOVERY_BOUND,
                             f"TRACK before fault {number + 1} "
                             f"(faults so far {history})")
        await bench.wait_for(lambda bench: bench.time >= up + RECUR_DELAY - 1,
                             RECUR_DELAY)
        fault = bench.time + 1
        await signal_loss_for(bench, RECUR_LOSS)
        left = await bench.wait_for(lambda bench: bench.state_at(bench.time)
                                    not in (STATE_CODE["TRACK"],
                                            STATE_CODE["LOS"]),
                                    RECOVERY_BOUND)
        status = await bench.seq_status()
        history.append((fault, up, status["ROLLBACKS"] - start["ROLLBACKS"],
                        status["FALLBACKS"] - start["FALLBACKS"]))
        bench.expect(left is not None, f"fault {number + 1} at {fault}: "
                     f"rollback decision", "TRACK left for reacquisition",
                     named(bench.state_trace(fault - 64)))
        if history[-1][3]:
            break

    # MAX_ROLLBACK restores, then the fallback to the committed set
    stimulus = (f"{RECUR_LOSS}-cycle signal loss {RECUR_DELAY} cycles after "
                f"each TRACK entry, clean period {clean}, SEQ_CTRL."
                f"MAX_ROLLBACK {MAX_ROLLBACK}, (fault, link up, rollbacks, "
                f"fallbacks) {history}")
    bench.expect(history[-1][2:] == (MAX_ROLLBACK, 1),
                 f"{stimulus}: (rollbacks, fallbacks) once the fallback came, "
                 f"within {MAX_ROLLBACK + 1} faults", (MAX_ROLLBACK, 1),
                 history[-1][2:])
    committed = await bench.read_bank("COMMITTED")
    lastgood = await bench.read_bank("LASTGOOD")
    bench.expect(lastgood == committed, f"{stimulus}: LASTGOOD after the "
                 f"fallback", "COMMITTED", differing(lastgood, committed))
    recovered = await await_recovery(bench, bench.time, RECOVERY_BOUND)
    bench.expect(recovered is not None, f"{stimulus}: recovery after the "
                 f"fallback", "link up and error-free",
                 named(bench.state_trace(history[-1][0])))

    # a clean period in TRACK ends the streak, so the next fault restores
    up = bench.link_rises[-1]
    await bench.wait_for(lambda bench: bench.time >= up + clean + interval,
                         clean + interval)
    before = await bench.seq_status()
    fault = bench.time + 1
    await signal_loss_for(bench, RECUR_LOSS)
    await bench.wait_for(lambda bench: bench.state_at(bench.time)
                         not in (STATE_CODE["TRACK"], STATE_CODE["LOS"]),
                         RECOVERY_BOUND)
    after = await bench.seq_status()
    bench.expect((after["ROLLBACKS"] - before["ROLLBACKS"],
                  after["FALLBACKS"] - before["FALLBACKS"]) == (1, 0),
                 f"signal loss at {fault} after {fault - up} clean cycles in "
                 f"TRACK: (rollbacks, fallbacks)", (1, 0),
                 (after["ROLLBACKS"] - before["ROLLBACKS"],
                  after["FALLBACKS"] - before["FALLBACKS"]))


# =============================================================================
# Sequencer restart and reset in mid-adaptation
# =============================================================================
async def restart_in(bench, state, offset, what):
    """CMD.SEQ_RESTART offset cycles into state; checks and returns the time."""
    regs = bench.regs
    reached = await bench.wait_state({STATE_CODE[state]}, RECOVERY_BOUND)
    bench.expect(reached is not None, f"{what}: {state} reached", state,
                 named(bench.state_trace()))
    await bench.run(offset)
    bench.expect(bench.state_at(bench.time) == STATE_CODE[state],
                 f"{what}: still in {state}", state,
                 named(bench.state_trace(bench.time - offset - 100)))
    before = await bench.seq_status()
    lastgood = await bench.read_bank("LASTGOOD")
    transfer = await bench.command("SEQ_RESTART")
    restart = bench.time
    bench.dut._log.info(f"{what}: restart at {restart}, LASTGOOD read before "
                        f"it, states {named(bench.state_trace(restart - 6000))}")
    bench.polling = False
    # a step decided in the restart cycle still lands at the end of the next
    await bench.run(2)
    live = await bench.read_bank("LIVE")
    status = await bench.read(regs.addr("STATUS"))
    bench.expect(regs.get("STATUS", "LINK_UP", status) == 0
                 and bench.link_now == 0,
                 f"{what}: STATUS.LINK_UP and o_link_up after the restart "
                 f"at cycle {transfer.access_cycle}", 0,
                 (regs.get("STATUS", "LINK_UP", status), bench.link_now))
    bench.polling = True
    counts = await bench.seq_status()
    bench.expect({key: counts[key] for key in ("ROLLBACKS", "FALLBACKS",
                                                "TIMEOUTS")}
                 == {key: before[key] for key in ("ROLLBACKS", "FALLBACKS",
                                                  "TIMEOUTS")},
                 f"{what}: SEQ_STATUS counts across the restart", before,
                 counts)
    return restart, live, lastgood


async def restart_at(bench, when):
    """CMD.SEQ_RESTART with its access phase at bench time when."""
    bench.polling = False
    await bench.idle_apb()
    bench.expect(bench.time <= when - 2, "time left to place a restart",
                 f"at most {when - 2}", bench.time)
    while bench.time < when - 2:
        await bench.step()
    offset = bench.time - bench.cycle
    transfer = bench.post(bench.regs.addr("CMD"),
                          bench.regs.const("CMD_SEQ_RESTART_MASK"))
    await bench.wait(transfer)
    bench.polling = True
    bench.expect(transfer.access_cycle + offset == when,
                 "access phase of the placed restart", when,
                 transfer.access_cycle + offset)


async def check_quiet(bench, live, lastgood, until_state, what):
    """No step or promotion lands between a restart and the next STAGE0."""
    entered = await bench.wait_state({STATE_CODE[until_state]},
                                     RECOVERY_BOUND)
    bench.expect(entered is not None, f"{what}: {until_state} again",
                 "reached", named(bench.state_trace()))
    seen = await bench.read_bank("LIVE")
    state = bench.state_at(bench.time)
    bench.expect(coef_words(seen) == coef_words(live),
                 f"{what}: LIVE in {STATE_NAME.get(state)} after the restart "
                 f"(VGA word left out)", "as read after the restart",
                 differing(coef_words(seen), coef_words(live)))
    seen = await bench.read_bank("LASTGOOD")
    bench.expect(seen == lastgood, f"{what}: LASTGOOD read at {bench.time} "
                 f"after the restart (states "
                 f"{named(bench.state_trace(bench.time - 6000))})",
                 "as before the restart", differing(seen, lastgood))


@cocotb.test()
async def test_restart_mid_adaptation(dut):
    """CMD.SEQ_RESTART in STAGE0, STAGE1 and TRACK, then a reset in STAGE1."""
    bench = SequencerBench(dut, "test_restart_mid_adaptation", SEED + 3,
                           max_cycles=150000)
    regs = bench.regs
    await sequencer_start(bench, CAMPAIGN_MSE_LIMIT,
                          extra=snap_registers(regs))
    interval, clean = snap_timing()

    # restart in STAGE0, then in STAGE1 of the acquisition that follows
    for state in ("STAGE0", "STAGE1"):
        what = f"CMD.SEQ_RESTART 1,000 cycles into {state}"
        restart, live, lastgood = await restart_in(bench, state, 1000, what)
        await check_quiet(bench, live, lastgood, "CDR", what)
    recovered = await await_recovery(bench, restart, RECOVERY_BOUND)
    bench.expect(recovered is not None, f"{what}: recovery",
                 f"link up and error-free within {RECOVERY_BOUND} cycles",
                 named(bench.state_trace(restart - 64)))
    dut._log.info(f"{what}: restart at {restart}, recovered at {recovered}, "
                  f"states {named(bench.state_trace())}")

    # in TRACK with a candidate pending: its promotion must never land
    up = bench.link_rises[-1]
    capture = up + interval
    while capture + clean // 2 - RESTART_LEAD <= bench.time:
        capture += interval
    await bench.wait_for(lambda bench: bench.time >= capture + clean // 2
                         - RESTART_LEAD, 2 * interval)
    what = (f"CMD.SEQ_RESTART inside the clean period of the capture due at "
            f"{capture}, promotion due at {capture + clean}")
    restart, live, lastgood = await restart_in(bench, "TRACK", 0, what)
    bench.expect(capture < restart < capture + clean and
                 len(bench.link_rises) and bench.link_rises[-1] == up,
                 f"{what}: restart inside the clean period, TRACK held from "
                 f"{up}", f"between {capture} and {capture + clean}",
                 f"{restart}, link rises {bench.link_rises[-3:]}")
    await bench.wait_for(lambda bench: bench.time >= capture + clean + 8,
                         clean)
    await check_quiet(bench, live, lastgood, "CDR", what)
    back = await wait_link(bench, RECOVERY_BOUND, what)
    seen = await bench.read_bank("LASTGOOD")
    bench.expect(seen == lastgood, f"{what}: LASTGOOD back in TRACK at {back}",
                 "as before the restart", differing(seen, lastgood))

    # restart in the cycle that decides a promotion, then in its pulse cycle
    for lead, promoted in ((1, False), (0, True)):
        up = bench.link_rises[-1]
        capture = up + interval
        while capture + clean - 200 <= bench.time:
            capture += interval
        before = await bench.read_bank("LASTGOOD")
        await restart_at(bench, capture + clean - lead)
        what = (f"CMD.SEQ_RESTART with its access phase {lead} cycles before "
                f"the promotion due at {capture + clean} (TRACK from {up})")
        await bench.run(8)
        seen = await bench.read_bank("LASTGOOD")
        bench.expect((seen != before) == promoted and bench.link_rises[-1] == up,
                     f"{what}: LASTGOOD", "promoted" if promoted
                     else "unchanged", f"{differing(seen, before)}, link "
                     f"rises {bench.link_rises[-3:]}")
        await wait_link(bench, RECOVERY_BOUND, what)

    # full reset in STAGE1 of a new acquisition, under traffic
    await bench.command("SEQ_RESTART")
    reached = await bench.wait_state({STATE_CODE["STAGE1"]}, RECOVERY_BOUND)
    bench.expect(reached is not None, "STAGE1 after a restart from TRACK",
                 "reached", named(bench.state_trace()))
    await bench.run(700)
    bench.expect(bench.state_at(bench.time) == STATE_CODE["STAGE1"],
                 "still in STAGE1 for the reset", "STAGE1",
                 named(bench.state_trace(bench.time - 800)))
    bench.polling = False
    await bench.idle_apb()
    reset_at = bench.time
    await bench.reset(RESET_CYCLES)
    what = f"reset at {reset_at} in STAGE1 for {RESET_CYCLES} cycles"
    for bank in ("LIVE", "COMMITTED", "LASTGOOD"):
        seen = await bench.read_bank(bank)
        bench.expect(seen == RESET_SET_WORDS, f"{what}: {bank} after reset",
                     "the reset set", differing(seen, RESET_SET_WORDS))
    status = await bench.seq_status()
    bench.expect(status == {"STATE": 0, "ROLLBACKS": 0, "FALLBACKS": 0,
                            "TIMEOUTS": 0}, f"{what}: SEQ_STATUS after reset",
                 "IDLE and zero counts", status)
    await bench.run(600)
    seen = await bench.read_bank("LIVE")
    bench.expect(seen == RESET_SET_WORDS and bench.link_now == 0,
                 f"{what}: LIVE and o_link_up 600 cycles after reset",
                 "the reset set, link low",
                 (differing(seen, RESET_SET_WORDS), bench.link_now))
    bench.polling = True

    # and the lane comes up again
    enable = await sequencer_start(bench, CAMPAIGN_MSE_LIMIT,
                                   extra=snap_registers(regs), reset=False)
    recovered = await await_recovery(bench, bench.time, COLD_START_LIMIT)
    bench.expect(recovered is not None, f"{what}: cold start again from "
                 f"{enable}", "link up and error-free",
                 named(bench.state_trace(reset_at)))
    dut._log.info(f"restarts and reset passed, states "
                  f"{named(bench.state_trace())}")
