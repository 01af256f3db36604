# =============================================================================
# test_snapshot.py : bank and slice readback after sequencer snapshots
# =============================================================================

import cocotb
import numpy as np

from nt_ref import N_SLICE, N_TAPS, SRC_PRBS31, CoefSet
from nt_ref_mon import restore_merge
from nt_tb import N_SYM
from nt_tb_loops import STATE_CODE, slice_word
from nt_tb_mon import ALL_FROZEN, LOCK_ALWAYS, MonBench

SEED = 1301
LEVELS_BIT = 1 << 26
H2_BIT = 1 << 28
FROZEN = ALL_FROZEN
COMMITTED = CoefSet(level=(-470, -150, 150, 470), a=33)
HOST_SLICE = (8, 520)           # slice 5 written over APB at the start
SHIFTED_SLICE = 5
INTERVAL_OFF = 0xFF             # 65,280 cycles: no capture in the test
FREEZE_FIELDS = {"H1": 1, "A": 1, "VGA": 1, "H2": 1}


class SnapBench(MonBench):
    def __init__(self, *args):
        super().__init__(*args)
        self.scale = 1.0
        self.silent = False

    def snapshot_word(self, cycle):
        if self.silent:
            self.loop_word(cycle)
            return np.zeros(N_SYM, dtype=np.int64)
        samples = np.round(self.loop_word(cycle) * self.scale)
        samples[SHIFTED_SLICE::N_SLICE] += 3
        return np.clip(samples, -128, 127).astype(np.int64)


async def configure(bench, committed=COMMITTED, h2=True):
    regs = bench.regs
    bench.check_rx = False
    bench.check_loops = False
    bench.adc_source = bench.snapshot_word
    await bench.write(regs.addr("SLICE", SHIFTED_SLICE), slice_word(*HOST_SLICE))
    await bench.commit(committed)
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_mask(False, h2))
    await bench.write(regs.addr("GUARD"), 0xFFFF | 32 << 16)
    await bench.write(regs.addr("CDR_LOCK0"), LOCK_ALWAYS)
    await bench.write(regs.addr("CDR_LOCK1"), 2)
    await bench.write(regs.addr("MON_CTRL"), 0 | 4 << 8)
    await bench.write(regs.addr("SIGDET"), 0 | 16 << 8 | 8 << 16)
    await bench.write(regs.addr("PROF_ADAPT", 0), 0 | 8 << 8 | 0 << 16)
    await bench.write(regs.addr("PROF_TIMEOUT", 0), 0x10080808)
    await bench.write(regs.addr("PROF_SNAP", 0), 1 | 1 << 8)
    await bench.set_ctrl(tx_src=SRC_PRBS31, seq_en=1)


def freeze_mask(levels, h2):
    word = FROZEN if levels else FROZEN & ~LEVELS_BIT
    return word if h2 else word & ~H2_BIT


async def freeze(bench, levels, slices, h2=True):
    regs = bench.regs
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_mask(levels, h2))
    await bench.write(regs.addr("SLICE_CTRL"), 3 if slices else 0)


async def read_levels(bench, bank):
    regs = bench.regs
    transfers = [bench.post(regs.bank(bank, "LEVEL", q)) for q in range(4)]
    for transfer in transfers:
        await bench.wait(transfer)
    return tuple(CoefSet.from_bank_words(
        [0] * 26 + [t.rdata for t in transfers] + [0, 0]).level)


async def bank(bench, name):
    return CoefSet.from_bank_words(await bench.read_bank(name))


async def signal_cut(bench, cycles=120):
    """No signal until the sequencer is in LOS, then the signal returns."""
    bench.silent = True
    await bench.wait_state({STATE_CODE["LOS"]}, 400, "loss of signal")
    await bench.run(cycles)


async def after_rollback(bench):
    """Let the signal return and poll until the lane is back in VGA."""
    bench.silent = False
    return await bench.wait_state({STATE_CODE["VGA"], STATE_CODE["CDR"]}, 400,
                                  "rollback after the signal returns")


@cocotb.test()
async def test_snapshot_readback(dut):
    """LIVE, COMMITTED, LASTGOOD, SLICE and SLICE_LG after each snapshot."""
    bench = SnapBench(dut, "test_snapshot_readback", SEED, 30000)
    await bench.start()
    regs = bench.regs
    await configure(bench)
    await bench.wait_state({STATE_CODE["TRACK"]}, 4000, "start-up")

    # capture and promotion of a set that no longer moves
    await bench.run(800)
    await freeze(bench, levels=True, slices=True)
    await bench.run(1400)
    live = await bank(bench, "LIVE")
    slices = await bench.read_slices("SLICE")
    lastgood = await bank(bench, "LASTGOOD")
    bench.expect(live.level != COMMITTED.level, "levels adapted in TRACK",
                 f"other than {COMMITTED.level}", live.level)
    bench.expect(lastgood == live, "LASTGOOD after the promotion", live,
                 lastgood)
    bench.expect(await bank(bench, "COMMITTED") == COMMITTED,
                 "COMMITTED after the promotion", COMMITTED, "other")
    slices_lg = await bench.read_slices("SLICE_LG")
    bench.expect(slices_lg == slices, "SLICE_LG after the promotion", slices,
                 slices_lg)
    bench.expect(slices[SHIFTED_SLICE] != HOST_SLICE, "slice 5 adapted",
                 f"other than {HOST_SLICE}", slices[SHIFTED_SLICE])

    # no more captures, the live set drifts under a smaller signal
    await bench.write(regs.addr("PROF_SNAP", 0), INTERVAL_OFF | 1 << 8)
    await freeze(bench, levels=False, slices=False)
    bench.scale = 0.9
    await bench.run(1200)
    drifted = await read_levels(bench, "LIVE")
    bench.expect(drifted != lastgood.level, "levels drifted", "moved",
                 drifted)

    # restore with the levels free: levels from last-good
    await signal_cut(bench)
    await freeze(bench, levels=False, slices=True)
    await after_rollback(bench)
    restored = await read_levels(bench, "LIVE")
    wanted = restore_merge(COMMITTED, lastgood, (1 << N_TAPS) - 1,
                           FREEZE_FIELDS)
    bench.expect(restored == wanted.level, "LIVE levels after a restore with "
                 "the levels free", wanted.level, restored)
    restored_slices = await bench.read_slices("SLICE")
    bench.expect(restored_slices == slices_lg, "SLICE after the restore",
                 slices_lg, restored_slices)
    full = await bank(bench, "LIVE")
    bench.expect(full == wanted, "LIVE after the restore", wanted, full)

    # restore with the levels frozen: levels from the committed bank
    await bench.wait_state({STATE_CODE["TRACK"]}, 4000, "back to TRACK")
    await bench.run(300)
    await freeze(bench, levels=True, slices=True)
    await signal_cut(bench)
    await after_rollback(bench)
    restored = await read_levels(bench, "LIVE")
    wanted = restore_merge(COMMITTED, lastgood, (1 << N_TAPS) - 1,
                           dict(FREEZE_FIELDS, LEVELS=1))
    bench.expect(restored == wanted.level, "LIVE levels after a restore with "
                 "the levels frozen", wanted.level, restored)

    # fallback: live and last-good from the committed bank, slices from host
    await bench.wait_state({STATE_CODE["TRACK"]}, 4000, "back to TRACK")
    await bench.run(300)
    await bench.write(regs.addr("SEQ_CTRL"), 0)
    await signal_cut(bench)
    await after_rollback(bench)
    # every fallback check runs, the first miss is reported at the end
    bench.deferred = True
    live = await bank(bench, "LIVE")
    bench.note(live == COMMITTED, "LIVE after the fallback", COMMITTED, live)
    lastgood = await bank(bench, "LASTGOOD")
    bench.note(lastgood == COMMITTED, "LASTGOOD after the fallback",
               COMMITTED, lastgood)
    fallen = await bench.read_slices("SLICE")
    bench.note(fallen[SHIFTED_SLICE] == HOST_SLICE
               and all(value == (0, 512) for index, value in enumerate(fallen)
                       if index != SHIFTED_SLICE),
               "SLICE after the fallback (host copies)",
               f"{HOST_SLICE} for slice 5, (0, 512) elsewhere", fallen)
    after_lg = await bench.read_slices("SLICE_LG")
    bench.note(after_lg == slices_lg, "SLICE_LG after the fallback",
               slices_lg, after_lg)
    status = await bench.read(regs.addr("SEQ_STATUS"))
    bench.note(regs.get("SEQ_STATUS", "FALLBACKS", status) >= 1
               and regs.get("SEQ_STATUS", "ROLLBACKS", status) >= 2,
               "rollback and fallback counts", "at least 2 and 1",
               f"0x{status:08x}")
    bench.finish()


# =============================================================================
# Promote of a candidate that a commit discarded
# =============================================================================
async def promotion_cycle(bench, limit):
    """Poll LASTGOOD level 3 until it changes; returns the setup cycle."""
    addr = bench.regs.bank("LASTGOOD", "LEVEL", 3)
    first = await bench.read(addr)
    start = bench.cycle
    while bench.cycle - start < limit:
        transfer = await bench.wait(bench.post(addr))
        if transfer.rdata != first:
            return transfer.setup_cycle
    bench.fail("promotion seen in LASTGOOD", f"within {limit} cycles",
               "none")


@cocotb.test()
async def test_promote_after_commit(dut):
    """A commit between a capture and its promote: the promote is ignored."""
    bench = SnapBench(dut, "test_promote_after_commit", SEED + 1, 12000)
    await bench.start()
    await configure(bench)
    await bench.wait_state({STATE_CODE["TRACK"]}, 4000, "start-up")

    # captures every 256 cycles after the previous one, promoted 256 later
    first = await promotion_cycle(bench, 1500)
    second = await promotion_cycle(bench, 600)
    period = second - first
    bench.expect(256 <= period <= 262, "cycles between promotions",
                 "256 plus a few", period)

    # commit halfway between the next capture and its promotion
    new_set = CoefSet(level=(-480, -160, 160, 480), a=99)
    bench.post_set(new_set)
    await bench.idle_apb()
    while bench.cycle < second + period // 2:
        await bench.step()
    await bench.wait(bench.post_commit())
    while bench.cycle < second + period + 40:
        await bench.step()
    lastgood = await bank(bench, "LASTGOOD")
    bench.expect(lastgood == new_set, "LASTGOOD after the promote of the "
                 f"discarded candidate (promotions seen at {first} and "
                 f"{second})", new_set, lastgood)
    third = await promotion_cycle(bench, 600)
    adapted = await bank(bench, "LASTGOOD")
    bench.expect(adapted.a == new_set.a and adapted.level != new_set.level,
                 f"LASTGOOD after the next promotion (seen at {third})",
                 "the adapted new set", adapted)


# =============================================================================
# Restore of h2 under traffic
# =============================================================================
H2_COMMITTED = CoefSet(level=(-470, -150, 150, 470), a=33, h2=30)
H2_POST2 = 2                # TX FIR second post-cursor that h2 follows


async def read_h2(bench, name):
    return (await bank(bench, name)).h2


async def h2_drifted(bench, away_from, limit):
    """Run until LIVE h2 is at least 3 LSB away from a value."""
    start = bench.cycle
    while bench.cycle - start < limit:
        await bench.run(100)
        value = await read_h2(bench, "LIVE")
        if abs(value - away_from) >= 3:
            return value
    bench.fail(f"LIVE h2 drifting away from {away_from}",
               f"within {limit} cycles", await read_h2(bench, "LIVE"))


@cocotb.test()
async def test_snapshot_h2(dut):
    """A restore changes h2 under traffic: from last-good, or committed when
    ADAPT_FREEZE.H2 is set."""
    bench = SnapBench(dut, "test_snapshot_h2", SEED + 2, 30000)
    await bench.start()
    regs = bench.regs
    await configure(bench, H2_COMMITTED, h2=False)
    await bench.wait_state({STATE_CODE["TRACK"]}, 4000, "start-up")

    # h2 adapts away from the committed 30 toward the channel, and a
    # candidate of the moved set is promoted
    moved = await h2_drifted(bench, H2_COMMITTED.h2, 3000)
    await freeze(bench, levels=True, slices=True, h2=True)
    await bench.run(1400)
    live = await bank(bench, "LIVE")
    lastgood = await bank(bench, "LASTGOOD")
    bench.expect(lastgood == live, "LASTGOOD after the promotion of a set "
                 f"with h2 moved to {moved}", live, lastgood)
    bench.expect(lastgood.h2 != H2_COMMITTED.h2, "LASTGOOD h2 adapted",
                 f"other than {H2_COMMITTED.h2}", lastgood.h2)

    # no more captures, h2 follows a second post-cursor of the TX FIR
    await bench.write(regs.addr("PROF_SNAP", 0), INTERVAL_OFF | 1 << 8)
    await bench.set_fir(post2=H2_POST2)
    await freeze(bench, levels=True, slices=True, h2=False)
    drifted = await h2_drifted(bench, lastgood.h2, 4000)
    dut._log.info(f"h2 committed {H2_COMMITTED.h2}, last-good {lastgood.h2}, "
                  f"live before the first restore {drifted}")

    # restore with h2 free: h2 from last-good
    await signal_cut(bench)
    await after_rollback(bench)
    fields = {"H1": 1, "A": 1, "VGA": 1, "LEVELS": 1}
    wanted = restore_merge(H2_COMMITTED, lastgood, (1 << N_TAPS) - 1, fields)
    restored = await bank(bench, "LIVE")
    bench.expect(restored == wanted and restored.h2 != drifted,
                 f"LIVE after a restore with h2 free (h2 {drifted} before)",
                 wanted, restored)

    # restore with ADAPT_FREEZE.H2 set: h2 from the committed bank
    await bench.wait_state({STATE_CODE["TRACK"]}, 4000, "back to TRACK")
    drifted = await h2_drifted(bench, lastgood.h2, 4000)
    await freeze(bench, levels=True, slices=True, h2=True)
    await signal_cut(bench)
    await after_rollback(bench)
    wanted = restore_merge(H2_COMMITTED, lastgood, (1 << N_TAPS) - 1,
                           dict(fields, H2=1))
    restored = await bank(bench, "LIVE")
    bench.expect(restored == wanted and restored.h2 == H2_COMMITTED.h2,
                 f"LIVE after a restore with ADAPT_FREEZE.H2 set (h2 "
                 f"{drifted} before)", wanted, restored)
    bench.expect(await read_h2(bench, "LASTGOOD") == lastgood.h2,
                 "LASTGOOD h2 after the restores", lastgood.h2,
                 await read_h2(bench, "LASTGOOD"))
    bench.finish()

