# =============================================================================
# nt_ref_cdr.py : clock recovery votes, loop filter and lock detector
# =============================================================================

from collections import deque

import numpy as np

PHASE_FRAC = 24
PHASE_MOD = 1 << 31
STEP = 1 << PHASE_FRAC
LOCK_SHIFT = 4
LOCK_BLOCK = 1 << LOCK_SHIFT
INTEG_MIN = -(1 << 26)
INTEG_MAX = (1 << 26) - 1
CDR_LATENCY = 3
SLIP_COUNT_MAX = 4095
SLIP_STEP_BASE = 17
SLIP_THR_UNIT = 8
EYE_SYMS = 32
VOTE_LIMIT = 128        # vote sum saturates to -128 .. 127, twice that in R212


def balance_scale(shift):
    """Factor of the balance thresholds, 1 in R106 and 4 in R212 (shift 1).

    The balance of a locked loop grows with the active count and with the UI
    fraction of one PI step, and both double in R212."""
    return 1 << (2 * shift)


def word_vote(errors, decisions, carry=(0, 0), shift=0):
    """Summed Mueller-Muller vote of a word. Returns (V, carry).

    shift is 1 in R212, where the sum is one bit wider."""
    errors = np.asarray(errors, dtype=np.int64)
    decisions = np.asarray(decisions, dtype=np.int64)
    sign_e = np.where(errors >= 0, 1, -1)
    sign_d = np.where(decisions >= 2, 1, -1)
    carry_e = 1 if carry[0] >= 0 else -1
    carry_d = 1 if carry[1] >= 2 else -1
    previous_e = np.concatenate(([carry_e], sign_e[:-1]))
    previous_d = np.concatenate(([carry_d], sign_d[:-1]))
    votes = (sign_e * previous_d - previous_e * sign_d) // 2
    total = int(votes.sum())
    limit = VOTE_LIMIT << shift
    return (min(max(total, -limit), limit - 1),
            (int(errors[-1]), int(decisions[-1])))


def eye_count(errors, threshold):
    """Wide error samples (abs(e) > threshold) among the first EYE_SYMS symbols."""
    errors = np.asarray(errors, dtype=np.int64)[:EYE_SYMS]
    return int(np.count_nonzero(np.abs(errors) > threshold))


class LoopFilter:
    """Phase accumulator and frequency integrator, one vote word a cycle."""

    def __init__(self):
        self.phase = 0
        self.integ = 0

    @property
    def code(self):
        return self.phase >> PHASE_FRAC

    def update(self, vote, kp, ki, step=0):
        """One update with the word vote and the slip detector's step F."""
        proportional = vote * (1 << kp)
        delta = vote * (1 << ki)
        increment = proportional + self.integ
        applied = min(max(increment, -STEP), STEP)
        self.phase = (self.phase + applied) % PHASE_MOD
        total = self.integ
        for term in (delta, step):
            if not ((increment > STEP and term > 0)
                    or (increment < -STEP and term < 0)):
                total += term
        self.integ = min(max(total, INTEG_MIN), INTEG_MAX)
        return self.code


class SlipDetector:
    """Direction of phase slips from the lobes of the vote, while acquiring.

    Of two successive changes of lobe, the one after the longer quiet spell
    crossed the weak region around half a UI, and the lobe it enters tells
    which way the phase slipped.
    """

    def __init__(self):
        self.clear()

    def clear(self):
        self.sign = 0
        self.lobe = 0
        self.quiet = 0
        self.previous = SLIP_COUNT_MAX

    def step(self, vote, fd_step, fd_thr, shift=0):
        """One acquiring update. Returns the frequency step F.

        The threshold is compared with a vote sum, so it doubles in R212
        (shift 1)."""
        threshold = (SLIP_THR_UNIT * fd_thr) << shift
        if vote >= threshold:
            strong = 1
        elif vote <= -threshold:
            strong = -1
        else:
            self.quiet = min(self.quiet + 1, SLIP_COUNT_MAX)
            return 0

        step = 0
        if strong == -self.sign:
            if fd_step and self.previous < self.quiet <= 8 * self.lobe:
                step = -strong * (1 << (SLIP_STEP_BASE + fd_step))
            self.previous = self.quiet
        if strong == self.sign and self.quiet <= self.lobe >> 1:
            self.lobe = min(self.lobe + self.quiet + 1, SLIP_COUNT_MAX)
        else:
            self.lobe = 1
        self.sign = strong
        self.quiet = 0
        return step


class LockDetector:
    """Loop and eye flags over windows of block measures, with hysteresis.

    The loop flag follows the block balance and the integrator movement, the
    eye flag the share of wide error samples per block. Lock is both flags.
    eye_syms is the number of symbols per word that the eye count covers.
    shift is 1 in R212, where the balance thresholds are four times.
    """

    def __init__(self, win=6, bal_lock=16, bal_unlock=32, mov_lock=16,
                 mov_unlock=128, eye_on=True, eye_lock=32, eye_unlock=64,
                 eye_syms=EYE_SYMS, shift=0):
        self.shift = shift
        self.exponent = win + 4
        self.bal_lock = bal_lock
        self.bal_unlock = bal_unlock
        self.mov_lock = mov_lock
        self.mov_unlock = mov_unlock
        self.eye_on = eye_on
        self.eye_lock = eye_lock
        self.eye_unlock = eye_unlock
        self.eye_shift = eye_syms.bit_length() - 1 - LOCK_SHIFT
        self.disable()
        self.integ_start = None

    @property
    def locked(self):
        return self.loop_locked and self.eye_open

    def disable(self):
        """Loop disabled: flags cleared without a loss of lock, window restarted."""
        self.loop_locked = False
        self.eye_open = False
        self.loop_run = 0
        self.eye_run = 0
        self.count = 0
        self.balance = 0
        self.wide = 0
        self.peak = 0
        self.eye_peak = 0

    def update(self, vote, integ_before, integ_after, eye=0):
        """One enabled cycle with a valid vote. Returns True on loss of lock."""
        if self.count == 0:
            self.integ_start = integ_before
        self.balance += vote
        self.wide += eye
        self.count += 1
        if self.count % LOCK_BLOCK == 0:
            block = abs(self.balance) >> LOCK_SHIFT
            self.peak = max(self.peak, block)
            self.eye_peak = max(self.eye_peak, min(self.wide >> self.eye_shift, 255))
            self.balance = 0
            self.wide = 0
        if self.count < (1 << self.exponent):
            return False
        balance = self.peak
        share = self.eye_peak
        movement = min(abs(integ_after - self.integ_start) >> 12, 255)
        self.count = 0
        self.peak = 0
        self.eye_peak = 0
        was_locked = self.locked

        scale = balance_scale(self.shift)
        loop_bad = balance > scale * self.bal_unlock or movement > self.mov_unlock
        loop_good = (not loop_bad and balance <= scale * self.bal_lock
                     and movement <= self.mov_lock)
        eye_bad = self.eye_on and share > self.eye_unlock
        eye_good = not eye_bad and (not self.eye_on or share <= self.eye_lock)
        if loop_bad:
            self.loop_locked = False
        elif loop_good and self.loop_run:
            self.loop_locked = True
        self.loop_run = int(loop_good)
        if eye_bad:
            self.eye_open = False
        elif eye_good and self.eye_run:
            self.eye_open = True
        self.eye_run = int(eye_good)
        return was_locked and not self.locked


class CdrOpenLoop:
    """Open-loop CDR: error and decision words in, PI code per cycle out.

    The vote word of the DFE error stage entering in cycle t is included
    in the code of cycle t + 3.
    """

    def __init__(self, shift=0):
        self.shift = shift
        self.carry = (0, 0)
        self.loop = LoopFilter()
        self.codes = deque([0] * CDR_LATENCY, maxlen=CDR_LATENCY)

    def step(self, errors=None, decisions=None, enabled=True, kp=12, ki=4):
        code_now = self.codes[0]
        if errors is not None:
            vote, self.carry = word_vote(errors, decisions, self.carry,
                                         self.shift)
            if enabled:
                self.loop.update(vote, kp, ki)
        self.codes.append(self.loop.code)
        return code_now
