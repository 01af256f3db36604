# =============================================================================
# test_adapt_gear.py : tracking gear and the outer-level gain anchor
# =============================================================================

import cocotb
import numpy as np

from nt_ref import MODE_DFE, N_TAPS, SRC_PRBS31, CoefSet
from nt_tb_adapt import (NORMAL, AdaptBench, fir_response, freeze_word,
                         level_unit, mmse_reference, mse_limit)
from nt_tb_loops import LoopBench
from test_slice_offset import GAIN_FREEZE, DcSource, poll_slice

SEED = 1901
FIR = {"pre": -1, "main": 14, "post1": 3, "post2": 1}
SIGMA = 2.0
VGA_START = 32
WIN_BASE = 4
WIN_FIELD_MAX = 15
VGA_STEPS = 5                   # VGA steps timed per setting


def profile_word(regs, win, dead_zone, trk_win=0, trk_dz=0):
    word = regs.put("PROF_ADAPT", "WIN", win)
    word = regs.put("PROF_ADAPT", "DEAD_ZONE", dead_zone, word)
    word = regs.put("PROF_ADAPT", "TRK_WIN", trk_win, word)
    return regs.put("PROF_ADAPT", "TRK_DZ", trk_dz, word)


def tracking_window(win, trk_win):
    """Words per window in stage 2, from the Gears table."""
    return 1 << (min(win + trk_win, WIN_FIELD_MAX) + WIN_BASE)


async def vga_bench(dut, name, seed, max_cycles):
    """Manual adaptation with only the VGA code free and every vote up.

    With CTRL.SEQ_EN clear the loops run in stage 2, so the tracking gear
    is in force. VGA_TARGET 255 is above every word's mean magnitude, so
    each valid word adds +16 and the VGA sum of a window of W words is 16 W.
    """
    bench = AdaptBench(dut, name, seed, max_cycles=max_cycles, sigma=SIGMA)
    await bench.start()
    regs = bench.regs
    await bench.set_fir(**FIR)
    every_tap = range(N_TAPS)
    await bench.write(regs.addr("ADAPT_FREEZE"),
                      freeze_word(regs, taps=every_tap, h1=True, a=True,
                                  levels=True, h2=True))
    await bench.write(regs.addr("ADAPT_CTRL"),
                      regs.put("ADAPT_CTRL", "VGA_TARGET", 255))
    taps = [0] * N_TAPS
    taps[3] = 160
    await bench.commit(CoefSet(mode=MODE_DFE, main_pos=3, ffe=tuple(taps),
                               level=(-430, -143, 143, 430), vga=VGA_START))
    return bench


async def vga_step_cycles(bench, steps, limit):
    """Cycles at which o_vga_code changes, up to steps changes."""
    seen = []
    last = int(bench.dut.o_vga_code.value)
    start = bench.cycle
    while len(seen) < steps and bench.cycle - start < limit:
        await bench.step()
        code = int(bench.dut.o_vga_code.value)
        if code != last:
            seen.append((bench.cycle, code))
            last = code
    return seen


@cocotb.test()
async def test_adapt_gear_window(dut):
    """Stage 2 closes windows of 2^(min(WIN + TRK_WIN, 15) + 4) words."""
    bench = await vga_bench(dut, "test_adapt_gear_window", SEED, 3000)
    regs = bench.regs
    for win, trk_win in ((0, 2), (1, 0), (0, 3)):
        await bench.set_ctrl(adapt_en=0)
        await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                          profile_word(regs, win, 8, trk_win=trk_win))
        await bench.set_ctrl(tx_src=SRC_PRBS31, adapt_en=1)
        window = tracking_window(win, trk_win)
        seen = await vga_step_cycles(bench, VGA_STEPS + 1, (VGA_STEPS + 3) * window)
        gaps = [later[0] - earlier[0] for earlier, later in zip(seen, seen[1:])]
        bench.expect(len(gaps) == VGA_STEPS and all(gap == window for gap in gaps),
                     f"WIN {win}, TRK_WIN {trk_win}, manual adaptation with only "
                     f"the VGA code free and VGA_TARGET 255: cycles between VGA steps",
                     f"{VGA_STEPS} gaps of {window}", gaps)


@cocotb.test()
async def test_adapt_gear_vga_zone(dut):
    """The VGA code keeps DEAD_ZONE in the tracking gear."""
    bench = await vga_bench(dut, "test_adapt_gear_vga_zone", SEED + 1, 3000)
    regs = bench.regs
    window = tracking_window(0, 0)

    # sum 16 W against 16 W: no step, although DEAD_ZONE / 2 would step
    await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                      profile_word(regs, 0, 16, trk_dz=1))
    await bench.set_ctrl(tx_src=SRC_PRBS31, adapt_en=1)
    seen = await vga_step_cycles(bench, 1, 12 * window)
    bench.expect(not seen,
                 f"DEAD_ZONE 16, TRK_DZ 1, WIN 0, VGA sum 16 x {window} per "
                 f"window: VGA steps in {12 * window} cycles", "none", seen)

    # one below the sum steps once per window
    await bench.set_ctrl(adapt_en=0)
    await bench.write(regs.addr("PROF_ADAPT", NORMAL),
                      profile_word(regs, 0, 15, trk_dz=1))
    await bench.set_ctrl(adapt_en=1)
    seen = await vga_step_cycles(bench, 3, 6 * window)
    bench.expect(len(seen) == 3,
                 f"DEAD_ZONE 15, TRK_DZ 1, WIN 0: VGA steps in {6 * window} cycles",
                 "3", seen)


@cocotb.test()
async def test_adapt_main_en_anchor(dut):
    """With MAIN_EN the outer level holds while c(m) takes the gain.

    h2 adapts as it resets. The DFE span rule fixes no split on this
    channel, so the MSE is judged.
    """
    main_pos = 3
    bench = AdaptBench(dut, "test_adapt_main_en_anchor", SEED + 2,
                       max_cycles=7000, sigma=SIGMA)
    await bench.start()
    regs = bench.regs
    await bench.set_fir(**FIR)
    await bench.write(regs.addr("PROF_ADAPT", NORMAL), profile_word(regs, 0, 8))
    await bench.write(regs.addr("ADAPT_FREEZE"), freeze_word(regs, vga=True))
    await bench.write(regs.addr("MON_CTRL"), 4 | 4 << 8)
    word = await bench.read(regs.addr("ADAPT_CTRL"))
    await bench.write(regs.addr("ADAPT_CTRL"), regs.put("ADAPT_CTRL", "MAIN_EN", 1, word))

    # c(m) 10 % below the gain that puts the outer level at 430
    rng = np.random.default_rng(SEED + 2)
    taps = rng.integers(-8, 9, N_TAPS)
    taps[main_pos] = 144
    committed = CoefSet(mode=MODE_DFE, main_pos=main_pos,
                        ffe=tuple(int(tap) for tap in taps), h1=16, a=32,
                        level=(-430, -143, 143, 430))
    await bench.commit(committed)
    await bench.set_ctrl(tx_src=SRC_PRBS31, chk_pat=1, chk_en=1, adapt_en=1)
    await bench.run(3000)

    live = await bench.live()
    response = fir_response(**FIR)
    limit = mse_limit(mmse_reference(response, SIGMA, main_pos),
                      level_unit(live), response, SIGMA)
    readings = await bench.mse_windows(3, 256)
    stimulus = (f"TX FIR {FIR}, noise {SIGMA} LSB, m = {main_pos}, MAIN_EN set, "
                f"h2 free, start c(m) 144, levels {committed.level}, after "
                f"3000 cycles (live taps {live.ffe}, h1 {live.h1}, h2 "
                f"{live.h2}, levels {live.level})")
    bench.expect(live.level[3] == committed.level[3], f"{stimulus}: L(3)",
                 committed.level[3], live.level[3])
    bench.expect(live.ffe[main_pos] > committed.ffe[main_pos],
                 f"{stimulus}: c(m) raised toward the gain of L(3)",
                 "above 144", live.ffe[main_pos])
    bench.expect(max(readings) <= limit, f"{stimulus}: MSE windows {readings}",
                 f"<= {limit:.1f}", max(readings))


@cocotb.test()
async def test_adapt_gear_slice_window(dut):
    """Stage 2 runs slice windows of 2^(min(SLICE_WIN + TRK_SLICE, 15) + 4)."""
    bench = LoopBench(dut, "test_adapt_gear_slice_window", SEED + 3, max_cycles=3000)
    bench.check_loops = False
    bench.adc_source = DcSource(bench.rng)
    await bench.start()
    regs = bench.regs
    slice_win, trk_slice = 0, 2
    window = 1 << (min(slice_win + trk_slice, WIN_FIELD_MAX) + WIN_BASE)

    word = profile_word(regs, 6, 8)
    word = regs.put("PROF_ADAPT", "SLICE_WIN", slice_win, word)
    word = regs.put("PROF_ADAPT", "TRK_SLICE", trk_slice, word)
    await bench.write(regs.addr("PROF_ADAPT", NORMAL), word)
    await bench.write(regs.addr("SLICE_CTRL"), GAIN_FREEZE)
    await bench.set_ctrl(profile=0, seq_en=0, slice_adapt_en=1)

    # slice 2 carries +3 LSB, so its offset climbs one code per window
    seen = await poll_slice(bench, 2, 8 * window)
    steps = [cycle for (_, before), (cycle, after) in zip(seen, seen[1:]) if after != before]
    gap = max(later[0] - earlier[0] for earlier, later in zip(seen, seen[1:]))
    gaps = [later - earlier for earlier, later in zip(steps, steps[1:])]
    bench.expect(len(gaps) >= 5 and all(abs(value - window) < gap for value in gaps[:5]),
                 f"SLICE_WIN {slice_win}, TRK_SLICE {trk_slice}, manual slice adaptation, "
                 f"+3 LSB on slice 2: cycles between offset steps (reads {gap} apart)",
                 f"at least 5 gaps of {window}", gaps)
