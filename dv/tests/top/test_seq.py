# =============================================================================
# test_seq.py : sequencer restart, rollback after commit, timeouts
# =============================================================================

import cocotb
import numpy as np

from nt_ref import MODE_MLSE, N_TAPS, SRC_PRBS31, CoefSet
from nt_tb_loops import STATE_CODE, LoopBench

SEED = 307
FAST = 1
TIMER_UNIT = 256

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
def freeze_word(regs, taps=(), h1=False, a=False, levels=False, vga=False):
    word = sum(1 << tap for tap in taps)
    for name, on in (("H1", h1), ("A", a), ("LEVELS", levels), ("VGA", vga)):
        if on:
            word = regs.put("ADAPT_FREEZE", name, 1, word)
    return word


def adapt_word(regs, win, dead_zone=8, slice_win=0):
    word = regs.put("PROF_ADAPT", "WIN", win)
    word = regs.put("PROF_ADAPT", "DEAD_ZONE", dead_zone, word)
    return regs.put("PROF_ADAPT", "SLICE_WIN", slice_win, word)


def timeout_word(sd, vga, cdr, adapt):
    return sd | vga << 8 | cdr << 16 | adapt << 24


async def configure(bench, adapt_win, timeouts, freeze, snap=(1, 1),
                    max_rollback=4, lock_win=0, mse_win=0):
    """Fast-acquire profile with short windows, lane in loopback."""
    regs = bench.regs
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, adapt_win))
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
    freeze = freeze_word(regs, taps=range(N_TAPS), h1=True, a=True, vga=True)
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

    # restart, then reads in the first and third cycles after it
    restart = bench.post(regs.addr("CMD"), regs.const("CMD_SEQ_RESTART_MASK"))
    first = bench.post(regs.addr("SEQ_STATUS"))
    second = bench.post(regs.addr("SEQ_STATUS"))
    await bench.wait(second)
    bench.expect(first.setup_cycle == restart.access_cycle + 1,
                 "read setup after the restart", restart.access_cycle + 1,
                 first.setup_cycle)
    seen = regs.get("SEQ_STATUS", "STATE", first.rdata)
    bench.expect(seen == STATE_CODE["RESET"],
                 f"SEQ_STATUS.STATE read in the cycle after CMD.SEQ_RESTART "
                 f"(access cycle {restart.access_cycle})", "1 (RESET)",
                 f"{seen} ({STATE_NAME.get(seen)})")
    seen = regs.get("SEQ_STATUS", "STATE", second.rdata)
    bench.expect(seen in (STATE_CODE["SIGDET"], STATE_CODE["VGA"]),
                 "SEQ_STATUS.STATE two cycles later", "SIGDET or VGA",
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
                    freeze=freeze_word(regs, vga=True))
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
    freeze = freeze_word(regs, taps=(5, 9), h1=True, vga=True)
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
    bench.adc_source = lambda cycle: np.zeros(160, dtype=np.int64)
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
    zeros = np.zeros(160, dtype=np.int64)
    freeze_vga = freeze_word(regs, vga=True)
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
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 5))
    await bench.write(regs.addr("ADAPT_FREEZE"), 0)
    await bench.write(regs.addr("ADAPT_CTRL"), 255 << 8)
    bench.adc_source = bench.loop_word
    await bench.watch(900)

    # CDR with a lock window far longer than its timeout
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_vga)
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 0))
    await bench.write(regs.addr("CDR_LOCK1"), 12)
    await bench.watch(800)

    # STAGE0 with a stage dwell of 4096 cycles
    await bench.write(regs.addr("PROF_TIMEOUT", FAST), timeout_word(1, 4, 1, 1))
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 5))
    await bench.write(regs.addr("CDR_LOCK1"), 0)
    await bench.watch(1800)

    # STAGE1 entered with a short dwell that then grows past its timeout
    await bench.write(regs.addr("PROF_TIMEOUT", FAST), timeout_word(1, 4, 1, 2))
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 0))
    await bench.watch(2500, stop=lambda sample: sample[1] == STATE_CODE["STAGE1"])
    await bench.write(regs.addr("PROF_ADAPT", FAST), adapt_word(regs, 5))
    await bench.watch(1400)

    seen = check_dwells(bench, bench.samples)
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
