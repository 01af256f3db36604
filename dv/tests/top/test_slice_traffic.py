# =============================================================================
# test_slice_traffic.py : SLICE writes under traffic against the lane model
# =============================================================================

import cocotb
import numpy as np

from nt_ref import N_SLICE
from nt_tb import N_SYM
from nt_ref_slice import RECENTER_DELAY, STEP_DELAY, WIN_BASE
from nt_tb_loops import LoopBench, slice_fields, slice_word
from test_slice import sensitive_set

SEED = 451
STROBES = (0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0x5, 0xA, 0x6, 0x9, 0x0)
FREEZE_BOTH = 0x3
WRITES = 120
TARGETED = 40               # writes placed on a predicted step cycle
MIN_COMPARED = 1500
ROUNDS = 2


def slice_words(offsets, gains):
    return ((np.asarray(offsets) & 0x3FF)
            | (np.asarray(gains) & 0x3FF) << 16).tolist()


class SliceBench(LoopBench):
    """Keeps the model's live and last-good slices of every cycle."""

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.held = {}
        self.held_last_good = {}

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if not reset:
            slices = self.lane.slices
            self.held[self.cycle + 1] = slice_words(slices.offset,
                                                    slices.gain)
            self.held_last_good[self.cycle + 1] = slice_words(
                *slices.copies["lastgood"])


def mismatched_adc(rng):
    """Small random words through a per-slice offset and gain mismatch."""
    offset = rng.uniform(-3.0, 3.0, N_SLICE)
    gain = rng.uniform(0.94, 1.06, N_SLICE)
    member = np.arange(N_SYM) % N_SLICE

    def source(cycle):
        analog = rng.integers(-44, 45, N_SYM) * gain[member] + offset[member]
        return np.clip(np.floor(analog + 0.5), -128, 127).astype(np.int64)
    return source


def random_slice(rng):
    if rng.random() < 0.1:
        return (int(rng.choice([-512, 511, -129, 129])),
                int(rng.choice([0, 1023, 447, 577])))
    return int(rng.integers(-64, 65)), int(rng.integers(420, 610))


def post_slice(bench):
    index = int(bench.rng.integers(0, N_SLICE))
    offset, gain = random_slice(bench.rng)
    strobe = int(bench.rng.choice(STROBES))
    return bench.post(bench.regs.addr("SLICE", index),
                      slice_word(offset, gain), strobe)


def next_step(bench):
    """Step cycle of the next slice window, by the model, at least 2 ahead."""
    slices = bench.lane.slices
    due = sorted(cycle for cycle in slices.decisions
                 if cycle >= bench.cycle + 2)
    if due:
        return due[0]
    window = 1 << (bench.slice_control().win + WIN_BASE)
    return bench.cycle + window - slices.count + STEP_DELAY


async def write_at(bench, access, index=None, data=0, strobe=0xF):
    """One SLICE write with its access phase in the given cycle.

    Without an index the slice, value and strobes are drawn at random.
    """
    while bench.cycle < access - 2:
        await bench.step()
    if index is None:
        transfer = post_slice(bench)
    else:
        transfer = bench.post(bench.regs.addr("SLICE", index), data, strobe)
    await bench.wait(transfer)
    bench.expect(transfer.access_cycle == access, "access cycle of a timed "
                 "SLICE write", access, transfer.access_cycle)
    return transfer


async def read_slices(bench):
    regs = bench.regs
    reads = [bench.post(regs.addr("SLICE", index)) for index in range(N_SLICE)]
    for transfer in reads:
        await bench.wait(transfer)
    for index, transfer in enumerate(reads):
        wanted = bench.held[transfer.setup_cycle][index]
        bench.expect(transfer.rdata == wanted,
                     f"SLICE[{index}] read with setup in cycle "
                     f"{transfer.setup_cycle} (offset, gain)",
                     slice_fields(wanted), slice_fields(transfer.rdata))


async def random_writes(bench, count, targeted):
    """Random SLICE writes, some back to back and some on step cycles."""
    timed = 0
    for number in range(count):
        if targeted and timed < targeted and number % 3 == 0:
            # the step, mean or re-centering cycle
            await bench.idle_apb()
            await write_at(bench, next_step(bench) + int(bench.rng.integers(
                0, RECENTER_DELAY - STEP_DELAY + 1)))
            timed += 1
            continue
        post_slice(bench)
        if bench.rng.random() < 0.4:
            await bench.idle_apb()
            await bench.run(int(bench.rng.integers(0, 12)))
    await bench.idle_apb()
    return timed


async def setup(bench, freeze):
    regs = bench.regs
    bench.adc_source = mismatched_adc(bench.rng)
    await bench.start()
    await bench.commit(sensitive_set(bench.rng, int(bench.rng.integers(0, 8))))
    profile = regs.put("PROF_ADAPT", "WIN", 6)
    profile = regs.put("PROF_ADAPT", "DEAD_ZONE", 8, profile)
    profile = regs.put("PROF_ADAPT", "SLICE_WIN", 0, profile)
    profile = regs.put("PROF_ADAPT", "TRK_SLICE", 0, profile)
    await bench.write(regs.addr("PROF_ADAPT", 0), profile)
    await bench.write(regs.addr("SLICE_CTRL"), FREEZE_BOTH if freeze else 0)
    await bench.set_ctrl(slice_adapt_en=1)
    await bench.run(40)


def compared(bench, since):
    return sum(1 for entry in bench.log
               if entry.rx_valid and entry.cycle >= since)


# =============================================================================
# Writes with the slice steps frozen
# =============================================================================
@cocotb.test()
async def test_slice_traffic_frozen(dut):
    """SLICE writes with every strobe pattern under traffic, steps frozen."""
    bench = SliceBench(dut, "test_slice_traffic_frozen", SEED, 6000)
    await setup(bench, freeze=True)
    start = bench.cycle

    for _ in range(ROUNDS):
        await random_writes(bench, WRITES, 0)
        await bench.run(30)
        await read_slices(bench)

    # adaptation off as well, then on again with a new window
    await bench.set_ctrl(slice_adapt_en=0)
    await random_writes(bench, WRITES // 4, 0)
    await bench.set_ctrl(slice_adapt_en=1)
    await random_writes(bench, WRITES // 4, 0)
    await bench.run(30)
    await read_slices(bench)

    slices = bench.lane.slices
    bench.expect(slices.steps >= 10, "windows closed with the steps frozen",
                 "at least 10", slices.steps)
    seen = compared(bench, start)
    bench.expect(seen >= MIN_COMPARED, "host words compared after the first "
                 "SLICE write", f"at least {MIN_COMPARED}", seen)
    dut._log.info(f"{seen} host words compared, {slices.steps} frozen "
                  f"windows")


# =============================================================================
# Writes meeting the slice adaptation
# =============================================================================
@cocotb.test()
async def test_slice_traffic_adapting(dut):
    """SLICE writes under traffic with 16-word slice windows stepping."""
    bench = SliceBench(dut, "test_slice_traffic_adapting", SEED + 1, 9000)
    await setup(bench, freeze=False)
    start = bench.cycle
    await read_slices(bench)

    timed = await random_writes(bench, WRITES, TARGETED)
    await bench.run(30)
    await read_slices(bench)

    # offsets frozen, then gains frozen, writes go on
    regs = bench.regs
    for freeze in (0x1, 0x2, 0x0):
        await bench.write(regs.addr("SLICE_CTRL"), freeze)
        timed += await random_writes(bench, WRITES // 4, TARGETED // 4)
        await bench.run(20)
        await read_slices(bench)

    slices = bench.lane.slices
    bench.expect(timed >= TARGETED, "SLICE writes on step, mean or "
                 "re-centering cycles", f"at least {TARGETED}", timed)
    bench.expect(slices.steps >= 40 and slices.recenters >= 20,
                 "slice windows that stepped and re-centered",
                 "at least 40 and 20", (slices.steps, slices.recenters))
    seen = compared(bench, start)
    bench.expect(seen >= MIN_COMPARED, "host words compared after the first "
                 "SLICE write", f"at least {MIN_COMPARED}", seen)
    dut._log.info(f"{seen} host words compared, {slices.steps} windows, "
                  f"{slices.recenters} re-centerings, {timed} timed writes")
