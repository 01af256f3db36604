# =============================================================================
# nt_ref_slice.py : slice banks and slice adaptation of the front end
# =============================================================================

from dataclasses import dataclass

import numpy as np

N_SLICE = 32
GAIN_ONE = 512
OFFSET_RANGE = (-128, 128)
GAIN_RANGE = (448, 576)
WIN_BASE = 4
WIN_MAX = 15

# window close (word on o_word in cycle t) to the step, the registered mean
# deviation and the re-centering
STEP_DELAY = 4
MEAN_DELAY = 5
RECENTER_DELAY = 6

OFFSET_LANES = 0x3
GAIN_LANES = 0xC
OFFSET_MASK = 0x3FF
GAIN_SHIFT = 16
GAIN_MASK = 0x3FF


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def rnd(value, shift):
    half = 1 << (shift - 1)
    if value < 0:
        return (value + half - 1) >> shift
    return (value + half) >> shift


def slice_word(offset, gain):
    return (int(offset) & OFFSET_MASK) | ((int(gain) & GAIN_MASK) << GAIN_SHIFT)


def slice_window(slice_win, trk_slice, tracking):
    """Window exponent field of the gear in force."""
    if tracking:
        return min(slice_win + trk_slice, WIN_MAX)
    return slice_win


# =============================================================================
# Controls of one cycle
# =============================================================================
@dataclass
class SliceControl:
    enable: int = 0
    hold: int = 0
    win: int = 0
    offset_freeze: int = 0
    gain_freeze: int = 0
    capture: int = 0
    promote: int = 0
    restore: int = 0
    fallback: int = 0

    @property
    def active(self):
        return bool(self.enable and not self.hold and not self.restore
                    and not self.fallback)

    @property
    def discards(self):
        return bool(not self.enable or self.restore or self.fallback)


IDLE_CONTROL = SliceControl()


@dataclass
class SliceWrite:
    index: int
    data: int
    strobe: int


# =============================================================================
# Banks and adaptation
# =============================================================================
class SliceBanks:
    """Live, host, candidate and last-good slice copies, cycle by cycle.

    cycle() applies everything that lands at the end of a cycle and returns
    the live offsets and gains that correct the ADC word presented in it.
    """

    def __init__(self, n_sym):
        self.n_sym = n_sym
        self.per_word = n_sym // N_SLICE
        self.member = np.arange(n_sym) % N_SLICE
        self.reset()

    def reset(self):
        self.offset = np.zeros(N_SLICE, dtype=np.int64)
        self.gain = np.full(N_SLICE, GAIN_ONE, dtype=np.int64)
        self.copies = {name: (self.offset.copy(), self.gain.copy())
                       for name in ("host", "candidate", "lastgood")}
        self.clear_window()
        self.decisions = {}
        self.mean_at = None
        self.recenter_at = None
        self.shift = 0
        self.steps = 0
        self.recenters = 0
        self.recenter_log = []

    def clear_window(self):
        self.sums = np.zeros(N_SLICE, dtype=np.int64)
        self.magnitudes = np.zeros(N_SLICE, dtype=np.int64)
        self.count = 0

    def word(self, index):
        return slice_word(self.offset[index], self.gain[index])

    # -------------------------------------------------------------------------
    # Window of the words on o_word
    # -------------------------------------------------------------------------
    def take(self, cycle, corrected, control):
        samples = np.asarray(corrected, dtype=np.int64)
        self.sums += np.bincount(self.member, weights=samples,
                                 minlength=N_SLICE).astype(np.int64)
        self.magnitudes += np.bincount(self.member, weights=np.abs(samples),
                                       minlength=N_SLICE).astype(np.int64)
        self.count += 1
        exponent = control.win + WIN_BASE
        if self.count < (1 << exponent):
            return
        self.decisions[cycle + STEP_DELAY] = self.decide(exponent)
        self.clear_window()

    def decide(self, exponent):
        dead = self.per_word << (exponent - 3)
        total = int(self.magnitudes.sum())
        zone = total // 128
        offset_step = (np.where(self.sums > dead, 1, 0)
                       - np.where(self.sums < -dead, 1, 0))
        scaled = N_SLICE * self.magnitudes
        gain_step = (np.where(scaled < total - zone, 1, 0)
                     - np.where(scaled > total + zone, 1, 0))
        return offset_step, gain_step

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def cycle(self, cycle, word, valid, control=IDLE_CONTROL, write=None):
        """word is the corrected word on o_word in this cycle."""
        if control.discards:
            if self.count:
                self.clear_window()
            self.decisions = {due: step for due, step in self.decisions.items()
                              if due == cycle}
        elif control.active and valid:
            self.take(cycle, word, control)

        offset = self.offset.copy()
        gain = self.gain.copy()

        # adaptation, the lowest priority
        decision = self.decisions.pop(cycle, None)
        if decision is not None and control.active:
            offset_step, gain_step = decision
            if not control.offset_freeze:
                offset = np.where(
                    ((offset_step > 0) & (offset < OFFSET_RANGE[1]))
                    | ((offset_step < 0) & (offset > OFFSET_RANGE[0])),
                    offset + offset_step, offset)
            if not control.gain_freeze:
                gain = np.where(
                    ((gain_step > 0) & (gain < GAIN_RANGE[1]))
                    | ((gain_step < 0) & (gain > GAIN_RANGE[0])),
                    gain + gain_step, gain)
                self.mean_at = cycle + MEAN_DELAY - STEP_DELAY
            self.steps += 1

        # mean deviation of the gains held in the mean cycle
        if self.mean_at == cycle:
            self.mean_at = None
            if control.active and not control.gain_freeze:
                error = int((self.gain - GAIN_ONE).sum())
                self.shift = rnd(error, N_SLICE.bit_length() - 1)
                self.recenter_at = cycle + RECENTER_DELAY - MEAN_DELAY

        # a gain written in the mean cycle moves from its written value
        if self.recenter_at == cycle:
            self.recenter_at = None
            if control.active and not control.gain_freeze:
                moved = self.gain - self.shift
                gain = np.minimum(np.maximum(moved,
                                             np.minimum(self.gain,
                                                        GAIN_RANGE[0])),
                                  np.maximum(self.gain, GAIN_RANGE[1]))
                self.recenters += 1
                self.recenter_log.append(
                    (cycle, self.shift, int(np.count_nonzero(gain != moved))))

        # snapshot commands read the copies held before the edge
        candidate = self.copies["candidate"]
        lastgood = self.copies["lastgood"]
        if control.promote:
            self.copies["lastgood"] = (candidate[0].copy(), candidate[1].copy())
        if control.capture:
            self.copies["candidate"] = (self.offset.copy(), self.gain.copy())
        if control.fallback:
            offset, gain = (self.copies["host"][0].copy(),
                            self.copies["host"][1].copy())
        elif control.restore:
            offset, gain = lastgood[0].copy(), lastgood[1].copy()

        # an APB write wins per field over every other update of its slice
        if write is not None:
            self.apply_write(write, offset, gain)

        self.offset = offset
        self.gain = gain
        return self.offset, self.gain

    def apply_write(self, write, offset, gain):
        index = write.index
        lanes = sum(0xFF << (8 * lane) for lane in range(4)
                    if write.strobe >> lane & 1)
        merged = (self.word(index) & ~lanes) | (write.data & lanes)
        targets = [(offset, gain)] + list(self.copies.values())
        if write.strobe & OFFSET_LANES:
            value = to_signed(merged & OFFSET_MASK, 10)
            for offsets, _ in targets:
                offsets[index] = value
        if write.strobe & GAIN_LANES:
            value = (merged >> GAIN_SHIFT) & GAIN_MASK
            for _, gains in targets:
                gains[index] = value
