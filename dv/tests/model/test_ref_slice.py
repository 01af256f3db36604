# =============================================================================
# test_ref_slice.py : slice writes and slice adaptation of the model
# =============================================================================

import numpy as np

from dataclasses import replace

from nt_ref import N_SLICE, N_ACT, Lane
from nt_ref_slice import SliceControl, SliceWrite, slice_word

RUNNING = SliceControl(enable=1, win=0)
WINDOW = 16
# first word on o_word is the word presented in cycle 0, seen in cycle 3
FIRST_CLOSE = 3 + WINDOW - 1
FIRST_STEP = FIRST_CLOSE + 4
MEAN = FIRST_STEP + 1
RECENTER = FIRST_STEP + 2
GAIN_LANES = 0xC


def run(lane, cycles, samples, control=RUNNING, writes=None, controls=None):
    writes = writes or {}
    controls = controls or {}
    for _ in range(cycles):
        cycle = lane.cycle
        lane.step(adc=samples(cycle), slice_control=controls.get(cycle,
                                                                 control),
                  slice_write=writes.get(cycle))


def constant(values):
    word = np.tile(np.asarray(values, dtype=np.int64), N_ACT // N_SLICE)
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


def one_low_slice():
    """31 gains step up and gain 0 down: deviation 30, rnd(30 / 32) = 1."""
    values = np.full(N_SLICE, 10)
    values[0] = 20
    return constant(values)


def test_gain_steps_then_recentering_two_cycles_later():
    lane = Lane()
    source = one_low_slice()
    gains = {}

    def watch(cycle):
        gains[cycle] = (int(lane.slices.gain[0]), int(lane.slices.gain[1]))
        return source(cycle)
    run(lane, RECENTER + 2, watch)
    assert gains[FIRST_STEP] == (512, 512)
    assert gains[MEAN] == (511, 513)
    assert gains[RECENTER] == (511, 513)
    assert gains[RECENTER + 1] == (510, 512)
    assert lane.slices.recenters == 1
    assert lane.slices.recenter_log == [(RECENTER, 1, 0)]


def test_write_in_step_cycle_replaces_its_field_only():
    lane = Lane()
    values = np.zeros(N_SLICE)
    values[2] = 3
    values[9] = 12
    write = SliceWrite(2, slice_word(0, 530), GAIN_LANES)
    # stop before the re-centering moves every gain
    run(lane, RECENTER, constant(values), writes={FIRST_STEP: write})
    assert lane.slices.offset[2] == 1
    assert lane.slices.gain[2] == 530
    assert lane.slices.gain[9] == 511


def test_gain_written_in_mean_cycle_moves_from_written_value():
    lane = Lane()
    write = SliceWrite(5, slice_word(0, 576), GAIN_LANES)
    run(lane, RECENTER + 1, one_low_slice(), writes={MEAN: write})
    # the mean is that of the gains before the write (r = 1, not 3)
    assert lane.slices.gain[5] == 575
    assert lane.slices.gain[0] == 510
    assert lane.slices.gain[1] == 512
    for name in ("host", "candidate", "lastgood"):
        assert lane.slices.copies[name][1][5] == 576


def test_gain_written_in_recentering_cycle_wins():
    lane = Lane()
    write = SliceWrite(5, slice_word(0, 600), GAIN_LANES)
    run(lane, RECENTER + 1, one_low_slice(), writes={RECENTER: write})
    assert lane.slices.gain[5] == 600
    assert lane.slices.gain[0] == 510
    assert lane.slices.gain[1] == 512
    assert lane.slices.recenters == 1


def test_offset_written_in_recentering_cycle_keeps_gain_update():
    lane = Lane()
    write = SliceWrite(5, slice_word(-7, 0), 0x3)
    run(lane, RECENTER + 1, one_low_slice(), writes={RECENTER: write})
    assert lane.slices.offset[5] == -7
    assert lane.slices.gain[5] == 512


def test_inactive_mean_or_recentering_cycle_drops_recentering():
    stepped = (511, 513)
    restored = (512, 512)
    cases = {
        "restore in the mean cycle": (MEAN, {"restore": 1}, restored),
        "fallback in the mean cycle": (MEAN, {"fallback": 1}, restored),
        "restore in the re-centering cycle": (RECENTER, {"restore": 1},
                                              restored),
        "fallback in the re-centering cycle": (RECENTER, {"fallback": 1},
                                               restored),
        "hold in the mean cycle": (MEAN, {"hold": 1}, stepped),
        "hold in the re-centering cycle": (RECENTER, {"hold": 1}, stepped),
        "gain freeze in the mean cycle": (MEAN, {"gain_freeze": 1}, stepped),
        "gain freeze in the re-centering cycle": (RECENTER,
                                                  {"gain_freeze": 1}, stepped),
        "enable low in the mean cycle": (MEAN, {"enable": 0}, stepped),
        "enable low in the re-centering cycle": (RECENTER, {"enable": 0},
                                                 stepped),
    }
    for name, (cycle, fields, wanted) in cases.items():
        lane = Lane()
        controls = {cycle: replace(RUNNING, **fields)}
        run(lane, RECENTER + 3, one_low_slice(), controls=controls)
        slices = lane.slices
        assert slices.recenters == 0, name
        assert (slices.gain[0], slices.gain[1]) == wanted, name


def test_offset_freeze_keeps_recentering():
    lane = Lane()
    controls = {cycle: replace(RUNNING, offset_freeze=1)
                for cycle in (FIRST_STEP, MEAN, RECENTER)}
    run(lane, RECENTER + 1, one_low_slice(), controls=controls)
    assert (lane.slices.gain[0], lane.slices.gain[1]) == (510, 512)


def test_capture_in_recentering_cycle_takes_gains_before_it():
    lane = Lane()
    controls = {RECENTER: replace(RUNNING, capture=1)}
    run(lane, RECENTER + 1, one_low_slice(), controls=controls)
    candidate = lane.slices.copies["candidate"][1]
    assert (candidate[0], candidate[1]) == (511, 513)
    assert (lane.slices.gain[0], lane.slices.gain[1]) == (510, 512)


def test_recentering_holds_a_gain_at_its_clamp():
    lane = Lane()
    values = np.full(N_SLICE, 12)
    values[26:] = 10
    # gains written after the window closed, so its decisions do not see
    # them: 26 slices step down and 6 up
    writes = {19: SliceWrite(26, slice_word(0, 576), GAIN_LANES),
              20: SliceWrite(0, slice_word(0, 448), GAIN_LANES)}
    run(lane, RECENTER + 1, constant(values), writes=writes)
    # E = -64 - 25 + 64 + 5 = -20, r = rnd(-20 / 32) = -1
    gain = lane.slices.gain
    assert gain[26] == 576
    assert gain[0] == 449
    assert gain[1] == 512
    assert gain[27] == 514
    assert lane.slices.recenter_log == [(RECENTER, -1, 1)]


def test_recentering_never_moves_a_gain_further_out():
    lane = Lane()
    writes = {19: SliceWrite(3, slice_word(0, 600), GAIN_LANES),
              20: SliceWrite(4, slice_word(0, 440), GAIN_LANES)}
    run(lane, RECENTER + 1, one_low_slice(), writes=writes)
    # gain 3 stays above the clamp, gain 4 steps up to 441, 29 step up
    # and gain 0 down: E = 29 - 1 + 88 - 71 = 45, r = rnd(45 / 32) = 1
    gain = lane.slices.gain
    assert gain[3] == 599
    assert gain[4] == 441
    assert gain[1] == 512
    assert lane.slices.recenter_log == [(RECENTER, 1, 1)]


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
