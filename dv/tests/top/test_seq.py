# =============================================================================
# test_seq.py : sequencer restart, rollback streak, snapshots, timeouts
# =============================================================================

import cocotb
import numpy as np

from nt_ref import MODE_MLSE, N_TAPS, SRC_PRBS31, CoefSet
from nt_ref_seq import PIPE_DEPTH
from nt_ref_mon import restore_merge
from nt_tb_adapt import (AdaptBench, adapt_word, amplitude_drop, bring_up,
                         configure_sequencer, freeze_word, guard_word, recover,
                         signal_loss, state_trace)
from nt_tb import N_SYM
from nt_tb_loops import STATE_CODE, LoopBench, bank_set

SEED = 307
FAST = 1
TIMER_UNIT = 256
DRAIN_CYCLES = 16
DEAD_ZONE = 8

CONFIG_REGS = ("CTRL", "SIGDET", "CDR_LOCK0", "CDR_LOCK1", "ADAPT_FREEZE",
               "ADAPT_CTRL", "GUARD", "SEQ_CTRL", "MON_CTRL", "CHK_CTRL",
               "TX_FIR", "INT_ENABLE")
PROFILE_REGS = ("PROF_CDR", "PROF_ADAPT", "PROF_TIMEOUT", "PROF_SNAP")
TIMEOUT_FIELD = {"SIGDET": "SD", "LOS": "SD", "VGA": "VGA", "CDR": "CDR",
                 "STAGE0": "ADAPT", "STAGE1": "ADAPT"}
STATE_NAME = {code: name for name, code in STATE_CODE.items()}


# =============================================================================
# Set-up
# =============================================================================
def timeout_word(sd, vga, cdr, adapt):
    return sd | vga << 8 | cdr << 16 | adapt << 24


async def configure(bench, adapt_win, timeouts, freeze, snap=(1, 1),
                    max_rollback=4, lock_win=0, mse_win=0):
    """Fast-acquire profile with short windows, lane in loopback."""
    regs = bench.regs
    await bench.write(regs.addr("PROF_ADAPT", FAST),
                      adapt_word(regs, adapt_win, DEAD_ZONE))
    await bench.write(regs.addr("PROF_TIMEOUT", FAST), timeout_word(*timeouts))
    await bench.write(regs.addr("PROF_SNAP", FAST), snap[0] | snap[1] << 8)
    await bench.write(regs.addr("SIGDET"), 0 | 16 << 8 | 8 << 16)
    await bench.write(regs.addr("CDR_LOCK1"), lock_win)
    await bench.write(regs.addr("MON_CTRL"), mse_win | 4 << 8)
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze)
    await bench.write(regs.addr("SEQ_CTRL"), max_rollback)
    await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
    await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS31, profile=FAST)


def open_bench(dut, name, seed, max_cycles):
    bench = LoopBench(dut, name, seed, max_cycles=max_cycles)
    bench.adc_source = bench.loop_word
    bench.tx_source = lambda cycle: bench.random_host()
    # adaptation moves the live set, which the lane model does not follow
    bench.check_rx = False
    bench.check_loops = False
    return bench


async def read_config(bench):
    regs = bench.regs
    values = {}
    for name in CONFIG_REGS:
        values[name] = await bench.read(regs.addr(name))
    for name in PROFILE_REGS:
        for profile in (0, 1):
            values[f"{name}{profile}"] = await bench.read(
                regs.addr(name, profile))
    for bank in ("SHADOW", "COMMITTED", "LASTGOOD"):
        for index, word in enumerate(await bench.read_bank(bank)):
            values[f"{bank}[{index}]"] = word
    return values


def compare_config(bench, what, before, after):
    for name, value in before.items():
        bench.expect(after[name] == value, f"{what}: {name}",
                     f"0x{value:08x}", f"0x{after[name]:08x}")


# =============================================================================
# Restart in the middle of adaptation
# =============================================================================
@cocotb.test()
async def test_seq_restart(dut):
    """CMD.SEQ_RESTART in STAGE0 with an APB read in the next cycle."""
    bench = open_bench(dut, "test_seq_restart", SEED, max_cycles=9000)
    await bench.start()
    regs = bench.regs
    freeze = freeze_word(regs, taps=range(N_TAPS), h1=True, a=True, vga=True,
                         h2=True)
    await configure(bench, adapt_win=2, timeouts=(8, 8, 16, 32), freeze=freeze)

    before = await read_config(bench)
    before["CTRL"] = regs.put("CTRL", "SEQ_EN", 1, before["CTRL"])
    await bench.set_ctrl(seq_en=1)
    await bench.wait_state({STATE_CODE["STAGE0"]}, 4000, "start-up")
    live_before = await bench.read_bank("LIVE")
    status_before = await bench.read(regs.addr("SEQ_STATUS"))
    state = regs.get("SEQ_STATUS", "STATE", status_before)
    bench.expect(state in (STATE_CODE["STAGE0"], STATE_CODE["STAGE1"]),
                 "state before the restart", "STAGE0 or STAGE1",
                 STATE_NAME.get(state, state))

    # restart, then reads back to back through the drain and past it
    restart = bench.post(regs.addr("CMD"), regs.const("CMD_SEQ_RESTART_MASK"))
    reads = [bench.post(regs.addr("SEQ_STATUS")) for _ in range(10)]
    await bench.wait(reads[-1])
    first = reads[0]
    bench.expect(first.setup_cycle == restart.access_cycle + 1,
                 "read setup after the restart", restart.access_cycle + 1,
                 first.setup_cycle)
    leave = restart.access_cycle + DRAIN_CYCLES + 1
    for read in reads:
        seen = regs.get("SEQ_STATUS", "STATE", read.rdata)
        if read.setup_cycle < leave:
            wanted = {STATE_CODE["RESET"]}
        else:
            wanted = {STATE_CODE["SIGDET"], STATE_CODE["VGA"]}
        bench.expect(seen in wanted,
                     f"SEQ_STATUS.STATE read {read.setup_cycle - restart.access_cycle} "
                     f"cycles after CMD.SEQ_RESTART (access cycle "
                     f"{restart.access_cycle})",
                     sorted(STATE_NAME[code] for code in wanted),
                     f"{seen} ({STATE_NAME.get(seen)})")
    for name in ("ROLLBACKS", "FALLBACKS", "TIMEOUTS"):
        wanted = regs.get("SEQ_STATUS", name, status_before)
        seen = regs.get("SEQ_STATUS", name, first.rdata)
        bench.expect(seen == wanted, f"SEQ_STATUS.{name} after the restart",
                     wanted, seen)

    # registers and banks as they were, no restore or fallback
    after = await read_config(bench)
    compare_config(bench, "after the restart", before, after)
    live_after = await bench.read_bank("LIVE")
    for index in list(range(N_TAPS)) + [24, 25, 30, 31]:
        bench.expect(live_after[index] == live_before[index],
                     f"frozen LIVE[{index}] after the restart",
                     f"0x{live_before[index]:x}", f"0x{live_after[index]:x}")
    events = await bench.read(regs.addr("INT_STATUS"))
    for name in ("ROLLBACK", "FALLBACK"):
        bench.expect(regs.get("INT_STATUS", name, events) == 0,
                     f"INT_STATUS.{name} after the restart", 0, 1)

    # the sequencer comes back to adaptation
    await bench.wait_state({STATE_CODE["STAGE0"], STATE_CODE["STAGE1"],
                            STATE_CODE["TRACK"]}, 3000, "after the restart")


# =============================================================================
# Host commit, then loss of signal and rollback
# =============================================================================
def committed_set():
    taps = [0] * N_TAPS
    taps[2] = 128
    taps[1] = -5
    taps[5] = 7
    taps[9] = -6
    return CoefSet(mode=MODE_MLSE, main_pos=2, ffe=tuple(taps), h1=20, a=0,
                   level=(-500, -170, 170, 500), vga=40, ctle=3)


@cocotb.test()
async def test_seq_commit_rollback(dut):
    """A rollback after a host commit restores the committed fields."""
    bench = open_bench(dut, "test_seq_commit_rollback", SEED + 1,
                       max_cycles=9000)
    await bench.start()
    await bench.commit_loopback_set()
    regs = bench.regs
    await configure(bench, adapt_win=0, timeouts=(8, 8, 16, 32),
                    freeze=freeze_word(regs, vga=True, h2=True))
    await bench.set_ctrl(seq_en=1)
    await bench.wait_state({STATE_CODE["TRACK"]}, 4000, "start-up")

    # wait for a promotion, so last-good holds a set from before the commit
    committed = await bench.read_bank("COMMITTED")
    promoted = None
    start = bench.cycle
    while bench.cycle - start < 2500:
        lastgood = await bench.read_bank("LASTGOOD")
        if lastgood != committed:
            promoted = lastgood
            break
    bench.expect(promoted is not None, "promotion in TRACK within 2500 cycles",
                 "LASTGOOD different from COMMITTED", "no change")

    # commit a set with other mode, m, frozen taps and c(m-1)
    coef = committed_set()
    freeze = freeze_word(regs, taps=(5, 9), h1=True, vga=True, h2=True)
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze)
    await bench.commit(coef)
    await bench.run(2)
    words = coef.bank_words()
    for bank in ("COMMITTED", "LASTGOOD"):
        seen = await bench.read_bank(bank)
        bench.expect(seen == words, f"{bank} after the commit", words, seen)

    await bench.set_ctrl(loopback=0)

    # the committed fields survive the rollback
    await lose_signal(bench, coef, promoted, "rollback after the commit")


async def lose_signal(bench, coef, promoted, label):
    """Zero ADC words until LOS, then the signal again, then check LIVE."""
    regs = bench.regs
    bench.adc_source = lambda cycle: np.zeros(N_SYM, dtype=np.int64)
    await bench.wait_state({STATE_CODE["LOS"]}, 600, f"{label}: loss of signal")
    await bench.run(100)
    status = await bench.read(regs.addr("SEQ_STATUS"))
    rollbacks = regs.get("SEQ_STATUS", "ROLLBACKS", status)
    bench.adc_source = bench.loop_word
    sample = await bench.watch(800, stop=lambda sample: sample[2] > rollbacks)
    bench.expect(sample is not None and sample[2] > rollbacks,
                 f"{label}: rollback after the signal returns",
                 f"> {rollbacks}", sample)

    # live set after the restore
    live = CoefSet.from_bank_words(await bench.read_bank("LIVE"))
    m = coef.main_pos
    checks = [("mode", live.mode, coef.mode),
              ("main position", live.main_pos, coef.main_pos),
              ("frozen tap 5", live.ffe[5], coef.ffe[5]),
              ("frozen tap 9", live.ffe[9], coef.ffe[9]),
              ("frozen h1", live.h1, coef.h1),
              ("frozen VGA", live.vga, coef.vga),
              ("CTLE", live.ctle, coef.ctle),
              (f"c(m-1) = tap {m - 1}", live.ffe[m - 1], coef.ffe[m - 1])]
    for what, seen, wanted in checks:
        bench.expect(seen == wanted, f"{label}: LIVE {what}", wanted, seen)

    # c(m) is held and c(0) adapts, both far from the pre-commit set
    old = CoefSet.from_bank_words(promoted)
    bench.expect(live.ffe[m] == coef.ffe[m],
                 f"{label}: LIVE held main tap {m} (pre-commit last-good "
                 f"{old.ffe[m]})", coef.ffe[m], live.ffe[m])
    bench.expect(abs(live.ffe[0] - coef.ffe[0]) <= 16,
                 f"{label}: LIVE tap 0 (pre-commit last-good {old.ffe[0]})",
                 f"{coef.ffe[0]} +/- 16", live.ffe[0])
    lastgood = CoefSet.from_bank_words(await bench.read_bank("LASTGOOD"))
    for what, seen, wanted in (("mode", lastgood.mode, coef.mode),
                               ("main position", lastgood.main_pos, m),
                               ("c(m)", lastgood.ffe[m], coef.ffe[m])):
        bench.expect(seen == wanted, f"{label}: LASTGOOD {what}", wanted, seen)


# =============================================================================
# Every waiting state times out with no progress
# =============================================================================
def timeout_of(bench, state, cycle):
    """Timeout field of a state in force at a cycle, from the writes."""
    regs = bench.regs
    addr = regs.addr("PROF_TIMEOUT", FAST)
    word = None
    for transfer in bench.transfers:
        if (transfer.write and transfer.done and transfer.addr == addr
                and transfer.access_cycle < cycle):
            word = transfer.data
    return regs.get("PROF_TIMEOUT", TIMEOUT_FIELD[state], word)


def check_dwells(bench, samples):
    """Each dwell in a waiting state ends by its timeout, to the cycle.

    An event is a change of state or of the timeout count between two polls,
    so its cycle is known to lie between the two setup cycles.
    """
    seen_timeouts = set()
    entry = None
    for previous, current in zip(samples, samples[1:]):
        state_change = current[1] != previous[1]
        timeout = current[4] != previous[4]
        if not (state_change or timeout):
            continue
        name = STATE_NAME.get(previous[1])
        if (entry is not None and name in TIMEOUT_FIELD
                and timeout_of(bench, name, entry[0])
                == timeout_of(bench, name, current[0])):
            limit = TIMER_UNIT * timeout_of(bench, name, entry[0])
            shortest = previous[0] + 1 - entry[1]
            longest = current[0] - entry[0] - 1
            if timeout:
                seen_timeouts.add(name)
                bench.expect(shortest <= limit <= longest,
                             f"{name} timeout after entry between cycles "
                             f"{entry} (event between {previous[0]} and "
                             f"{current[0]})", f"{limit} cycles",
                             f"{shortest} to {longest}")
            else:
                bench.expect(shortest <= limit,
                             f"{name} dwell from {entry} to {current[0]}",
                             f"at most {limit} cycles", f"{shortest}")
        entry = (previous[0], current[0])
    return seen_timeouts


@cocotb.test()
async def test_seq_timeouts(dut):
    """SIGDET, LOS, VGA, CDR, STAGE0 and STAGE1 leave by their timeouts."""
    bench = open_bench(dut, "test_seq_timeouts", SEED + 2, max_cycles=14000)
    await bench.start()
    await bench.commit_loopback_set()
    regs = bench.regs
    zeros = np.zeros(N_SYM, dtype=np.int64)
    freeze_vga = freeze_word(regs, vga=True, h2=True)
    await configure(bench, adapt_win=0, timeouts=(1, 1, 1, 1),
                    freeze=freeze_vga, max_rollback=2)

    # no signal at all, from before the sequencer starts
    bench.adc_source = lambda cycle: zeros
    await bench.set_ctrl(loopback=0)
    await bench.run(64)
    await bench.set_ctrl(seq_en=1)
    await bench.watch(700)

    # loss of signal from a later state
    bench.adc_source = bench.loop_word
    await bench.watch(300, stop=lambda sample: sample[1] >= STATE_CODE["VGA"])
    bench.adc_source = lambda cycle: zeros
    await bench.watch(700)

    # VGA that cannot settle within its timeout
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 5, DEAD_ZONE))
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_word(regs, h2=True))
    await bench.write(regs.addr("ADAPT_CTRL"), 255 << 8)
    bench.adc_source = bench.loop_word
    await bench.watch(900)

    # CDR with a lock window far longer than its timeout
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_vga)
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 0, DEAD_ZONE))
    await bench.write(regs.addr("CDR_LOCK1"), 12)
    await bench.watch(800)

    # STAGE0 with a stage dwell of 4096 cycles
    await bench.write(regs.addr("PROF_TIMEOUT", FAST), timeout_word(1, 4, 1, 1))
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 5, DEAD_ZONE))
    await bench.write(regs.addr("CDR_LOCK1"), 0)
    await bench.watch(1800)

    # STAGE1 entered with a short dwell that then grows past its timeout
    await bench.write(regs.addr("PROF_TIMEOUT", FAST), timeout_word(1, 4, 1, 2))
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 0, DEAD_ZONE))
    await bench.watch(2500, stop=lambda sample: sample[1] == STATE_CODE["STAGE1"])
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 5, DEAD_ZONE))
    await bench.watch(1400)

    seen = check_dwells(bench, bench.samples)

    # a VGA timeout hands over to CDR with no rollback
    vga_timeouts = 0
    for previous, current in zip(bench.samples, bench.samples[1:]):
        if previous[1] == STATE_CODE["VGA"] and current[4] != previous[4]:
            vga_timeouts += 1
            bench.expect(current[1] in (STATE_CODE["CDR"], STATE_CODE["LOS"])
                         and current[2:4] == previous[2:4],
                         f"VGA timeout between cycles {previous[0]} and "
                         f"{current[0]}", "CDR, no rollback or fallback",
                         f"{STATE_NAME.get(current[1])}, counts {current[2:4]} "
                         f"after {previous[2:4]}")
    bench.expect(vga_timeouts > 0, "VGA timeouts seen", "at least one", 0)
    changes = [sample for previous, sample in zip(bench.samples,
                                                   bench.samples[1:])
               if sample[1:] != previous[1:]]
    for name in TIMEOUT_FIELD:
        bench.expect(name in seen, f"a timeout observed in {name} (changes "
                     f"as (cycle, state, rollbacks, fallbacks, timeouts): "
                     f"{changes[:40]})", "at least one", "none")
    events = await bench.read(regs.addr("INT_STATUS"))
    bench.expect(regs.get("INT_STATUS", "TIMEOUT", events) == 1,
                 "INT_STATUS.TIMEOUT", 1, 0)


# =============================================================================
# Probes on the sequencer commands and the banks
# =============================================================================
CAPTURE, PROMOTE, RESTORE, FALLBACK = 8, 4, 2, 1
FIR = {"pre": 0, "main": 21, "post1": 0, "post2": 0}
START_LEVELS = (-480, -160, 160, 480)
MSE_LIMIT = 1024
MSE_WIN = 2
SNAP_INTERVAL = 4
SNAP_CLEAN = 1


async def loose_lock(bench):
    """No window is bad to the lock detector.

    The ADC phase of this bench does not follow the PI code, so the integrator
    wanders and lock would drop at random. The eye test is turned off too, so
    that a signal loss shows as a loss of signal and not first as a closed
    eye. The faults here act through signal detect and the MSE only.
    """
    await bench.write(bench.regs.addr("CDR_LOCK0"), 0xFFFFFFFF)
    await bench.write_field("CDR_EYE", "THR", 0)


def clean_period(snap_clean, windows):
    """Clean period P of the sequencer rules from the register fields."""
    return max(snap_clean * TIMER_UNIT, 2 ** (max(windows) + 5) + PIPE_DEPTH)


class ProbeBench(AdaptBench):
    """AdaptBench that records nt_top's own command and bank nets each cycle.

    A record is (cycle, state, snap, mse_high, live, lastgood, committed,
    slices, pi code). mse_high is the MSE fault that the sequencer sees in
    the cycle, from the window that closed in the cycle before.
    """

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.records = []
        self.mse_limit = MSE_LIMIT
        self.window_high = False

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if reset:
            self.records = []
            self.window_high = False
            return
        dut = self.dut
        slices = (int(dut.slice_live_offset.value),
                  int(dut.slice_live_gain.value))
        self.records.append((self.cycle, int(dut.seq_state.value),
                             int(dut.snap.value), self.window_high,
                             int(dut.live_bank.value),
                             int(dut.lastgood_bank.value),
                             int(dut.commit_bank.value), slices,
                             int(dut.o_pi_code.value)))
        self.window_high = (int(dut.mse_valid.value) == 1
                            and int(dut.mse.value) > self.mse_limit)

    def pulses(self, kind, since=0):
        return [record[0] for record in self.records
                if record[0] >= since and record[2] & kind]

    def at(self, cycle):
        first = self.records[0][0]
        return self.records[cycle - first]

    async def until_pulse(self, kind, limit, label):
        start = self.cycle
        while self.cycle - start < limit:
            await self.step()
            if self.records[-1][2] & kind:
                return self.cycle
        states = sorted({(record[1], record[3]) for record in
                         self.records[-limit:]})
        self.fail(f"{label}: command pulse within {limit} cycles (states "
                  f"and MSE faults seen: {states}, commands "
                  f"{[(r[0], r[2]) for r in self.records if r[2]][-6:]})",
                  f"snap bit {kind}", "none")


def check_streak(bench, max_rollback, period):
    """Replay the streak rule over the records and compare every rollback.

    Returns the rollbacks as (cycle, kind, TRACK entries since the previous
    fallback).
    """
    streak = 0
    run = 0
    entries = 0
    rollbacks = []
    bench.settled_streaks = []
    for record, after in zip(bench.records, bench.records[1:]):
        state, next_state, high = record[1], after[1], record[3]
        track, track_next = STATE_CODE["TRACK"], next_state == STATE_CODE["TRACK"]
        if after[2] & (RESTORE | FALLBACK):
            wanted = "fallback" if streak >= max_rollback else "restore"
            seen = "fallback" if after[2] & FALLBACK else "restore"
            bench.expect(seen == wanted,
                         f"rollback decided in cycle {record[0]} with streak "
                         f"{streak} and SEQ_CTRL.MAX_ROLLBACK {max_rollback}",
                         wanted, seen)
            rollbacks.append((after[0], seen, entries))
            if seen == "fallback":
                streak = 0
                entries = 0
            else:
                streak = min(streak + 1, 15)
        settled = state == track and track_next and not high and run >= period
        if settled and streak:
            bench.settled_streaks.append((record[0], streak))
        if settled or next_state in (STATE_CODE["IDLE"], STATE_CODE["RESET"]):
            streak = 0
        if not track_next:
            run = 0
        elif state != track or high:
            run = 1
            entries += state != track
        else:
            run += 1
    return rollbacks


# =============================================================================
# A fault that recurs just after TRACK ends in a fallback
# =============================================================================
@cocotb.test()
async def test_seq_streak_fallback(dut):
    """Signal loss soon after every TRACK entry, once after a settled run."""
    bench = ProbeBench(dut, "test_seq_streak_fallback", SEED + 3,
                       max_cycles=26000)
    await bench.start()
    await bench.set_fir(**FIR)
    max_rollback = 3
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT, max_rollback=max_rollback)
    await loose_lock(bench)
    await bench.commit(CoefSet(level=START_LEVELS))
    await bring_up(bench, 5000, "start-up")
    period = clean_period(SNAP_CLEAN, (MSE_WIN, 0, 0))

    # Fault right after TRACK, except in the second round. The settled run
    # clears the streak, so it takes MAX_ROLLBACK + 1 faults after it to
    # reach the fallback.
    rounds = (False, True) + (False,) * max_rollback
    for number, settle in enumerate(rounds):
        if number:
            sample = await bench.watch(
                6000, stop=lambda sample: sample[1] == STATE_CODE["TRACK"])
            bench.expect(sample is not None
                         and sample[1] == STATE_CODE["TRACK"],
                         f"round {number}: TRACK again (states "
                         f"{state_trace(bench)})", "TRACK", sample)
        if settle:
            await bench.run(2 * period)
        bench.fault = signal_loss
        await bench.run(120)
        bench.fault = None
        await bench.watch(200)

    rollbacks = check_streak(bench, max_rollback, period)
    fallbacks = [entry for entry in rollbacks if entry[1] == "fallback"]
    bench.expect(any(entries > 0 for _, _, entries in fallbacks),
                 f"a fallback after TRACK was reached (rollbacks as (cycle, "
                 f"kind, TRACK entries since the last fallback): {rollbacks})",
                 "at least one", "none")
    bench.expect(bench.settled_streaks,
                 f"a settled TRACK run that cleared a streak (rollbacks "
                 f"{rollbacks})", "at least one", "none")
    for cycle, kind, _ in fallbacks:
        record = bench.at(cycle + 1)
        bench.expect(record[4] == bench.at(cycle)[6],
                     f"LIVE after the fallback in cycle {cycle}",
                     "the committed bank", "another set")

    # the lane still comes back
    await recover(bench, bench.cycle, "after the last fault")
    dut._log.info(f"rollbacks {rollbacks}, streaks cleared by a settled run "
                  f"{bench.settled_streaks}")


# =============================================================================
# Restart in every stage, and a reset in mid-adaptation
# =============================================================================
def check_drain(bench, restart, until, label):
    """Nothing decided before a restart in cycle restart lands after t + 1.

    The records from the cycle after the restart up to the cycle before
    until (or the last record) are checked.
    """
    first = restart + 1
    records = [record for record in bench.records
               if record[0] >= first and (until is None or record[0] < until)]
    bench.expect(len(records) > DRAIN_CYCLES + 2,
                 f"{label}: cycles recorded after the restart",
                 f"more than {DRAIN_CYCLES + 2}", len(records))
    for record in records[:DRAIN_CYCLES]:
        bench.expect(record[1] == STATE_CODE["RESET"],
                     f"{label}: state in cycle {record[0]}", "RESET",
                     STATE_NAME.get(record[1], record[1]))
        bench.expect(record[2] == 0, f"{label}: command in cycle {record[0]}",
                     0, record[2])
    bench.expect(records[DRAIN_CYCLES][1] != STATE_CODE["RESET"],
                 f"{label}: state in cycle {records[DRAIN_CYCLES][0]}",
                 "past RESET", "RESET")

    # banks, slices and phase still until their loops run again
    vga = next((record[0] for record in records
                if record[1] >= STATE_CODE["VGA"]), records[-1][0] + 1)
    cdr = next((record[0] for record in records
                if record[1] >= STATE_CODE["CDR"]), records[-1][0] + 1)
    base = bench.at(first + 1)
    for record in records[1:]:
        for index, what, limit in ((4, "LIVE", vga), (5, "LASTGOOD", vga),
                                   (7, "slices", vga), (8, "PI code", cdr)):
            if record[0] <= limit:
                bench.expect(record[index] == base[index],
                             f"{label}: {what} in cycle {record[0]} (VGA "
                             f"from {vga}, CDR from {cdr})",
                             f"as in cycle {first + 1}", "changed")

    # a promote after the restart moves a candidate captured after it
    for promote in bench.pulses(PROMOTE, since=first):
        if until is not None and promote >= until:
            break
        captures = [cycle for cycle in bench.pulses(CAPTURE) if cycle < promote]
        bench.expect(captures and captures[-1] > restart,
                     f"{label}: capture behind the promote in cycle {promote}",
                     f"after {restart}", captures[-1:])


@cocotb.test()
async def test_seq_restart_stages(dut):
    """CMD.SEQ_RESTART in every stage under traffic, then a reset."""
    bench = ProbeBench(dut, "test_seq_restart_stages", SEED + 4,
                       max_cycles=40000)
    await bench.start()
    regs = bench.regs
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT)
    await bench.commit(CoefSet(level=START_LEVELS))
    await bring_up(bench, 5000, "start-up")

    # each restart is followed by the stage of the next one
    restarts = []
    for number, stage in enumerate(("TRACK", "STAGE0", "STAGE1", "VGA", "CDR",
                                    "TRACK")):
        code = STATE_CODE[stage]
        sample = await bench.watch(6000, stop=lambda sample, code=code:
                                   sample[1] == code)
        bench.expect(sample is not None and sample[1] == code,
                     f"restart {number}: state {stage} (states "
                     f"{state_trace(bench)})", stage, sample)
        if stage == "TRACK":
            # inside the clean period of a pending candidate
            await bench.until_pulse(CAPTURE, 6000, f"restart {number}: capture")
            await bench.run(100)
        restart = bench.post(regs.addr("CMD"),
                             regs.const("CMD_SEQ_RESTART_MASK"))
        await bench.wait(restart)
        seen = bench.at(restart.access_cycle)[1]
        restarts.append((restart.access_cycle,
                         f"restart {number} in {STATE_NAME.get(seen, seen)} "
                         f"at {restart.access_cycle}"))
    await bench.watch(4000, stop=lambda sample:
                      sample[1] >= STATE_CODE["STAGE0"])
    for (cycle, label), after in zip(restarts, restarts[1:] + [(None, "")]):
        check_drain(bench, cycle, after[0], label)
    await recover(bench, restarts[-1][0], restarts[-1][1])

    # full reset in STAGE1, then a cold start
    await bench.command("SEQ_RESTART")
    await bench.watch(6000, stop=lambda sample:
                      sample[1] == STATE_CODE["STAGE1"])
    await bench.reset(3)
    await bench.run(40)
    reset = bench.records[0]
    for record in bench.records:
        bench.expect(record[1] == STATE_CODE["IDLE"] and record[2] == 0
                     and record[4] == reset[4] and record[5] == reset[5],
                     f"after the reset: cycle {record[0]}",
                     "IDLE, no command, banks still", record[1:3])
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT)
    await bench.commit(CoefSet(level=START_LEVELS))
    await bring_up(bench, 5000, "after the reset")
    await recover(bench, 0, "after the reset")


# =============================================================================
# A fault inside the clean period of the next candidate
# =============================================================================
def check_promotions(bench, faults):
    """No candidate captured during a fault is promoted."""
    captures = bench.pulses(CAPTURE)
    for promote in bench.pulses(PROMOTE):
        before = [cycle for cycle in captures if cycle < promote]
        if not before:
            continue
        for start, end in faults:
            bench.expect(not start <= before[-1] <= end,
                         f"promote in cycle {promote} of the candidate "
                         f"captured in cycle {before[-1]}",
                         f"no capture from the fault in cycles {start} to "
                         f"{end}", "promoted")


@cocotb.test()
async def test_seq_fault_in_clean_period(dut):
    """Last-good keeps a set from before a fault that starts while pending."""
    bench = ProbeBench(dut, "test_seq_fault_in_clean_period", SEED + 5,
                       max_cycles=30000)
    await bench.start()
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT)
    await loose_lock(bench)
    await bench.commit(CoefSet(level=START_LEVELS))
    await bring_up(bench, 5000, "start-up")
    period = clean_period(SNAP_CLEAN, (MSE_WIN, 0, 0))
    interval = SNAP_INTERVAL * TIMER_UNIT

    faults = []
    for number, offset in enumerate((period // 2, -8)):
        # a promotion first, then the next capture
        await bench.until_pulse(PROMOTE, 4000, f"fault {number}: promotion")
        capture = await bench.until_pulse(CAPTURE, 2000,
                                          f"fault {number}: capture")
        if offset < 0:
            capture += interval
        await bench.run(capture + offset - bench.cycle - 1)
        start = bench.cycle + 1
        lastgood = bench.at(bench.cycle)[5]
        candidates = {bench.at(cycle)[4] for cycle in bench.pulses(CAPTURE)
                      if cycle < start}
        bench.fault = amplitude_drop
        await bench.run(400)
        bench.fault = None
        end = bench.cycle
        faults.append((start, end))
        label = (f"fault {number} in cycles {start} to {end}, capture at "
                 f"{capture}")
        if offset < 0:
            bench.expect(any(start <= cycle <= end
                             for cycle in bench.pulses(CAPTURE)),
                         f"{label}: capture after the fault began",
                         f"in cycles {start} to {end}", bench.pulses(CAPTURE))
        restores = [cycle for cycle in bench.pulses(RESTORE | FALLBACK)
                    if cycle >= start]
        bench.expect(restores, f"{label}: rollback", "at least one", "none")
        dut._log.info(f"{label}: {len(candidates)} distinct sets captured "
                      f"before the fault, rollbacks at {restores}")
        for record in bench.records:
            if record[0] >= start and record[5] != lastgood:
                bench.expect(record[5] in candidates,
                             f"{label}: LASTGOOD in cycle {record[0]}",
                             "a set captured before the fault", "another")
        await recover(bench, start, label)

    check_promotions(bench, faults)


# =============================================================================
# Divergence and signal loss inside the staged adaptation
# =============================================================================
# coef_mask_t bits of nt_adapt_pkg: taps, then h1, a, the levels and the VGA
MASK_LEVEL = N_TAPS + 2
STAGE_WIN = 2               # PROF_ADAPT.WIN, stage dwell 8 x 64 cycles
FORCE_LIMIT = 600           # forced steps before a rollback must have come
class StageBench(ProbeBench):
    """ProbeBench that also keeps the MSE window ends and can force steps."""

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.windows = []
        self.force_misses = []

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if not reset and int(self.dut.mse_valid.value) == 1:
            self.windows.append((self.cycle, int(self.dut.mse.value)))

    async def until_state(self, codes, limit, label):
        start = self.cycle
        while self.cycle - start < limit:
            await self.step()
            if self.records[-1][1] in codes:
                return self.cycle
        self.fail(f"{label}: one of states {sorted(codes)} within {limit} "
                  f"cycles (states {state_trace(self)})", codes,
                  STATE_NAME.get(self.records[-1][1]))

    async def until_armed(self, since, limit, label):
        """Run until the divergence guard is armed by the rules.

        The sequencer arms PIPE_DEPTH cycles plus two MSE windows after its
        last disarm, and nt_adapt arms on the second window end after its
        own with an MSE at or below GUARD.MSE_LIMIT. Both are taken from
        cycle since, and the later of the two is waited for.
        """
        start = self.cycle
        while self.cycle - start < limit:
            ends = [window for window in self.windows
                    if window[0] > since + PIPE_DEPTH]
            if len(ends) >= 2 and ends[-1][1] <= self.mse_limit:
                return self.cycle
            await self.step()
        self.fail(f"{label}: two MSE windows at or below {self.mse_limit} "
                  f"after cycle {since} within {limit} cycles (windows "
                  f"{self.windows[-6:]})", "guard armed", "not armed")

    async def force_steps(self, masks, label, limit=FORCE_LIMIT):
        """Force step requests until a rollback command.

        masks(bench) gives the (up, down) masks of a cycle, or None for no
        forced request in it. Returns the cycle of the restore or fallback
        pulse. The force of that cycle is dropped by the bank owners, and the
        force is released before the next cycle.
        """
        from cocotb.handle import Force, Release
        from cocotb.triggers import FallingEdge, ReadOnly
        adapt = self.dut.u_adapt
        handles = (adapt.step_valid, adapt.step_up, adapt.step_down)
        start = self.cycle
        seen = len(self.records)
        rollback = None

        async def driver():
            while True:
                await FallingEdge(self.dut.i_clk)
                wanted = masks(self)
                done = rollback is not None or self.cycle - start > limit
                if done or wanted is None:
                    for handle in handles:
                        handle.value = Release()
                    if done:
                        return
                    continue
                values = (1,) + tuple(wanted)
                for handle, value in zip(handles, values):
                    handle.value = Force(value)
                await ReadOnly()
                for handle, value in zip(handles, values):
                    if int(handle.value) != value:
                        self.force_misses.append((self.cycle, value))

        task = cocotb.start_soon(driver())
        while self.cycle - start <= limit:
            await self.step()
            pulses = [record[0] for record in self.records[seen:]
                      if record[2] & (RESTORE | FALLBACK)]
            seen = len(self.records)
            if pulses:
                rollback = pulses[0]
                break
        await self.step()
        await task
        self.expect(not self.force_misses, f"{label}: forced step nets",
                    "forced values seen", self.force_misses[:4])
        self.expect(rollback is not None,
                    f"{label}: rollback within {limit} forced cycles "
                    f"(states {state_trace(self)})", "restore", "none")
        return rollback

    def check_restore(self, cycle, before, after, label):
        """A restore from state before into state after, LIVE by the model."""
        record, prior, next_record = (self.at(cycle), self.at(cycle - 1),
                                      self.at(cycle + 1))
        self.expect(record[2] == RESTORE, f"{label}: command in cycle {cycle}",
                    "restore", record[2])
        self.expect(prior[1] == STATE_CODE[before],
                    f"{label}: state in cycle {cycle - 1}", before,
                    STATE_NAME.get(prior[1]))
        self.expect(record[1] == STATE_CODE[after],
                    f"{label}: state in cycle {cycle}", after,
                    STATE_NAME.get(record[1]))
        committed, lastgood = bank_set(record[6]), bank_set(record[5])
        wanted = restore_merge(committed, lastgood, 0, {"VGA": 1})
        seen = bank_set(next_record[4])
        self.expect(seen == wanted, f"{label}: LIVE after the restore in "
                    f"cycle {cycle}", wanted, seen)
        self.expect(next_record[5] == record[5],
                    f"{label}: LASTGOOD after the restore", "unchanged",
                    bank_set(next_record[5]))


@cocotb.test()
async def test_seq_stage_faults(dut):
    """Divergence in STAGE0 and STAGE1 and signal loss in STAGE1."""
    bench = StageBench(dut, "test_seq_stage_faults", SEED + 6,
                       max_cycles=20000)
    await bench.start()
    regs = bench.regs
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT, adapt_win=STAGE_WIN,
                              max_rollback=8)
    await loose_lock(bench)
    committed = CoefSet(level=START_LEVELS)
    await bench.commit(committed)
    await bench.run(2)
    bench.expect(bank_set(bench.records[-1][6]) == committed,
                 "committed bank net read as a set", committed,
                 bank_set(bench.records[-1][6]))
    await bring_up(bench, 6000, "start-up")

    # a promotion, so that last-good differs from the committed set
    await bench.until_pulse(PROMOTE, 6000, "promotion in TRACK")
    await bench.run(2)
    bench.expect(bench.records[-1][5] != bench.records[-1][6],
                 "LASTGOOD after the promotion", "not the committed set",
                 "the committed set")
    before = await bench.seq_status()
    counted_from = bench.cycle

    # loss of signal in TRACK leads back through the stages
    bench.fault = signal_loss
    await bench.run(120)
    bench.fault = None
    track_restore = await bench.until_pulse(RESTORE | FALLBACK, 3000,
                                            "restore after the loss")
    await bench.run(1)
    bench.check_restore(track_restore, "LOS", "VGA", "loss in TRACK")

    # levels pushed together in STAGE0: restore into STAGE0
    stage0 = await bench.until_state({STATE_CODE["STAGE0"]}, 3000,
                                     "STAGE0 after the loss")
    await bench.until_armed(stage0, 400, "STAGE0")
    inner = (1 << (MASK_LEVEL + 1), 1 << (MASK_LEVEL + 2))
    rollback = await bench.force_steps(lambda bench: inner,
                                       "STAGE0 divergence")
    bench.check_restore(rollback, "STAGE0", "STAGE0", "STAGE0 divergence")

    # the same in STAGE1: restore into STAGE0
    stage1 = await bench.until_state({STATE_CODE["STAGE1"]}, 3000,
                                     "STAGE1 after the restore")
    await bench.until_armed(rollback, 400, "STAGE1")
    await bench.run(8)
    bench.expect(bench.records[-1][1] == STATE_CODE["STAGE1"],
                 f"state {bench.cycle - stage1} cycles into STAGE1", "STAGE1",
                 STATE_NAME.get(bench.records[-1][1]))
    rollback = await bench.force_steps(lambda bench: inner,
                                       "STAGE1 divergence")
    bench.check_restore(rollback, "STAGE1", "STAGE0", "STAGE1 divergence")

    # loss of signal in STAGE1: LOS, then a restore into VGA
    stage1 = await bench.until_state({STATE_CODE["STAGE1"]}, 3000,
                                     "STAGE1 after the second restore")
    await bench.run(16)
    start = bench.cycle + 1
    bench.fault = signal_loss
    await bench.run(120)
    bench.fault = None
    los = [record for record in bench.records if record[0] >= start
           and record[1] != STATE_CODE["STAGE1"]]
    bench.expect(los and los[0][1] == STATE_CODE["LOS"] and los[0][2] == 0,
                 f"first state after STAGE1 (entered at {stage1}) under the "
                 f"loss from cycle {start}", "LOS with no command",
                 los[0][1:3] if los else "STAGE1 throughout")
    rollback = await bench.until_pulse(RESTORE | FALLBACK, 3000,
                                       "restore after the loss in STAGE1")
    await bench.run(1)
    bench.check_restore(rollback, "LOS", "VGA", "loss in STAGE1")

    # four restores and nothing else, then the lane back
    after = await bench.seq_status()
    restores = bench.pulses(RESTORE, since=track_restore)
    bench.expect(len(restores) == 4, "restores from the loss in TRACK on",
                 4, restores)
    commands = [(cycle, STATE_NAME.get(bench.at(cycle - 1)[1]),
                 STATE_NAME.get(bench.at(cycle)[1]))
                for cycle in bench.pulses(RESTORE | FALLBACK,
                                          since=counted_from)]
    for name, wanted in (("ROLLBACKS", 4), ("FALLBACKS", 0), ("TIMEOUTS", 0)):
        bench.expect(after[name] - before[name] == wanted,
                     f"SEQ_STATUS.{name} over the four faults (rollback "
                     f"commands as (cycle, from, to): {commands}, states "
                     f"{state_trace(bench)})", wanted,
                     after[name] - before[name])
    dut._log.info(f"restores at {restores}, states {state_trace(bench)}")
    await recover(bench, start, "after the loss in STAGE1")


# =============================================================================
# Level and clamp tests of the divergence guard, each alone
# =============================================================================
MASK_A = N_TAPS + 1
A_MAX = 255
LEVEL_MSE_WIN = 6           # 1,024-cycle MSE windows around the level test
LEVEL_DECISION = 16         # cycles from the GUARD write to the restore


@cocotb.test()
async def test_seq_guard_tests(dut):
    """A level spacing below GUARD.MIN_SPACING and a at its clamp in TRACK."""
    bench = StageBench(dut, "test_seq_guard_tests", SEED + 7,
                       max_cycles=24000)
    await bench.start()
    regs = bench.regs
    await bench.set_fir(**FIR)
    await configure_sequencer(bench, SNAP_INTERVAL, SNAP_CLEAN, MSE_WIN,
                              MSE_LIMIT, max_rollback=8)
    await loose_lock(bench)
    await bench.commit(CoefSet(level=START_LEVELS))
    await bring_up(bench, 6000, "start-up")
    await bench.run(256)

    # level test between two window ends, so the MSE and clamp tests are idle
    await bench.write(regs.addr("MON_CTRL"), LEVEL_MSE_WIN | 4 << 8)
    mark = bench.cycle
    while not [end for end, _ in bench.windows if end > mark]:
        await bench.step()
    await bench.run(64)
    live = bank_set(bench.records[-1][4])
    spacing = min(high - low for low, high in zip(live.level, live.level[1:]))
    before = await bench.seq_status()
    write = await bench.write(regs.addr("GUARD"),
                              guard_word(regs, MSE_LIMIT, spacing + 8))
    rollback = await bench.until_pulse(RESTORE | FALLBACK, LEVEL_DECISION,
                                       "level test")
    await bench.run(1)
    ends = [end for end, _ in bench.windows
            if write.access_cycle <= end <= rollback]
    bench.expect(not ends, f"MSE window ends from the GUARD write in cycle "
                 f"{write.access_cycle} to the restore in cycle {rollback}",
                 "none", ends)
    bench.check_restore(rollback, "TRACK", "STAGE0", "level test")
    level_delay = rollback - write.access_cycle
    await bench.write(regs.addr("GUARD"), guard_word(regs, MSE_LIMIT))
    await bench.write(regs.addr("MON_CTRL"), MSE_WIN | 4 << 8)
    after = await bench.seq_status()
    bench.expect(after["ROLLBACKS"] - before["ROLLBACKS"] == 1,
                 "SEQ_STATUS.ROLLBACKS over the level test", 1,
                 after["ROLLBACKS"] - before["ROLLBACKS"])
    await recover(bench, rollback, "after the level test")

    # clamp test: every window MSE above half the limit and none above it
    await bench.run(8 * 64)
    values = [value for _, value in bench.windows[-8:]]
    limit = 2 * min(values) - 1
    bench.expect(min(values) > 0 and max(values) <= limit,
                 f"window MSE in TRACK {values} inside (limit / 2, limit] "
                 f"for a limit", f"largest at most {limit}", max(values))
    await bench.write(regs.addr("GUARD"), guard_word(regs, limit))
    control = bench.cycle
    await bench.run(6 * 64)
    bench.expect(not bench.pulses(RESTORE | FALLBACK, since=control),
                 f"rollback with GUARD.MSE_LIMIT {limit} and a unforced",
                 "none", bench.pulses(RESTORE | FALLBACK, since=control))
    before = await bench.seq_status()

    def raise_a(bench):
        if bank_set(bench.records[-1][4]).a < A_MAX:
            return 1 << MASK_A, 0
        return None

    rollback = await bench.force_steps(raise_a, "clamp test", limit=1500)
    ends = [(end, value) for end, value in bench.windows
            if control <= end <= rollback]
    bench.expect(all(value <= limit for _, value in ends),
                 f"window MSE from cycle {control} to the restore",
                 f"at most {limit}", ends)
    flagged = [end for end, value in ends if value > limit // 2
               and bank_set(bench.at(end - 1)[4]).a == A_MAX]
    bench.expect(flagged and rollback == flagged[0] + 2,
                 f"restore after the first window end above {limit // 2} "
                 f"with a at {A_MAX} in the cycle before (window ends "
                 f"{flagged[:3]})", "two cycles after it", rollback)
    bench.check_restore(rollback, "TRACK", "STAGE0", "clamp test")
    await bench.write(regs.addr("GUARD"), guard_word(regs, MSE_LIMIT))
    after = await bench.seq_status()
    bench.expect(after["ROLLBACKS"] - before["ROLLBACKS"] == 1,
                 "SEQ_STATUS.ROLLBACKS over the clamp test", 1,
                 after["ROLLBACKS"] - before["ROLLBACKS"])
    dut._log.info(f"level test: spacing {spacing}, restore {level_delay} "
                  f"cycles after the GUARD write; clamp test: limit {limit}, "
                  f"windows {values}, restore in cycle {rollback}")
    await recover(bench, rollback, "after the clamp test")
