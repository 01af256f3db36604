# =============================================================================
# test_ref_slice.py : slice writes and slice adaptation of the model
# =============================================================================

import numpy as np

from nt_ref import N_SLICE, N_SYM, Lane
from nt_ref_slice import SliceControl, SliceWrite, slice_word

RUNNING = SliceControl(enable=1, win=0)
WINDOW = 16
# first word on o_word is the word presented in cycle 0, seen in cycle 3
FIRST_CLOSE = 3 + WINDOW - 1
FIRST_STEP = FIRST_CLOSE + 4


def run(lane, cycles, samples, control=RUNNING, writes=None, controls=None):
    writes = writes or {}
    controls = controls or {}
    for _ in range(cycles):
        cycle = lane.cycle
        lane.step(adc=samples(cycle), slice_control=controls.get(cycle,
                                                                 control),
                  slice_write=writes.get(cycle))


def constant(values):
    word = np.tile(np.asarray(values, dtype=np.int64), N_SYM // N_SLICE)
    return lambda cycle: word


def slice_values(lane, cycle, index):
    """Offset and gain that corrected the word presented in cycle."""
    record = lane.records[cycle]
    sample = int(record.samples[index])
    return sample, int(record.corrected[index])


# =============================================================================
# Writes
# =============================================================================
def test_write_corrects_word_of_its_access_cycle():
    lane = Lane()
    source = constant(np.full(N_SLICE, 20))
    write = SliceWrite(4, slice_word(40, 512), 0xF)
    run(lane, 12, source, control=SliceControl(), writes={6: write})
    assert lane.records[5].corrected[4] == 20
    assert lane.records[6].corrected[4] == 10
    assert lane.records[6].corrected[5] == 20


def test_write_strobes_merge_with_live_value():
    lane = Lane()
    source = constant(np.zeros(N_SLICE))
    writes = {2: SliceWrite(7, slice_word(-3, 600), 0xF),
              4: SliceWrite(7, slice_word(0x0AA, 0x155), 0x1),
              6: SliceWrite(7, slice_word(0x155, 0x2AA), 0x8)}
    run(lane, 8, source, control=SliceControl(), writes=writes)
    # lane 0 loads offset bits 7:0 over -3 (0x3FD), lane 3 gain bits 9:8
    assert lane.slices.offset[7] == 0x3AA - 1024
    assert lane.slices.gain[7] == (0x2AA & 0x300) | (600 & 0xFF)
    for name in ("host", "candidate", "lastgood"):
        offsets, gains = lane.slices.copies[name]
        assert offsets[7] == 0x3AA - 1024 and gains[7] == lane.slices.gain[7]


# =============================================================================
# Adaptation
# =============================================================================
def test_offset_step_lands_four_cycles_after_window():
    lane = Lane()
    values = np.zeros(N_SLICE)
    values[2] = 1
    run(lane, FIRST_STEP + 3, constant(values))
    assert lane.records[FIRST_STEP - 1].corrected[2] == 1
    # offset one code (1/4 LSB) rounds 0.75 up to 1
    assert lane.slices.offset[2] == 1
    assert lane.slices.offset[3] == 0
    assert lane.slices.steps == 1


def test_gain_steps_then_recentering():
    lane = Lane()
    values = np.full(N_SLICE, 10)
    values[0] = 20
    gains = {}

    def watch(cycle):
        gains[cycle] = (int(lane.slices.gain[0]), int(lane.slices.gain[1]))
        return constant(values)(cycle)
    run(lane, FIRST_STEP + 3, watch)
    # 31 gains up, one down: deviation 30, rnd(30 / 32) = 1
    assert gains[FIRST_STEP] == (512, 512)
    assert gains[FIRST_STEP + 1] == (511, 513)
    assert gains[FIRST_STEP + 2] == (510, 512)
    assert lane.slices.recenters == 1


def test_write_in_step_cycle_replaces_its_field_only():
    lane = Lane()
    values = np.zeros(N_SLICE)
    values[2] = 3
    values[9] = 12
    write = SliceWrite(2, slice_word(0, 530), 0xC)
    # stop before the re-centering of the next cycle moves every gain
    run(lane, FIRST_STEP + 1, constant(values), writes={FIRST_STEP: write})
    assert lane.slices.offset[2] == 1
    assert lane.slices.gain[2] == 530
    assert lane.slices.gain[9] == 511


def test_enable_low_after_close_discards_window():
    lane = Lane()
    values = np.zeros(N_SLICE)
    values[2] = 1
    controls = {FIRST_CLOSE + 2: SliceControl(enable=0)}
    run(lane, FIRST_STEP + 3, constant(values), controls=controls)
    assert lane.slices.steps == 0
    assert lane.slices.offset[2] == 0


def test_freeze_drops_steps():
    lane = Lane()
    values = np.full(N_SLICE, 10)
    values[0] = 20
    values[1] = 1
    frozen = SliceControl(enable=1, win=0, offset_freeze=1, gain_freeze=1)
    run(lane, FIRST_STEP + 4 * WINDOW, constant(values), control=frozen)
    assert lane.slices.offset.tolist() == [0] * N_SLICE
    assert lane.slices.gain.tolist() == [512] * N_SLICE
    assert lane.slices.recenters == 0
