# =============================================================================
# test_slice_recenter.py : requests meeting the slice gain re-centering
# =============================================================================

from dataclasses import replace

import cocotb
import numpy as np

from nt_ref import N_SLICE
from nt_tb import N_SYM
from nt_ref_slice import GAIN_RANGE, RECENTER_DELAY, STEP_DELAY, WIN_BASE
from nt_tb_loops import slice_fields, slice_word
from nt_tb_mon import SNAP_BITS, force_for_cycle, force_handle
from test_slice_traffic import (SliceBench, mismatched_adc, next_step,
                                read_slices, setup, write_at)

SEED = 461
GAIN_LANES = 0xC
# cycles after the step cycle of a window: the step, the re-centering
# pipeline and one cycle on either side
OFFSETS = tuple(range(-1, RECENTER_DELAY - STEP_DELAY + 2))
ROUNDS = 3
SNAPSHOT_ROUNDS = 2
PRESET_LEAD = 4
FREEZE_OFFSET = 0x1
FREEZE_GAIN = 0x2
STUCK_SLICE = 11
STUCK_CODE = 5
HIGH_SLICE = 20             # written above the gain clamp
LOW_SLICE = 27              # written below it


class RecenterBench(SliceBench):
    """Slice bench with forced snapshot commands in the model's controls."""

    def __init__(self, dut, test, seed, max_cycles):
        super().__init__(dut, test, seed, max_cycles)
        self.forced = {}
        self.force_misses = []
        self.apart = []

    def slice_control(self):
        control = super().slice_control()
        names = self.forced.get(self.cycle)
        if names:
            control = replace(control, **{name: 1 for name in names})
        return control

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        # slices whose live copy differs from the copy a restore or
        # fallback loads, in the cycle of the command
        names = self.forced.get(self.cycle, ()) if not reset else ()
        source = {"restore": "lastgood", "fallback": "host"}
        for name in names:
            if name in source:
                slices = self.lane.slices
                offsets, gains = slices.copies[source[name]]
                self.apart.append(int(np.count_nonzero(
                    (offsets != slices.offset) | (gains != slices.gain))))
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)


def event_cycle(bench, offset, lead=0):
    """Next predicted step cycle that leaves lead cycles before the event."""
    step = next_step(bench)
    window = 1 << (bench.slice_control().win + WIN_BASE)
    while step + min(offset, -lead) < bench.cycle + 2:
        step += window
    return step, step + offset


def recentered(bench, step):
    """Shift of the re-centering of the window stepped in step, or None."""
    for cycle, shift, _ in bench.lane.slices.recenter_log:
        if cycle == step + RECENTER_DELAY - STEP_DELAY:
            return shift
    return None


async def read_last_good(bench):
    regs = bench.regs
    reads = [bench.post(regs.addr("SLICE_LG", index))
             for index in range(N_SLICE)]
    for transfer in reads:
        await bench.wait(transfer)
    for index, transfer in enumerate(reads):
        wanted = bench.held_last_good[transfer.setup_cycle][index]
        bench.expect(transfer.rdata == wanted,
                     f"SLICE_LG[{index}] read with setup in cycle "
                     f"{transfer.setup_cycle} (offset, gain)",
                     slice_fields(wanted), slice_fields(transfer.rdata))


# =============================================================================
# A SLICE write in every cycle of the re-centering
# =============================================================================
@cocotb.test()
async def test_slice_recenter_write(dut):
    """SLICE writes in the step, mean and re-centering cycles and around."""
    bench = RecenterBench(dut, "test_slice_recenter_write", SEED, 6000)
    await setup(bench, freeze=False)
    low, high = GAIN_RANGE
    hits = {offset: 0 for offset in OFFSETS}

    for _ in range(ROUNDS):
        for offset in OFFSETS:
            await bench.idle_apb()
            step, target = event_cycle(bench, offset, PRESET_LEAD)
            # a gain at a clamp before the step makes the mean deviation
            # of this window large, so the timed write meets a shift
            preset = int(bench.rng.integers(0, N_SLICE))
            await write_at(bench, step - PRESET_LEAD, preset,
                           slice_word(0, int(bench.rng.choice([low, high]))),
                           GAIN_LANES)
            index = int(bench.rng.integers(0, N_SLICE))
            gain = int(bench.rng.choice([low, high,
                                         int(bench.rng.integers(470, 555))]))
            data = slice_word(int(bench.rng.integers(-20, 21)), gain)
            await write_at(bench, target, index, data,
                           int(bench.rng.choice([0xF, GAIN_LANES])))
            await bench.run(RECENTER_DELAY - STEP_DELAY + 2)
            hits[offset] += int(bool(recentered(bench, step)))
            await read_slices(bench)

    slices = bench.lane.slices
    bench.expect(all(hits.values()), "writes by cycle from the step cycle "
                 "whose window re-centered with a non-zero shift",
                 "at least one at every offset", hits)
    dut._log.info(f"writes meeting a non-zero re-centering by cycle from the "
                  f"step: {hits}; {slices.steps} windows, "
                  f"{slices.recenters} re-centerings")


# =============================================================================
# Freeze and enable changes in every cycle of the re-centering
# =============================================================================
async def control_at(bench, access, addr, data):
    while bench.cycle < access - 2:
        await bench.step()
    transfer = bench.post(addr, data)
    await bench.wait(transfer)
    bench.expect(transfer.access_cycle == access, "access cycle of a timed "
                 "control write", access, transfer.access_cycle)


@cocotb.test()
async def test_slice_recenter_freeze(dut):
    """GAIN_FREEZE, OFFSET_FREEZE and the enable toggled around the mean."""
    bench = RecenterBench(dut, "test_slice_recenter_freeze", SEED + 3, 6000)
    await setup(bench, freeze=False)
    regs = bench.regs
    low, high = GAIN_RANGE
    ctrl_on = bench.ctrl_word
    ctrl_off = regs.put("CTRL", "SLICE_ADAPT_EN", 0, ctrl_on)
    events = (("SLICE_CTRL", FREEZE_GAIN, 0), ("SLICE_CTRL", FREEZE_OFFSET, 0),
              ("CTRL", ctrl_off, ctrl_on))
    dropped = {}

    for _ in range(ROUNDS):
        for offset in OFFSETS:
            for name, data, after in events:
                await bench.idle_apb()
                step, target = event_cycle(bench, offset, PRESET_LEAD)
                preset = int(bench.rng.integers(0, N_SLICE))
                await write_at(bench, step - PRESET_LEAD, preset,
                               slice_word(0, int(bench.rng.choice([low,
                                                                   high]))),
                               GAIN_LANES)
                # access in step + offset, so the change acts from the cycle
                # after it
                await control_at(bench, target, regs.addr(name), data)
                await control_at(bench, target + 2, regs.addr(name), after)
                await bench.run(RECENTER_DELAY - STEP_DELAY + 2)
                key = (name, data, offset)
                dropped[key] = dropped.get(key, 0) + int(
                    recentered(bench, step) is None)
                await read_slices(bench)

    # a gain freeze or a low enable in the step, mean or re-centering cycle
    # drops the re-centering, and an offset freeze never does
    for offset in OFFSETS:
        first, last = offset + 1, offset + 2
        meets = first <= RECENTER_DELAY - STEP_DELAY and last >= 0
        for name, data, _ in events:
            count = dropped[(name, data, offset)]
            wanted = ROUNDS if meets and data != FREEZE_OFFSET else 0
            bench.expect(count == wanted, f"re-centerings dropped by {name} "
                         f"0x{data:08x} acting in cycles {first} and {last} "
                         f"from the step cycle", wanted, count)
    dut._log.info(f"re-centerings dropped by (register, value, cycle from "
                  f"the step): {dropped}")


# =============================================================================
# A restore, fallback or capture in every cycle of the re-centering
# =============================================================================
def forced_at(bench, names, cycle):
    handle = force_handle(bench, "snap")
    value = sum(SNAP_BITS[name] for name in names)
    bench.forced[cycle] = names
    cocotb.start_soon(force_for_cycle(bench, handle, value, cycle))


@cocotb.test()
async def test_slice_recenter_snapshot(dut):
    """Restore, fallback and capture in the cycles of the re-centering."""
    bench = RecenterBench(dut, "test_slice_recenter_snapshot", SEED + 1,
                          9000)
    await setup(bench, freeze=False)
    regs = bench.regs
    force_handle(bench, "snap")
    recentered_after = {}

    for _ in range(SNAPSHOT_ROUNDS):
        for offset in OFFSETS:
            for names in (("capture",), ("restore",), ("fallback",)):
                # host and last-good copies of a few slices set apart from
                # the live bank by the steps that follow
                for _ in range(3):
                    index = int(bench.rng.integers(0, N_SLICE))
                    bench.post(regs.addr("SLICE", index),
                               slice_word(int(bench.rng.integers(-20, 21)),
                                          int(bench.rng.integers(480, 545))))
                await bench.idle_apb()
                await bench.run(int(bench.rng.integers(20, 40)))
                step, target = event_cycle(bench, offset)
                forced_at(bench, names, target)
                await bench.run(target - bench.cycle
                                + RECENTER_DELAY - STEP_DELAY + 2)
                key = (names[0], offset)
                recentered_after[key] = recentered_after.get(key, 0) + int(
                    recentered(bench, step) is not None)
                await read_slices(bench)
                if names == ("capture",):
                    forced_at(bench, ("promote",), bench.cycle + 3)
                    await bench.run(5)
                    await read_last_good(bench)

    bench.expect(not bench.force_misses, "forced snapshot commands seen on "
                 "the net (cycle, forced, seen)", "every one",
                 bench.force_misses)
    for offset in OFFSETS:
        count = recentered_after[("capture", offset)]
        bench.expect(count == SNAPSHOT_ROUNDS,
                     f"captures {offset} cycles from a step cycle whose "
                     f"window re-centered", SNAPSHOT_ROUNDS, count)
    bench.expect(len(bench.apart) == 2 * SNAPSHOT_ROUNDS * len(OFFSETS)
                 and min(bench.apart) > 0, "slices whose live copy differed "
                 "from the copy loaded by a restore or fallback, in its cycle",
                 "at least one at every command", bench.apart)
    dut._log.info(f"re-centerings after the command, by (command, cycle "
                  f"from the step): {recentered_after}")


# =============================================================================
# Re-centering with one slice at its gain clamp
# =============================================================================
def stuck_adc(rng):
    mismatched = mismatched_adc(rng)
    member = np.arange(N_SYM) % N_SLICE

    def source(cycle):
        samples = mismatched(cycle)
        samples[member == STUCK_SLICE] = STUCK_CODE
        return samples
    return source


def clamp_write(bench):
    """Slice and gain of one write that keeps the clamp cases alive."""
    rng = bench.rng
    low, high = GAIN_RANGE
    choice = int(rng.integers(0, 4))
    if choice == 0:
        return STUCK_SLICE, int(rng.choice([high, high + 3]))
    if choice == 1:
        return HIGH_SLICE, int(rng.choice([high + 1, high + 24]))
    if choice == 2:
        return LOW_SLICE, int(rng.choice([low - 1, low - 8]))
    index = int(rng.choice([index for index in range(N_SLICE)
                            if index not in (STUCK_SLICE, HIGH_SLICE,
                                             LOW_SLICE)]))
    return index, int(rng.choice([low, high, int(rng.integers(470, 555))]))


def clamped_at_top(bench):
    """Re-centerings that found the stuck slice at the upper clamp, r < 0."""
    count = 0
    for cycle, shift, _ in bench.lane.slices.recenter_log:
        gain = bench.held[cycle][STUCK_SLICE] >> 16 & 0x3FF
        count += int(gain == GAIN_RANGE[1] and shift < 0)
    return count


@cocotb.test()
async def test_slice_recenter_clamp(dut):
    """A stuck slice at the upper gain clamp and gains written past both."""
    bench = RecenterBench(dut, "test_slice_recenter_clamp", SEED + 2, 9000)
    await setup(bench, freeze=False)
    bench.adc_source = stuck_adc(bench.rng)
    regs = bench.regs

    # the stuck slice close to the clamp, two slices outside it
    for index, gain in ((STUCK_SLICE, GAIN_RANGE[1] - 2),
                        (HIGH_SLICE, GAIN_RANGE[1] + 9),
                        (LOW_SLICE, GAIN_RANGE[0] - 7)):
        await bench.write(regs.addr("SLICE", index), slice_word(0, gain),
                          GAIN_LANES)

    for _ in range(2 * ROUNDS):
        for offset in OFFSETS:
            await bench.idle_apb()
            _, target = event_cycle(bench, offset)
            index, gain = clamp_write(bench)
            await write_at(bench, target, index, slice_word(0, gain),
                           GAIN_LANES)
            await bench.run(RECENTER_DELAY - STEP_DELAY + 2)
            await read_slices(bench)
        await bench.run(int(bench.rng.integers(40, 80)))

    slices = bench.lane.slices
    bound = sum(1 for _, _, clamped in slices.recenter_log if clamped)
    top = clamped_at_top(bench)
    bench.expect(top >= 10 and bound >= 20, "re-centerings with the stuck "
                 "slice held at the upper clamp, and with any gain held by "
                 "its clamp", "at least 10 and 20", (top, bound))
    dut._log.info(f"{slices.recenters} re-centerings, {bound} with a gain "
                  f"held by its clamp, {top} with the stuck slice at "
                  f"{GAIN_RANGE[1]} and r < 0")
