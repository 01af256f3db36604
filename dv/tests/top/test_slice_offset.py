# =============================================================================
# test_slice_offset.py : slice offset adaptation against a known DC per slice
# =============================================================================

import cocotb
import numpy as np

from nt_ref import N_SLICE
from nt_tb import N_SYM
from nt_tb_loops import LoopBench, slice_fields

SEED = 431
GAIN_ONE = 512
LEVELS = np.array([-60, -20, 20, 60], dtype=np.int64)
DC = {2: 3.0, 7: -2.0, 20: 1.5}             # ADC LSB
P = N_SYM // N_SLICE                        # samples per slice and word
SLICE_WIN = 0
WINDOW = 2 ** (SLICE_WIN + 4)               # words, one word per cycle
GAIN_FREEZE = 0x2                           # SLICE_CTRL bit 1

# Tolerance, offset codes:
# a slice stops when its corrected mean is within 1/8 LSB (dead zone).
# With g = 512, x' = rnd(x - o/4); half-away rounding of the quarter codes
# errs by at most 1/4 LSB on the mean of sign-balanced data, so the code
# stops within 4 (1/8 + 1/4) = 1.5 codes of 4 DC, i.e. 1 code. Words
# still corrected with the previous code can add one step in the walk
# direction, which stays inside this bound when 4 DC is a whole code.
TOLERANCE = 1
# windows: the longest walk is 4 x 3 LSB = 12 codes, one code per window
SETTLE_WINDOWS = 40


# =============================================================================
# Stimulus
# =============================================================================
class DcSource:
    """PAM4 words with a per-slice DC and sub-LSB noise.

    Samples 0..3 of a slice in each word are a random order of the four
    levels; sample 4 walks a fixed per-slice order of the levels with period
    4. Every run of 16 consecutive words thus sums to zero per slice, with
    half the samples positive, whatever the window phase, and the step
    decisions depend on the DC alone.
    """

    def __init__(self, rng):
        self.rng = rng
        self.dc = np.zeros(N_SLICE)
        for index, value in DC.items():
            self.dc[index] = value
        self.fifth = np.array([rng.permutation(LEVELS)
                               for _ in range(N_SLICE)])

    def __call__(self, cycle):
        first = self.rng.permuted(np.tile(LEVELS, (N_SLICE, 1)), axis=1)
        levels = np.concatenate([first.T.reshape(-1),
                                 self.fifth[:, cycle % 4]])
        noise = self.rng.uniform(-0.5, 0.5, N_SYM)
        analog = levels + np.tile(self.dc, P) + noise
        return np.floor(analog + 0.5).astype(np.int64)


# =============================================================================
# Set-up and register access
# =============================================================================
async def start_walk(bench):
    """DC source from reset, then offset adaptation alone on profile 0."""
    bench.check_loops = False
    source = DcSource(bench.rng)
    bench.adc_source = source
    await bench.start()
    regs = bench.regs

    profile = regs.put("PROF_ADAPT", "WIN", 6)
    profile = regs.put("PROF_ADAPT", "DEAD_ZONE", 8, profile)
    profile = regs.put("PROF_ADAPT", "SLICE_WIN", SLICE_WIN, profile)
    await bench.write(regs.addr("PROF_ADAPT", 0), profile)
    await bench.write(regs.addr("SLICE_CTRL"), GAIN_FREEZE)
    await bench.set_ctrl(profile=0, seq_en=0, slice_adapt_en=1)
    return source


async def poll_slice(bench, index, cycles):
    """Back-to-back reads of SLICE[index]: (access cycle, offset)."""
    addr = bench.regs.addr("SLICE", index)
    end = bench.cycle + cycles
    polls, seen = [], []
    while bench.cycle < end:
        if bench.current is None and not bench.queue:
            polls.append(bench.post(addr))
        await bench.step()
        while polls and polls[0].done:
            poll = polls.pop(0)
            seen.append((poll.access_cycle, slice_fields(poll.rdata)[0]))
    await bench.idle_apb()
    return seen


def check_walk(bench, index, seen, direction, codes, what):
    """One code per window in direction, while far from the target."""
    steps = []
    for (_, before), (cycle, after) in zip(seen, seen[1:]):
        bench.expect(after - before in (0, direction),
                     f"{what}: SLICE[{index}] offset between reads "
                     f"(DC {DC.get(index, 0.0)} LSB)",
                     f"{before} or {before + direction}", after)
        if after != before:
            steps.append(cycle)
    bench.expect(len(steps) >= codes,
                 f"{what}: SLICE[{index}] steps while polled "
                 f"{seen[0][0]}..{seen[-1][0]}", f"at least {codes}",
                 len(steps))
    gap = max(b[0] - a[0] for a, b in zip(seen, seen[1:]))
    for first, second in zip(steps[:codes - 1], steps[1:codes]):
        bench.expect(abs(second - first - WINDOW) < gap,
                     f"{what}: SLICE[{index}] cycles between steps at "
                     f"{first} and {second}", f"{WINDOW} (reads {gap} apart)",
                     second - first)
    return steps


def check_settled(bench, offsets, gains, dc, what):
    for index in range(N_SLICE):
        target = 4 * dc[index]
        bench.expect(abs(offsets[index] - target) <= TOLERANCE,
                     f"{what}: SLICE[{index}] offset, DC {dc[index]} LSB "
                     f"(all offsets {offsets})",
                     f"{target:g} +/- {TOLERANCE}", offsets[index])
        bench.expect(gains[index] == GAIN_ONE,
                     f"{what}: SLICE[{index}] gain with GAIN_FREEZE",
                     GAIN_ONE, gains[index])


# =============================================================================
# Offsets follow the DC of chosen slices
# =============================================================================
@cocotb.test()
async def test_slice_offset_dc(dut):
    """Offsets settle to 4 x DC, one code per window, and step back."""
    bench = LoopBench(dut, "test_slice_offset_dc", SEED, max_cycles=4500)
    source = await start_walk(bench)
    enabled = bench.cycle

    # walk of slice 2: 0 up to 11 with DC +3, every window a step of +1
    seen = await poll_slice(bench, 2, 14 * WINDOW)
    steps = check_walk(bench, 2, seen, +1, 10, "DC on")
    bench.dut._log.info(f"slice 2 steps from cycle {enabled}: {steps}")

    # settled offsets
    await bench.run(SETTLE_WINDOWS * WINDOW)
    offsets, gains = map(list, zip(*await bench.read_slices()))
    bench.dut._log.info(f"cycle {bench.cycle} offsets {offsets}")
    for index, value in DC.items():
        bench.expect(np.sign(offsets[index]) == np.sign(value),
                     f"DC on: SLICE[{index}] offset direction for DC "
                     f"{value} LSB", "same sign as the DC", offsets[index])
    check_settled(bench, offsets, gains, source.dc, "DC on")

    # DC of slice 2 removed: one code down per window back to 0
    source.dc[2] = 0.0
    seen = await poll_slice(bench, 2, 14 * WINDOW)
    steps = check_walk(bench, 2, seen, -1, 9, "DC removed")
    bench.dut._log.info(f"slice 2 steps back: {steps}")

    await bench.run(SETTLE_WINDOWS * WINDOW)
    offsets, gains = map(list, zip(*await bench.read_slices()))
    bench.dut._log.info(f"cycle {bench.cycle} offsets {offsets}")
    check_settled(bench, offsets, gains, source.dc, "DC removed")
