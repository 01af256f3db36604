# =============================================================================
# test_adapt.py : adaptation convergence and the divergence guard
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_adapt_loops import post_cursor
from nt_adc import Adc
from nt_channel import Channel
from nt_floatrx import NOISE, symbol_response
from nt_ref import (MODE_DFE, MODE_MLSE, N_TAPS, RESET_SET, SRC_PRBS31,
                    CoefSet, to_signed)
from nt_tb import adc_size
from nt_tb_adapt import (NORMAL, TAP_TOLERANCE, AdaptBench, adapt_word,
                         fir_response, freeze_word, guard_word, level_unit,
                         mmse_reference, mse_limit)
from nt_tb_channel import ChannelBench
from nt_tb_mon import force_for_cycle

SEED = 811

# channel: looped-back TX FIR with one pre- and two post-cursor taps
FIR = {"pre": -1, "main": 14, "post1": 3, "post2": 1}
SIGMA = 2.0                 # ADC LSB
MAIN_GAIN = 160             # c(m), 1.25, held as the gain reference
ADAPT_WIN = 0
DEAD_ZONE = 8
MSE_WIN = 4                 # 256-cycle MSE windows
MSE_WINDOW = 256
CONVERGE_CYCLES = 3000
MSE_READS = 3

# random start: other taps, h1 and a, and the outer level (inner at a third)
START_TAP = 8
START_H1 = 32
START_A = 64
START_OUTER = (360, 460)


# =============================================================================
# Convergence from a random committed set
# =============================================================================
def random_set(rng, mode, main_pos):
    """Committed set with c(m) at the gain reference and the rest drawn."""
    taps = rng.integers(-START_TAP, START_TAP + 1, N_TAPS)
    taps[main_pos] = MAIN_GAIN
    outer = int(rng.integers(START_OUTER[0], START_OUTER[1] + 1))
    inner = int(round(outer / 3))
    return CoefSet(mode=mode, main_pos=main_pos,
                   ffe=tuple(int(tap) for tap in taps),
                   h1=int(rng.integers(0, START_H1 + 1)),
                   a=int(rng.integers(0, START_A + 1)),
                   level=(-outer, -inner, inner, outer))


async def converge(dut, name, seed, mode, main_pos, mmse_split):
    """Manual adaptation from a random set with h2 free, as it resets.

    Manual adaptation runs stage 2 with o_link_up low, so in DFE mode the
    DFE span rule acts from the first window, through its transfer part
    only. The rule fixes no split on this channel:
    c(m) is the largest tap, and T = c(m + 3) lies on a third post-cursor
    that the channel does not have, so the receiver solved with T = 0 is
    the MMSE receiver itself. The DFE cases therefore judge the MSE, the
    taps against the FFE's own post-cursor and the bits, and not the split.
    mmse_split judges h1 and a against the MMSE first post-cursor, in MLSE
    mode, where the rule is off.
    """
    bench = AdaptBench(dut, name, seed, max_cycles=7000, sigma=SIGMA)
    await bench.start()
    regs = bench.regs

    # manual adaptation, every coefficient but the VGA code and c(m) adapting
    await bench.set_fir(**FIR)
    await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                      adapt_word(regs, ADAPT_WIN, DEAD_ZONE))
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_word(regs, vga=True))
    await bench.write(regs.addr("MON_CTRL"), MSE_WIN | 4 << 8)
    committed = random_set(np.random.default_rng(seed), mode, main_pos)
    await bench.commit(committed)
    await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1, adapt_en=1)
    await bench.run(CONVERGE_CYCLES)

    # reference at the lane's own level unit
    live = await bench.live()
    response = fir_response(**FIR)
    reference = mmse_reference(response, SIGMA, main_pos)
    unit = level_unit(live)
    limit = mse_limit(reference, unit, response, SIGMA)
    readings = await bench.mse_windows(MSE_READS, MSE_WINDOW)
    stimulus = (f"TX FIR {FIR}, noise {SIGMA} LSB, m = {main_pos}, "
                f"mode {'MLSE' if mode == MODE_MLSE else 'DFE'}, h2 free, start "
                f"taps {committed.ffe} h1 {committed.h1} a {committed.a} "
                f"levels {committed.level}, after {CONVERGE_CYCLES} cycles")
    dut._log.info(f"{stimulus}: MSE {readings}, limit {limit:.1f}, MMSE "
                  f"{(reference['error'] * unit) ** 2:.1f}, live h1 {live.h1} "
                  f"h2 {live.h2} a {live.a} levels {live.level} taps "
                  f"{live.ffe}")
    worst = max(readings)
    bench.expect(worst <= limit,
                 f"{stimulus}: worst of {MSE_READS} MSE windows {readings} "
                 f"(MMSE {(reference['error'] * unit) ** 2:.1f} at level unit "
                 f"{unit:.1f})", f"<= {limit:.1f}", worst)

    # both taps against the first post-cursor of the live FFE taps
    post_live = post_cursor(live.ffe, response, main_pos) / unit
    for name, value, wanted in (("h1", live.h1, post_live * unit),
                                ("a", live.a, post_live * 256)):
        scale = unit if name == "h1" else 256
        bench.expect(abs(value - wanted) <= TAP_TOLERANCE * scale,
                     f"{stimulus}: live {name} against the first post-cursor "
                     f"of the live taps on this channel",
                     f"{wanted:.1f} +/- {TAP_TOLERANCE * scale:.1f}", value)

    # first post-cursor in both taps, active and inactive
    if mmse_split:
        post = reference["post"]
        h1_wanted = post * unit
        a_wanted = 256 * post
        h1_tolerance = TAP_TOLERANCE * unit
        a_tolerance = TAP_TOLERANCE * 256
        bench.expect(abs(live.h1 - h1_wanted) <= h1_tolerance,
                     f"{stimulus}: live h1 (c(m+1) {live.ffe[main_pos + 1]})",
                     f"{h1_wanted:.1f} +/- {h1_tolerance:.1f}", live.h1)
        bench.expect(abs(live.a - a_wanted) <= a_tolerance,
                     f"{stimulus}: live a (c(m+1) {live.ffe[main_pos + 1]})",
                     f"{a_wanted:.1f} +/- {a_tolerance:.1f}", live.a)

    # host bits error-free
    lock, errors = await bench.clean_window(300)
    bench.expect(lock == 1 and errors == 0,
                 f"{stimulus}: PRBS-31 checker over 300 cycles",
                 "locked, 0 bit errors", f"lock {lock}, {errors} bit errors")


@cocotb.test()
async def test_adapt_converge_m0(dut):
    """DFE mode at m = 0 reaches the MMSE margin and error-free bits."""
    await converge(dut, "test_adapt_converge_m0", SEED, MODE_DFE, 0,
                   mmse_split=False)


@cocotb.test()
async def test_adapt_converge_m3(dut):
    """DFE mode at m = 3, with h1 active and a on the decimated subset.

    The DFE span rule fixes no split on this channel, so the MSE is judged
    and not h1 against the MMSE first post-cursor.
    """
    await converge(dut, "test_adapt_converge_m3", SEED + 1, MODE_DFE, 3,
                   mmse_split=False)


@cocotb.test()
async def test_adapt_converge_m7(dut):
    """DFE mode at m = 7, the last main-cursor position."""
    await converge(dut, "test_adapt_converge_m7", SEED + 5, MODE_DFE, 7,
                   mmse_split=False)


@cocotb.test()
async def test_adapt_converge_mlse_m0(dut):
    """MLSE mode at m = 0, with a active and h1 on the decimated subset."""
    await converge(dut, "test_adapt_converge_mlse_m0", SEED + 6, MODE_MLSE, 0,
                   mmse_split=False)


@cocotb.test()
async def test_adapt_converge_mlse(dut):
    """MLSE mode at m = 3, with a active and h1 on the decimated subset."""
    await converge(dut, "test_adapt_converge_mlse", SEED + 2, MODE_MLSE, 3,
                   mmse_split=True)


# =============================================================================
# Guard through acquisition, then a forced divergence
# =============================================================================
GUARD_OUTER = 360           # outer start level, far from the converged 430
GUARD_CYCLES = 3500
GUARD_FACTOR = 2            # GUARD.MSE_LIMIT over the convergence limit
DIVERGE_WINDOWS = 3


@cocotb.test()
async def test_adapt_guard_acquire(dut):
    """Quiet while the MSE comes down through the limit, then fires."""
    bench = AdaptBench(dut, "test_adapt_guard_acquire", SEED + 4,
                       max_cycles=6500, sigma=SIGMA)
    await bench.start()
    regs = bench.regs
    main_pos = 3

    # converged limit at the nominal level unit of the channel
    response = fir_response(**FIR)
    reference = mmse_reference(response, SIGMA, main_pos)
    unit = MAIN_GAIN / 128 * 4 * response[1]
    guard_limit = int(GUARD_FACTOR * mse_limit(reference, unit, response,
                                               SIGMA))

    await bench.set_fir(**FIR)
    await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                      adapt_word(regs, ADAPT_WIN, DEAD_ZONE))
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_word(regs, vga=True,
                                                     h2=True))
    await bench.write(regs.addr("MON_CTRL"), MSE_WIN | 4 << 8)
    await bench.write(regs.addr("GUARD"), guard_word(regs, guard_limit))
    rng = np.random.default_rng(SEED + 4)
    drawn = random_set(rng, MODE_DFE, main_pos)
    inner = GUARD_OUTER // 3
    committed = CoefSet(mode=MODE_DFE, main_pos=main_pos, ffe=drawn.ffe,
                        h1=drawn.h1, a=drawn.a,
                        level=(-GUARD_OUTER, -inner, inner, GUARD_OUTER))
    await bench.commit(committed)
    await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
    await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1, adapt_en=1)
    stimulus = (f"TX FIR {FIR}, noise {SIGMA} LSB, m = 3, DFE mode, start "
                f"taps {committed.ffe} h1 {committed.h1} levels "
                f"{committed.level}, GUARD.MSE_LIMIT {guard_limit}")

    # acquisition with STATUS and MSE polled
    readings = []
    start = bench.cycle
    while bench.cycle - start < GUARD_CYCLES:
        status = await bench.read(regs.addr("STATUS"))
        bench.expect(regs.get("STATUS", "DIVERGED", status) == 0,
                     f"{stimulus}: STATUS.DIVERGED at cycle {bench.cycle} "
                     f"(MSE readings so far {sorted(set(readings))})", 0, 1)
        readings.append(await bench.read(regs.addr("MSE")))
    events = await bench.events()
    bench.expect(events["DIVERGE"] == 0,
                 f"{stimulus}: INT_STATUS.DIVERGE after acquisition", 0, 1)
    high = [value for value in readings if value > guard_limit]
    bench.expect(len(high) > 0,
                 f"{stimulus}: MSE above GUARD.MSE_LIMIT during acquisition",
                 f"some reading above {guard_limit}", max(readings))
    bench.expect(readings[-1] <= guard_limit,
                 f"{stimulus}: MSE at the end of acquisition",
                 f"<= {guard_limit}", readings[-1])
    dut._log.info(f"{stimulus}: MSE during acquisition from "
                  f"{max(readings)} down to {readings[-1]}, guard quiet")

    # signal cut to a quarter
    bench.scale = 0.25
    cut = bench.cycle
    fired = None
    while bench.cycle - cut < (DIVERGE_WINDOWS + 1) * MSE_WINDOW:
        status = await bench.read(regs.addr("STATUS"))
        if regs.get("STATUS", "DIVERGED", status):
            fired = bench.cycle
            break
    bench.expect(fired is not None,
                 f"{stimulus}: STATUS.DIVERGED within "
                 f"{DIVERGE_WINDOWS + 1} MSE windows of the signal cut to a "
                 f"quarter at cycle {cut}", 1, 0)
    events = await bench.events()
    bench.expect(events["DIVERGE"] == 1,
                 f"{stimulus}: INT_STATUS.DIVERGE after the cut", 1, 0)
    dut._log.info(f"{stimulus}: guard fired {fired - cut} cycles after "
                  f"the cut")


# =============================================================================
# Committed maximum DFE tap with the guard enabled
# =============================================================================
@cocotb.test()
async def test_adapt_max_tap_guard(dut):
    """h1 = 511 frozen: the clamp test is armed by the MSE but never fires."""
    bench = AdaptBench(dut, "test_adapt_max_tap_guard", SEED + 3,
                       max_cycles=5000)
    await bench.start()
    regs = bench.regs
    window = 128

    # no window closes, so no coefficient steps during the test
    await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                      adapt_word(regs, 15, DEAD_ZONE))
    await bench.write(regs.addr("MON_CTRL"), 3 | 4 << 8)
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      freeze_word(regs, h1=True, vga=True, h2=True))
    await bench.commit(CoefSet(mode=MODE_DFE, h1=511))
    await bench.set_ctrl(tx_src=SRC_PRBS31)
    await bench.run(2 * window)
    readings = await bench.mse_windows(4, window)

    # limit between the readings and twice the smallest, so only the clamp
    # test can see this MSE
    low, high = min(readings), max(readings)
    bench.expect(2 * low > high + 2,
                 f"MSE windows {readings} with h1 = 511 before the guard runs",
                 "spread below a factor of 2", f"{low} to {high}")
    limit = min(65535, high + (2 * low - high) // 2)
    await bench.write(regs.addr("GUARD"), guard_word(regs, limit))
    await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
    await bench.set_ctrl(adapt_en=1)

    # guard armed for eight windows
    stimulus = (f"committed h1 = 511, ADAPT_FREEZE.H1 set, GUARD.MSE_LIMIT "
                f"{limit} (MSE {readings})")
    seen = []
    start = bench.cycle
    while bench.cycle - start < 8 * window:
        status = await bench.read(regs.addr("STATUS"))
        seen.append(await bench.read(regs.addr("MSE")))
        bench.expect(regs.get("STATUS", "DIVERGED", status) == 0,
                     f"{stimulus}: STATUS.DIVERGED at cycle {bench.cycle}",
                     0, 1)
    events = await bench.events()
    status = await bench.seq_status()
    bench.expect(events["DIVERGE"] == 0 and events["ROLLBACK"] == 0
                 and status["ROLLBACKS"] == 0,
                 f"{stimulus}: INT_STATUS.DIVERGE, INT_STATUS.ROLLBACK, "
                 f"SEQ_STATUS.ROLLBACKS", "0, 0, 0",
                 f"{events['DIVERGE']}, {events['ROLLBACK']}, "
                 f"{status['ROLLBACKS']}")
    bench.expect(all(limit // 2 < value <= limit for value in seen),
                 f"{stimulus}: MSE while the guard ran, so the clamp test "
                 f"was armed and the MSE test was not",
                 f"in ({limit // 2}, {limit}]", sorted(set(seen)))

    # the same state with h1 unfrozen is a clamped tap
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      freeze_word(regs, vga=True, h2=True))
    await bench.run(3 * window)
    status = await bench.read(regs.addr("STATUS"))
    bench.expect(regs.get("STATUS", "DIVERGED", status) == 1,
                 f"{stimulus}, then ADAPT_FREEZE.H1 cleared for "
                 f"{3 * window} cycles: STATUS.DIVERGED", 1, 0)


# =============================================================================
# Commit meeting the visit of a closed window
# =============================================================================
COMMIT_VGA = 32
VISIT_OFFSETS = range(30, 52)       # cycles from one commit to the next
HOLD_CHECK = 32                     # cycles after a commit with no step


@cocotb.test()
async def test_adapt_commit_visit(dut):
    """A commit in any cycle of a visit cancels the steps of that window."""
    bench = AdaptBench(dut, "test_adapt_commit_visit", SEED + 7,
                       max_cycles=6000, sigma=SIGMA)
    await bench.start()
    regs = bench.regs

    # the VGA code steps up at every window, so each visit carries a step
    await bench.set_fir(**FIR)
    await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                      adapt_word(regs, ADAPT_WIN, DEAD_ZONE))
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_word(regs, h2=True))
    await bench.write(regs.addr("ADAPT_CTRL"),
                      regs.put("ADAPT_CTRL", "VGA_TARGET", 255))
    committed = random_set(np.random.default_rng(SEED + 7), MODE_DFE, 3)
    committed = CoefSet(mode=committed.mode, main_pos=committed.main_pos,
                        ffe=committed.ffe, h1=committed.h1, a=committed.a,
                        level=(-430, -143, 143, 430), vga=COMMIT_VGA)
    await bench.commit(committed)
    await bench.set_ctrl(tx_src=SRC_PRBS31, adapt_en=1)
    await bench.run(200)
    climbed = int(dut.o_vga_code.value)
    bench.expect(climbed > COMMIT_VGA,
                 f"VGA_TARGET 255, VGA code after 200 cycles of adaptation "
                 f"from {COMMIT_VGA}", f"above {COMMIT_VGA}", climbed)

    for offset in VISIT_OFFSETS:
        first = await bench.wait(bench.post_commit())
        await bench.run(offset - (bench.cycle - first.access_cycle))
        second = await bench.wait(bench.post_commit())
        seen = []
        while bench.cycle - second.access_cycle < HOLD_CHECK:
            await bench.step()
            if bench.cycle - second.access_cycle >= 3:
                seen.append(int(dut.o_vga_code.value))
        bench.expect(all(code == COMMIT_VGA for code in seen),
                     f"commit in cycle {second.access_cycle}, {offset} cycles "
                     f"after a commit in cycle {first.access_cycle}, with the "
                     f"VGA code stepping at every window: o_vga_code from 3 to "
                     f"{HOLD_CHECK} cycles after the second commit",
                     f"{COMMIT_VGA} throughout", seen)
        await bench.run(60)


# =============================================================================
# Second DFE tap
# =============================================================================
IDX_H2 = 31                 # bit of h2 in coef_mask_t
ECHO_UI = 2.0
ECHO_GAIN = 0.25            # reflection two UI behind the direct path
ECHO_WIN = 2                # 64-word windows
ECHO_CYCLES = 5000
FIR_H2 = {"pre": -1, "main": 13, "post1": 3, "post2": 3}
H2_CYCLES = 3000
H2_START_H2 = 0


def cursor(taps, response, main_pos, lag, pre):
    """Cursor lag UI after the main one of the FFE output, FFE output LSB.

    response is UI spaced with its main-cursor sample at index pre.
    """
    total = 0.0
    for k, tap in enumerate(taps):
        index = pre + main_pos - k + lag
        if 0 <= index < len(response):
            total += tap * response[index]
    return total / 32.0


@cocotb.test()
async def test_adapt_h2_echo(dut):
    """h2 takes the second post-cursor of a reflection that the FFE leaves.

    The FFE is frozen at the reset preset, which was solved without the
    echo, so the reflection two UI behind the direct path reaches the DFE.
    The closed-lane model follows every cycle.
    """
    seed = SEED + 20
    bench = ChannelBench(dut, "test_adapt_h2_echo", seed, max_cycles=8000,
                         mode="dfe", fixed_pi=0, follow=True)
    channel = Channel(noise_rms=NOISE["dfe"], echo_ui=ECHO_UI,
                      echo_gain=ECHO_GAIN)
    phase = bench.setting["phase"]
    bench.channel = channel
    bench.adc = Adc(channel, bench.tx, phase=phase, pi_code=0, vga_code=32,
                    ctle_code=0, seed=seed + 1, **adc_size())
    await bench.start()
    regs = bench.regs

    await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                      adapt_word(regs, ECHO_WIN, DEAD_ZONE))
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      freeze_word(regs, taps=range(N_TAPS), vga=True,
                                  h2=False))
    await bench.write(regs.addr("MON_CTRL"), MSE_WIN | 4 << 8)
    await bench.set_ctrl(chk_pat=1, chk_en=1, adapt_en=1)
    await bench.run(ECHO_CYCLES)

    live = CoefSet.from_bank_words(await bench.read_bank("LIVE"))
    response = symbol_response(channel, RESET_SET.ctle, RESET_SET.vga, phase)
    cursors = [cursor(live.ffe, response, live.main_pos, lag, channel.PRE)
               for lag in (0, 1, 2)]
    unit = level_unit(live)
    stimulus = (f"channel with an echo of {ECHO_GAIN} at {ECHO_UI} UI, noise "
                f"{NOISE['dfe']}, phase {phase:.3f} UI, FFE frozen at the reset "
                f"preset, after {ECHO_CYCLES} cycles")
    mse = await bench.read(regs.addr("MSE"))
    dut._log.info(f"{stimulus}: cursors of the FFE output {np.round(cursors, 1)}, "
                  f"live h1 {live.h1} h2 {live.h2} levels {live.level}, MSE "
                  f"{mse}")
    bench.expect(abs(live.h2 - cursors[2]) <= TAP_TOLERANCE * unit + 1,
                 f"{stimulus}: live h2 against the second post-cursor",
                 f"{cursors[2]:.1f} +/- {TAP_TOLERANCE * unit + 1:.1f}",
                 live.h2)
    bench.expect(abs(live.h1 - cursors[1]) <= TAP_TOLERANCE * unit + 1,
                 f"{stimulus}: live h1 against the first post-cursor",
                 f"{cursors[1]:.1f} +/- {TAP_TOLERANCE * unit + 1:.1f}",
                 live.h1)
    bench.finish()


@cocotb.test()
async def test_adapt_h2_converge_mlse(dut):
    """MLSE mode: h1 and h2 on the decimated subset take the post-cursors.

    c(m+2) is frozen at zero, so the second post-cursor stays for h2.
    """
    main_pos = 3
    bench = AdaptBench(dut, "test_adapt_h2_converge_mlse", SEED + 21,
                       max_cycles=6000, sigma=SIGMA)
    await bench.start()
    regs = bench.regs
    await bench.set_fir(**FIR_H2)
    await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                      adapt_word(regs, ADAPT_WIN, DEAD_ZONE))
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      freeze_word(regs, taps=(main_pos + 2,), vga=True,
                                  h2=False))
    await bench.write(regs.addr("MON_CTRL"), MSE_WIN | 4 << 8)
    drawn = random_set(np.random.default_rng(SEED + 21), MODE_MLSE, main_pos)
    taps = list(drawn.ffe)
    taps[main_pos + 2] = 0
    committed = replace(drawn, ffe=tuple(taps), h2=H2_START_H2)
    await bench.commit(committed)
    await bench.set_ctrl(tx_src=SRC_PRBS31, adapt_en=1)
    await bench.run(H2_CYCLES)

    live = await bench.live()
    response = fir_response(**FIR_H2)
    unit = level_unit(live)
    posts = [cursor(live.ffe, response, main_pos, lag, 1) for lag in (1, 2)]
    stimulus = (f"TX FIR {FIR_H2}, noise {SIGMA} LSB, m = {main_pos}, MLSE "
                f"mode, c(m+2) frozen at 0, start h1 {committed.h1} h2 "
                f"{committed.h2}, after {H2_CYCLES} cycles")
    dut._log.info(f"{stimulus}: live h1 {live.h1} h2 {live.h2} a {live.a}, "
                  f"post-cursors of the live taps {np.round(posts, 1)}")
    for name, value, wanted in (("h1", live.h1, posts[0]),
                                ("h2", live.h2, posts[1])):
        bench.expect(abs(value - wanted) <= TAP_TOLERANCE * unit,
                     f"{stimulus}: live {name} against the post-cursor of "
                     "the live taps", f"{wanted:.1f} +/- "
                     f"{TAP_TOLERANCE * unit:.1f}", value)
    bench.expect(live.h2 > posts[1] / 2, f"{stimulus}: h2 moved toward the "
                 "second post-cursor", f"above {posts[1] / 2:.1f}", live.h2)


async def live_h2(bench):
    word = await bench.read(bench.regs.bank("LIVE", "DFE"))
    return to_signed(word >> 16 & 0x3FF, 10)


@cocotb.test()
async def test_adapt_h2_clamps(dut):
    """Forced steps of h2 stop at -512 and 511."""
    bench = AdaptBench(dut, "test_adapt_h2_clamps", SEED + 22, max_cycles=3000)
    bench.force_misses = []
    await bench.start()
    regs = bench.regs
    adapt = dut.u_adapt
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      freeze_word(regs, vga=True, h2=False))

    async def forced(direction):
        cycle = bench.cycle + 4
        handle = adapt.step_up if direction > 0 else adapt.step_down
        tasks = [cocotb.start_soon(force_for_cycle(bench, adapt.step_valid, 1,
                                                   cycle)),
                 cocotb.start_soon(force_for_cycle(bench, handle,
                                                   1 << IDX_H2, cycle))]
        await bench.run(8)
        for task in tasks:
            await task
        return await live_h2(bench)

    plan = ((509, (1, 1, 1, -1)), (-511, (-1, -1, -1, 1)))
    for start, directions in plan:
        committed = CoefSet(h1=20, h2=start)
        await bench.commit(committed)
        await bench.run(4)
        value = start
        seen, wanted = [], []
        for direction in directions:
            value = min(max(value + direction, -512), 511)
            wanted.append(value)
            seen.append(await forced(direction))
        bench.expect(seen == wanted, f"LIVE h2 after forced steps "
                     f"{directions} from a committed h2 of {start}", wanted,
                     seen)
        rest = CoefSet.from_bank_words(await bench.read_bank("LIVE"))
        bench.expect(replace(rest, h2=start) == committed,
                     f"LIVE beside h2 after the forced steps from {start}",
                     committed, rest)

    bench.expect(not bench.force_misses, "forced nets seen in their cycle",
                 "all", bench.force_misses)
    bench.finish()


async def clamp_guard(dut, name, seed, value):
    """h2 at a clamp with the guard armed: quiet while frozen, fires free."""
    bench = AdaptBench(dut, name, seed, max_cycles=5000)
    await bench.start()
    regs = bench.regs
    window = 128

    # no window closes, so no coefficient steps during the test
    await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                      adapt_word(regs, 15, DEAD_ZONE))
    await bench.write(regs.addr("MON_CTRL"), 3 | 4 << 8)
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      freeze_word(regs, h2=True, vga=True))
    await bench.commit(CoefSet(mode=MODE_DFE, h2=value))
    await bench.set_ctrl(tx_src=SRC_PRBS31)
    await bench.run(2 * window)
    readings = await bench.mse_windows(4, window)

    low, high = min(readings), max(readings)
    bench.expect(2 * low > high + 2,
                 f"MSE windows {readings} with h2 = {value} before the guard "
                 "runs", "spread below a factor of 2", f"{low} to {high}")
    limit = min(65535, high + (2 * low - high) // 2)
    await bench.write(regs.addr("GUARD"), guard_word(regs, limit))
    await bench.write(regs.addr("INT_STATUS"), 0xFFFFFFFF)
    await bench.set_ctrl(adapt_en=1)

    stimulus = (f"committed h2 = {value}, ADAPT_FREEZE.H2 set, "
                f"GUARD.MSE_LIMIT {limit} (MSE {readings})")
    seen = []
    start = bench.cycle
    while bench.cycle - start < 8 * window:
        status = await bench.read(regs.addr("STATUS"))
        seen.append(await bench.read(regs.addr("MSE")))
        bench.expect(regs.get("STATUS", "DIVERGED", status) == 0,
                     f"{stimulus}: STATUS.DIVERGED at cycle {bench.cycle}",
                     0, 1)
    events = await bench.events()
    bench.expect(events["DIVERGE"] == 0 and events["ROLLBACK"] == 0,
                 f"{stimulus}: INT_STATUS.DIVERGE and INT_STATUS.ROLLBACK",
                 "0, 0", f"{events['DIVERGE']}, {events['ROLLBACK']}")
    bench.expect(all(limit // 2 < mse <= limit for mse in seen),
                 f"{stimulus}: MSE while the guard ran, so the clamp test "
                 f"was armed and the MSE test was not",
                 f"in ({limit // 2}, {limit}]", sorted(set(seen)))

    # the same state with h2 unfrozen is a clamped tap
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      freeze_word(regs, vga=True, h2=False))
    await bench.run(3 * window)
    status = await bench.read(regs.addr("STATUS"))
    bench.expect(regs.get("STATUS", "DIVERGED", status) == 1,
                 f"{stimulus}, then ADAPT_FREEZE.H2 cleared for "
                 f"{3 * window} cycles: STATUS.DIVERGED", 1, 0)
    bench.finish()


@cocotb.test()
async def test_adapt_h2_max_guard(dut):
    """h2 = 511: frozen it never counts, unfrozen it is a clamped tap."""
    await clamp_guard(dut, "test_adapt_h2_max_guard", SEED + 23, 511)


@cocotb.test()
async def test_adapt_h2_min_guard(dut):
    """h2 = -512: frozen it never counts, unfrozen it is a clamped tap."""
    await clamp_guard(dut, "test_adapt_h2_min_guard", SEED + 24, -512)

